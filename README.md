# Kawau-GBDT

Kawau-GBDT is a tick-to-trade engine in SystemVerilog for a 25GbE trading ASIC. It sits between
the MAC (128-bit AXI4-Stream) and the order-entry logic, splits UDP datagrams into messages,
extracts their fields, looks each instrument up in a 256-entry CAM, keeps per-instrument state and
scores every message with an ensemble of 32 trees of depth six. Each record leaves exactly
L = 10 cycles after the beat that completes the message's trigger field. The target clock is
360 MHz on ASAP7.

```
            +-----------+   +-------------+   +------------+   +------------+   +-----------+   +---------+   +---------+   +----------+
 s_axis --->| kw_ingress|-->| kw_msgsplit |-->| kw_extract |-->| kw_feature |-->| kw_binner |-->| kw_node |-->| kw_tree |-->| kw_align |--> m_dec
  (MAC)     +-----------+   +-------------+   +------------+   +------------+   +-----------+   +---------+   +---------+   +----------+--> m_log
                                                    |                ^ state words                                  ^ thresholds
                                                    +--> kw_instcam --> kw_state -----------------------------------+
 s_axil --->  kw_csr  <-->  kw_ctx  --- shadow writes, scan and readback ---> every unit that holds model configuration
```

## Features

- Ethernet II with one optional 802.1Q tag, IPv4 with options and header checksum, UDP, and a
  16-entry port and group filter. The MAC is never stalled.
- Up to 8 messages per datagram, delineated by a configurable length field, with a 16-byte minimum.
- 16 message types of up to 16 field descriptors each, 4 fields and 8 features per beat.
- A 256-entry bitmapped CAM on a 64-bit key, and 8 state words of 64 bits per instrument in RAM
  with forwarding between back-to-back messages. A frame's state updates wait in a 16-entry
  pending-write buffer and take effect only when its last beat shows a good FCS, so a frame that
  ends with an FCS error changes no state.
- 32 features, 1,024 shared threshold comparators, 32 trees of depth six, 22-bit saturated score
  and per-instrument buy and sell thresholds.
- Two model contexts, CRC-checked loading over AXI4-Lite and a swap at a message boundary without
  losing a message, with rollback.
- Retract records for frames that end with an FCS error, and a log copy of every record on
  AXI4-Stream.

The ports and registers are specified in [doc/interface.rst](doc/interface.rst), the units and
their stage budget in [doc/design.rst](doc/design.rst), the design review in
[doc/design_review.rst](doc/design_review.rst), the tests in [doc/testplan.rst](doc/testplan.rst),
and synthesis and layout in [doc/implementation.rst](doc/implementation.rst). Software includes
[sw/kw_regs.h](sw/kw_regs.h).

## Using it

You need Verilator 5.052, z3 (the solver behind the testbench's `randomize()`), slang, Yosys with
`read_slang`, SymbiYosys with yices (`make formal`), Python 3 with scapy and GNU make.
`make mutants` also needs eqy, and with `MUTANT=` ccache. `.ci/run` installs scapy and z3 and runs
the same checks as CI.

| Command | What it does |
|---|---|
| `make ci` | `lint`, `elab`, `test`, `formal`, `coverage-ci` and `mutants`, as CI runs them |
| `make lint` | Verilator `-Wall` and slang on the shipped, layout, reduced layout and proof builds |
| `make elab` | Yosys elaboration of the shipped build, failing on latches, loops inside a module, undriven and multiply driven nets (Verilator lint finds loops across units) |
| `make test` | every unit testbench and every top-level test in `dv/tests/tests.txt` |
| `make test TEST=<name> SEED=<n>` | one test, for example `make test TEST=swap_under_load SEED=3` |
| `make formal` | SymbiYosys proofs of fixed latency, context atomicity and ordering |
| `make coverage` | every top-level test with line, branch and cover-point coverage, failing under 90%, on an unhit bin or when the CI list misses a point |
| `make coverage-ci` | the same checks with only the tests of `dv/coverage/ci_tests.txt` |
| `make coverage-select` | `make coverage`, then a new CI list chosen from its per-test data |
| `make mutants` | every row of `dv/mutants/mutants.tsv` in one guarded build, each row's test run with `+MUTANT=<id>` |
| `make mutants MUTANT=<id>` | one row (or several) on its own copy of the sources |
| `make targets` | the four targets at their full figures, and `random` seed 4, on the shipped build (not in CI) |
| `make synth`, `make synth-unit UNIT=<unit>` | ASAP7 synthesis of every unit (or one) at full size and a timing table per stage (not in CI) |
| `make fanout` | the largest fan-out of each unit at the shipped and the layout build, from `make synth-unit` and a synthesis at the layout build, failing on a driver that drives more loads at the shipped build than its signal does at the layout build (not in CI) |
| `make pnr`, `make pnr UNIT=<unit>` | OpenROAD layout and sign-off of every unit (or one) at the layout builds (not in CI) |
| `make gls` | ORFS synthesis of the whole `kw_top`, `smoke` and `random` seed 1 on its netlist in Verilator, and a reset from unknown state in Icarus that fails on any unknown valid, ready or response output (not in CI) |

`make gls` needs about 14 GB free, because the Icarus build of about 6 GB runs beside the
flattening of about 7 GB. `SIM_BUILD=<build>` builds the top-level testbench at another build of
the configuration struct, for example
`make test SIM_BUILD=KW_CFG_PNR BUILD_DIR=build/pnr TEST=smoke`, which builds several times faster
than the shipped size.

Every size is a field of one configuration struct, `kw_cfg_t` in `rtl/kw_pkg.sv`, and each build is
one value of it. Its fields `comparator_group` (32) and `instrument_group` (64) set how many
comparators and CAM entries one register copy serves, and are 16 and 4 in `KW_CFG_FORMAL`:

| Build | Sizes that differ from the shipped build | Used by |
|---|---|---|
| `KW_CFG` | none (the shipped build) | `make elab`, `make test`, `make targets`, `make synth` |
| `KW_CFG_PNR` | 8 trees, 256 comparators | `make pnr` |
| `KW_CFG_PNR_REDUCED` | 1 tree, 32 comparators, 64 instruments, 4 types of 8 descriptors, 8 features, 2 feature lanes | `make pnr` for the six largest units |
| `KW_CFG_SMALL` | 2 trees, 64 comparators | `make coverage`, `make coverage-ci`, `make mutants`, `make gls` |
| `KW_CFG_FORMAL` | 2 trees of depth 2, 4 features, 16 comparators, 4 thresholds per feature, 4 instruments, 2 state words, 2 types of 4 descriptors, one filter entry, a log FIFO of 2 | `make formal` |

## Release status

This version is not release 1.0: `make pnr` is not clean at the fast corner. Every feature is in RTL
and tested at the top level, and coverage, proofs and mutants pass in CI. Since commit 674f59d only
`kw_state` (the pending-write buffer, `rtl/kw_state_pending.sv`), `kw_ctx` (a message retires when
its state update is written or discarded) and their wiring in `kw_top` have changed. The test,
coverage, proof and mutant figures below measured the current RTL, and so did `make synth-unit
UNIT=kw_state`. The layout rows are of the RTL of 674f59d, so those of `kw_state` and `kw_ctx` are
older than their RTL, and neither unit has been laid out again. In the layout round on that RTL,
eight units pass at both corners (`kw_msgsplit`, `kw_ctx`, `kw_node`, `kw_tree`, `kw_feature`,
`kw_binner`, `kw_csr`, `kw_instcam`), and `kw_instcam` closes its side of the CAM to state RAM
crossing after layout. The misses, from `make pnr UNIT=<unit>`, are hold slack at the fast corner:

- `kw_ingress` -7.1 ps (total -28.0 ps) after its two attempts of this round (the first stopped in
  global route on congestion);
- `kw_extract` -1.2 ps and `kw_align` -0.5 ps, each on its first attempt of this round;
- `kw_state` has no finished layout on this RTL: its second attempt of this round left +26.6 ps of
  hold and +101.3 ps of setup after global route, and its detailed route was not finished when this
  version was written. Its best finished layout, of the earlier round, missed hold at the fast
  corner by 5.0 ps.

`make coverage` of the whole list passes on this RTL. The listing of the remaining fan-out drivers
by kind with their `make synth-unit` slack at the shipped size was not made (see Known issues).

## Results

The test figures come from the `make test` step of `.ci/run` on a clean clone of this RTL and
testbench. That step built the testbench at the shipped size and passed every unit testbench and
all 56 top-level tests of the list (60 in all). Each figure names the line of the test log that it
comes from: every checked run ends with seven lines that begin with `[tb] traffic:` (or the test's
name), as the test plan describes.

| Target (requirement) | Measured by | Figure |
|---|---|---|
| Every decision exactly L cycles after its trigger beat, L at most 10, zero spread | `make test` (`latency_sweep`, `random` seeds 1 to 3, `rate`, `swap_under_load`, `latency_soak` at 20,000 messages), line `latency L` | L = 10, spread 0 on every record of every test |
| Latency over 200,000 random messages | `make targets` (`latency_soak`), line `latency L` | 200,004 messages, 169,174 records checked, 30,830 counted drops (line `without a record`), 0 lost, L = 10, spread 0 |
| No message lost or late with back-to-back 16-byte messages for 100,000 beats | `make targets` and `make test` (`rate`), lines `records checked`, `without a record` and `latency L` | 100,001 beats, 72,728 messages, 72,728 records checked, 0 lost, L = 10, spread 0 |
| 1,000 swaps under full load lose no message | `make targets` (`swap_under_load`) on the RTL of 674f59d (see Notes), lines `swaps`, `records checked` and `latency L` | 1,001 swapped (1,000 plus the first load), 21 to a fresh model, 980 rollbacks, 993,408 records checked of 993,408 messages, 0 lost, records in both contexts (351,070 and 642,338), L = 10, spread 0 |
| Swaps under full load, at the size that CI runs | `make test` (`swap_under_load`), same lines | 61 swapped (60 plus the first load), 58 rollbacks, 74,028 records checked of 74,028 messages, L = 10, spread 0 |
| Retract exactly 4 cycles after the errored last beat | `make targets` (`retract`), line `records` | 69 retracts, all 69 checked at E + 4 |
| 90% of RTL lines and branches, every cover point of the test plan | `make coverage-ci` at `KW_CFG_SMALL`, in CI | lines 100% (830 of 830), branches 100% (587 of 587), 132 of 132 bins |
| Fixed latency, context atomicity and ordering | `make formal` at `KW_CFG_FORMAL`, in CI | 90 of 90 properties by k-induction, 15 of 15 cover points |
| The synthesized netlist passes a top-level test and leaves reset with every control output known | `make gls` at `KW_CFG_SMALL` | on the RTL of 674f59d (not run on the pending-write RTL): `smoke` and `random` seed 1 pass on the netlist of 607,082 cells, line `latency L`, and all 14 control outputs are known through reset |
| 30 one-line RTL faults caught | `make mutants` at `KW_CFG_SMALL`, in CI | 34 rows: 33 killed, 1 proved equivalent, none waived |
| CI within 30 minutes on 8 cores and 100 minutes on 2 | `.ci/run` on a clean clone with an empty `HOME` | 1,707 s (28.5 minutes) on 8 cores shared with up to four other simulation builds and a synthesis, on a clean clone of the RTL and testbench of this version; the RTL of 674f59d took 1,064 s on 8 cores with no other work running; on 2 cores not run on this RTL |

Notes on the figures:

- Latency. `latency_sweep` gave 768 records over 16 alignments and type offsets 0 and 2.
  `latency_soak` gave 16,940 records of 20,003 messages in `make test`, and the other messages
  were counted drops (line `without a record`).
- Targets. On the pending-write RTL the runs of `dv/tests/targets.txt` used the full-size binary
  that the `.ci/run` above built, through `scripts/run_tests.py --list dv/tests/targets.txt --report`
  with five at a time. `latency_soak`, `rate`, `retract` and `random` seed 4 passed with the same
  figures as in the table (`random` seed 4: 763 records of 914 messages, 4 retracts among them, all
  at L = 10 and spread 0). `swap_under_load` at 1,000 swaps did not finish: that invocation kept the
  runner's default limit of 900 s, and the test takes longer (1,396 s on the RTL of 674f59d), so
  the 1,000-swap row of the table is of the RTL of 674f59d and is not measured on this RTL.
- Register copies. The copies change no record: every record of every test is compared bit for
  bit with the model, and `config_ordering` shows that a read, an ARM or a live-table read in the
  first cycle after a write's response sees the write.
- Coverage. The CI run used the 13 tests of `dv/coverage/ci_tests.txt` (`fcs_state` and
  `fcs_state_cam` were added for the held-update bins), with 70 points excluded (each with a reason)
  and all 132 bins of the 18 covergroups hit. `make coverage` of the whole list has not been run on
  the pending-write RTL. On the RTL of 674f59d it passed with 776 of 776 lines, 559 of 559 branches
  and 120 of 120 bins, and the CI list reached all 1,010 points that the whole list reached.
- Proofs. Every assumption of the pipeline and context proofs is proved by another proof, but
  `messages` also assumes a trigger end of at most byte 262 (see Known issues). The copies of the
  CAM commit are assumed equal to the commit in the pipeline and link proofs, which the context
  proof proves.
- Gate level. `make gls` ran on the RTL of 674f59d, not on the pending-write RTL: the reset check in Icarus, then
  `smoke` (1 record) and `random` seed 1 (762 records of 929 messages, L = 10, spread 0) in
  Verilator. Synthesis took 2,113 s and the Verilator build 2,088 s, at up to 7.2 GB.
- Mutants. Row 4 left the table, because its line is gone, and row 34 was drawn with the script to
  keep 30 rows. Rows 35 to 38 were drawn with `scripts/mutants.py draw --files` from `kw_state.sv`
  and `kw_state_pending.sv` when the pending-write buffer came in, and `fcs_state` kills all four
  (`dv/mutants/mutants.tsv`). In CI 33 rows ran in the guarded build and row 26 on its own copy.
  Row 21 was proved equivalent with eqy (`dv/mutants/m21.eqy`). The test plan gives the history of
  the table.
- CI time. The `.ci/run` of this RTL and testbench on a clean clone with an empty `HOME` passed every
  step in 1,707 s, on an 8-core machine that other simulation builds and a synthesis shared. The
  full-size testbench build took 651 s, the proofs 81 s, the coverage build 140 s and its tests
  65 s, and the mutants 217 s. The RTL of 674f59d passed in 1,064 s on an otherwise idle 8-core
  machine, and an earlier RTL in 3,522 s on 2 cores. Neither an idle 8-core run nor a 2-core run of
  this RTL was made.

### Synthesis

`make synth` synthesizes every unit of the shipped build on its own with ORFS on ASAP7 and times it
with OpenSTA before placement at the slow corner, against `syn/kw.sdc` at 2.78 ns. Every input is
driven by `INVx1` (the consumer side of a combinational crossing by `BUFx4f`), and every output is
loaded with the pin capacitance of its far port at the shipped size. In the
`make synth-unit UNIT=<unit>` runs on this RTL every stage edge E0 to E10 has positive setup slack,
from +181.5 ps (`kw_state` at E3) to +2,137.3 ps (E0), and every unit but `kw_instcam` meets its
budgets. `kw_instcam` misses by 127.2 ps on its side of the CAM to state RAM crossing, where its
unsized x1 output gate drives the 93.7 fF of 20 RAM address pins (see Known issues). The largest
units are `kw_binner` (1,421,587 cells) and `kw_node` (1,091,146 cells). `make fanout` gives the
largest fan-out of each unit at the shipped and at the layout build. The figures of each unit,
each stage edge and the fan-out table are in [doc/implementation.rst](doc/implementation.rst).

### Layout

`make pnr` lays out each unit on its own at a layout build and signs it off at the slow (WC) and
fast (BC) corners. It fails on an unrouted net, a router violation, or negative setup or hold slack.
Every row below measured the RTL of commit 674f59d against the current `syn/kw.sdc` and
`syn/config.mk`, from `make pnr UNIT=<unit>`, as worst slack in ps. Cells include inserted buffers.

| Unit | Build | Cells | Setup WC | Setup BC | Hold WC | Hold BC | Router violations | Status |
|---|---|---:|---:|---:|---:|---:|---:|---|
| `kw_msgsplit` | `KW_CFG_PNR` | 4,157 | +453.2 | +937.4 | +67.5 | +18.4 | 0 | pass |
| `kw_ctx` | `KW_CFG_PNR` | 7,801 | +1,274.4 | +1,774.0 | +68.8 | +11.8 | 0 | pass |
| `kw_node` | `KW_CFG_PNR_REDUCED` | 19,173 | +164.3 | +670.6 | +91.3 | +13.7 | 0 | pass |
| `kw_tree` | `KW_CFG_PNR_REDUCED` | 20,749 | +328.9 | +665.7 | +54.3 | +4.6 | 0 | pass |
| `kw_feature` | `KW_CFG_PNR_REDUCED` | 25,924 | +767.5 | +1,545.9 | +49.3 | +6.7 | 0 | pass |
| `kw_ingress` | `KW_CFG_PNR` | 17,311 | +314.9 | +884.0 | +16.8 | -7.1 | 0 | miss: hold at BC, second attempt |
| `kw_state` | `KW_CFG_PNR` | | | | | | | not finished: second attempt, global route left +26.6 ps hold and +101.3 ps setup, detailed routing not finished |
| `kw_instcam` | `KW_CFG_PNR_REDUCED` | 34,988 | +153.1 | +730.3 | +47.8 | +6.6 | 0 | pass |
| `kw_binner` | `KW_CFG_PNR_REDUCED` | 25,269 | +600.5 | +1,401.6 | +63.4 | +14.1 | 0 | pass |
| `kw_csr` | `KW_CFG_PNR` | 25,250 | +1,367.0 | +1,762.6 | +54.5 | +4.6 | 0 | pass |
| `kw_extract` | `KW_CFG_PNR_REDUCED` | 40,770 | +479.3 | +1,378.5 | +54.8 | -1.2 | 0 | miss: hold at BC, first attempt |
| `kw_align` | `KW_CFG_PNR` | 27,698 | +557.9 | +714.1 | +43.5 | -0.5 | 0 | miss: hold at BC, first attempt |

The settings, the history of each unit and the rows of earlier rounds are in
[doc/implementation.rst](doc/implementation.rst).

## Known issues

| Item | Reason |
|---|---|
| `make pnr` not clean | Hold at the fast corner misses by 7.1 ps in `kw_ingress` (two attempts in this round), 1.2 ps in `kw_extract` and 0.5 ps in `kw_align` (one attempt each), and `kw_state` has no finished layout on this RTL (its best, of the earlier round, missed by 5.0 ps). Setup passes at both corners in every finished layout. |
| Second feed not in this version | The second line with A/B arbitration is not part of this version. Of that work only the pending-write buffer of `kw_state` is here, because it also applies to one line. |
| Pending-write buffer fan-out | In `make synth-unit UNIT=kw_state` the head pointer of the buffer (`u_pending.head_q`) drives 8,391 loads, the select of the 16-to-1 mux that picks the row written into the RAM. Its paths meet timing before placement (E7 +1,412.7 ps), but it needs register copies or a registered head row before layout, and `kw_state` has not been laid out on this RTL. |
| State checked word for word in two tests | Only `fcs_state` and `fcs_state_cam` compare the state RAM with the model at the end of a test. The other tests see state only through the scores of state-based features. |
| Live writes against the frame end | `live_edges` places its writes against the end of a message. No write is placed at f - 8 or f + 8 of a frame whose last message ends after the message that the write targets, so the bullets of the live-table timing that use the frame end f are checked only where the two ends coincide. |
| A discarding commit and the same frame | A later message of the same frame that reads the instrument before a commit that discards an earlier update of the frame sees that update, in the model and in the RTL. The specification's sentence on commits ("Later messages never see it") does not settle this case. |
| Mutant row 37 | Row 37 (`kw_state_pending.sv`, the forwarding priority) is killed by the assertion `a_one_forward` in `fcs_state`. With assertions off the test passes, and only the `kw_state` unit testbench shows wrong forwarded words. |
| Coverage in CI from a chosen list | CI runs only the 13 tests of `dv/coverage/ci_tests.txt`, built at -O0, so after a change to the RTL or the tests it can pass with fewer points reached until `make coverage` runs the whole list. |
| CI time on 2 cores | `.ci/run` of this RTL took 1,707 s on 8 cores shared with other builds (the RTL of 674f59d took 1,064 s on an idle machine). No 2-core run was made, so the 100-minute figure on 2 cores is not measured. |
| Front-end crossings timed per unit | The wire between unit floorplans is only in the crossing budgets, and the front end has been timed whole (`kw_front`) only before placement (see [doc/implementation.rst](doc/implementation.rst)). |
| Fan-out beyond the register copies | `make fanout` fails: 26,361 drivers of the shipped build drive more loads than their signal does at the layout build. Most of them drive loads that grow with the number of features, types, descriptors or lanes, which the reduced layout build shrinks and the copies do not divide (the context and bin selects of each tree's node copies in `kw_node`, 32 features against 8, the map selects of each comparator group in `kw_binner`, the type table of `kw_extract`). The register that feeds a set of copies, and `shadow_i` and `readback_i` of `kw_binner`, `kw_node` and `kw_tree`, drive one flop per copy, 32 at the shipped size (see [doc/implementation.rst](doc/implementation.rst)). |
| CAM to state RAM crossing before placement | `kw_instcam` misses its side of the crossing by 127.2 ps in `make synth-unit`, because its unsized x1 output gate drives the 93.7 fF of the 20 RAM address pins that `syn/kw.sdc` puts on `ram_read_o`. Its layout sizes that gate and passes with +153.1 ps of setup at the slow corner; the crossing is not timed across both unit layouts together. |
| Late shadow writes not seen by a test | A unit that stored a shadow write three edges after `kw_ctx` sends it, one more than the design allows, would pass every test, because a register access after the write's response reaches `kw_ctx` five cycles later. Only the `kw_ctx` assertion on the request spacing and the context proof cover the two-edge bound. |
| Thin hold margins after layout | The layouts that pass end with 4.6 to 18.4 ps of hold slack at the fast corner, and three miss by 0.5 to 7.1 ps, below the 10 ps repair margin, because the OpenRCX parasitics of sign-off take about half of it. In the earlier round `kw_node` missed by 0.3 ps and `kw_state` by 5.0 ps, and `kw_extract` needed 25 ps more on its output ports. The repair adds 1,000 to 7,000 buffers per unit, nearly all on port paths without logic, because `syn/kw.sdc` applies the whole 50 ps clock uncertainty to hold and asks for 20 ps of hold at each output port (a minimum output delay of -20 ps). A hold uncertainty of its own has not been tried, and a hold repair after detailed routing, tried on a copy of the `kw_state` layout, broke its detailed route (see [doc/implementation.rst](doc/implementation.rst)). |
| Fan-out drivers not listed with their slack | The listing in doc/implementation.rst of the drivers that `make fanout` reports, by kind, with their largest load at the shipped and layout builds and the `make synth-unit` slack of the worst path through each, was not made: it needs `make synth-unit` of every unit at the shipped size, which did not fit beside the layouts on the 23 GB machine. These nets are timed only before placement, and only at the shipped size by `make synth-unit`. |
| Gate-level check at a reduced build | The whole block at `KW_CFG_PNR` would not fit the flattening and Verilator build on a 23 GB machine, so `make gls` runs at `KW_CFG_SMALL`. Its Icarus check covers an idle reset only, and no layout netlist has been simulated. |
| Frames built before the simulation | `dv/gen/kw_gen.py` builds the frames, and so their start alignments and message lengths, before the simulation starts. Ensembles, gaps, bursts, live writes and swap points are drawn with `randomize()`. |
| Solver limits of Verilator 5.052 | Its z3 interface mishandles `dist` constraints, signed ranges under `->` and rand array indices, so branch percentages and per-entry values are drawn from `kw_rng` within the limits that `randomize()` chose. |
| Coverage measure | Line points cover procedural blocks only, so continuous assignments are not in the line figure, and toggle, expression and FSM coverage are not measured. Tree and comparator instances beyond those of `KW_CFG_SMALL` are not measured. |
| Sell threshold at the highest score | A score at the highest value meets every buy threshold, so buy wins and a sell threshold there never changes an action. A fault in the sell half of the folded threshold compare of `kw_tree` for that case alone is found only by its assertion. |
| Trigger end of an unwritten descriptor | The proof `messages` assumes a trigger end of at most byte 262, which every shadow write keeps but a descriptor not written since power-up could exceed (see Proofs in [doc/testplan.rst](doc/testplan.rst)). The loading sequence of [doc/interface.rst](doc/interface.rst) writes every shadow word before `CTX_ARM`, which rules this out, and `a_finish_written` checks it in simulation. |
| Flip window of `swap_drain` | `swap_drain` stalls `rready` at random, which widens the window in which each flip is known to lie to 14 to 60 edges. So only 1 of its 16 swaps shows the old context's last message ending after the flip, although the lower bound of `SWAPPED` is checked on all 16. |
| Context selects listed by hand | The proofs reach the context select of each unit through a list read from the RTL, which no tool checks, so a new select is missed until it is added to the list and the harness. |
| Slew and capacitance at sign-off | `make pnr` prints slew and capacitance violations without failing on them, as the layout requirement states. With the driving cells of `syn/kw.sdc` the sign-off of `kw_ctx` finds 15 input pins over the slew limit and that of `kw_state` 49, all behind an `INVx1` port driver. |
