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
  with forwarding between back-to-back messages.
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
| `make pnr`, `make pnr UNIT=<unit>` | OpenROAD layout and sign-off of every unit (or one) at the layout builds (not in CI) |
| `make gls` | ORFS synthesis of the whole `kw_top`, `smoke` and `random` seed 1 on its netlist in Verilator, and a reset from unknown state in Icarus that fails on any unknown valid, ready or response output (not in CI) |

`make gls` needs about 14 GB free, because the Icarus build of about 6 GB runs beside the
flattening of about 7 GB. `SIM_BUILD=<build>` builds the top-level testbench at another build of
the configuration struct, for example
`make test SIM_BUILD=KW_CFG_PNR BUILD_DIR=build/pnr TEST=smoke`, which builds several times faster
than the shipped size.

Every size is a field of one configuration struct, `kw_cfg_t` in `rtl/kw_pkg.sv`, and each build is
one value of it:

| Build | Sizes that differ from the shipped build | Used by |
|---|---|---|
| `KW_CFG` | none (the shipped build) | `make elab`, `make test`, `make targets`, `make synth` |
| `KW_CFG_PNR` | 8 trees, 256 comparators | `make pnr` |
| `KW_CFG_PNR_REDUCED` | 1 tree, 32 comparators, 64 instruments, 4 types of 8 descriptors, 8 features, 2 feature lanes | `make pnr` for the six largest units |
| `KW_CFG_SMALL` | 2 trees, 64 comparators | `make coverage`, `make coverage-ci`, `make mutants`, `make gls` |
| `KW_CFG_FORMAL` | 2 trees of depth 2, 4 features, 16 comparators, 4 thresholds per feature, 4 instruments, 2 state words, 2 types of 4 descriptors, one filter entry, a log FIFO of 2 | `make formal` |

## Release status

This version is not release 1.0, because `make pnr` is not clean. Every feature is in RTL and
tested at the top level, the targets are measured, and coverage, proofs and mutants pass in CI.
Eleven of the twelve units pass `make pnr`. `kw_state` meets setup and hold at global route, but
its detailed route stops with 18 nets that the router finds no path for, next to the pins of one
column of RAM tiles. The pins of the tiles are off the routing grid of their layer, and snapping
the tile positions to that grid is the next step, which has not been tried (see Layout and
Known issues).

## Results

The test figures come from the `make test` step of `.ci/run` on a clean clone of this RTL and
testbench. That step built the testbench at the shipped size and passed every unit testbench and
all 53 top-level tests of the list (57 in all). `make targets` ran on the same RTL and testbench.

| Target (requirement) | Measured by | Figure |
|---|---|---|
| Every decision exactly L cycles after its trigger beat, L at most 10, zero spread | `make test` (`latency_sweep`, `random` seeds 1 to 3, `rate`, `swap_under_load`, `latency_soak` at 20,000 messages) | L = 10, spread 0 on every record of every test |
| Latency over 200,000 random messages | `make targets` (`latency_soak`) | L = 10, spread 0 over 200,004 messages |
| No message lost or late with back-to-back 16-byte messages for 100,000 beats | `make test` (`rate`) | 72,728 messages, each with its record at L = 10, none lost |
| 1,000 swaps under full load lose no message | `make targets` (`swap_under_load`) | 1,000 swaps, 993,408 messages, none lost, L = 10, spread 0 |
| Swaps under full load, at the size that CI runs | `make test` (`swap_under_load`) | 60 swaps, 74,028 records, none lost |
| Retract exactly 4 cycles after the errored last beat | `make test` (`retract`, `random`) | every retract at E + 4 |
| 90% of RTL lines and branches, every cover point of the test plan | `make coverage-ci` at `KW_CFG_SMALL`, in CI | lines 100% (715 of 715), branches 100% (529 of 529), 120 of 120 bins |
| Fixed latency, context atomicity and ordering | `make formal` at `KW_CFG_FORMAL`, in CI | 79 of 79 properties by k-induction, 13 of 13 cover points |
| The synthesized netlist passes a top-level test and leaves reset with every control output known | `make gls` at `KW_CFG_SMALL` | `smoke` and `random` seed 1 pass, and all 14 control outputs are known through reset |
| 30 one-line RTL faults caught | `make mutants` at `KW_CFG_SMALL`, in CI | 28 killed, 2 proved equivalent, none waived |
| CI within 30 minutes on 8 cores and 100 minutes on 2 | `.ci/run` on a clean clone with an empty `HOME` | 1,325 s (22.1 minutes) on 8 cores, 3,522 s (58.7 minutes) on 2 |

Notes on the figures:

- Latency. `latency_sweep` gave 768 records over 16 alignments and type offsets 0 and 2.
  `latency_soak` gave 16,940 records of 20,003 messages in `make test` and 169,174 records of
  200,004 messages in `make targets`, and the other messages were counted drops.
- Swaps. The 1,000 swaps load a fresh model every 50th swap, and took 1,276 s in `make targets`.
  In both swap runs every message kept its context.
- Targets. `make targets NPROC=3` passed all five runs on 3 cores: `latency_soak`,
  `rate` (72,728 records), `swap_under_load` (993,408 records), `retract` (529 records of 548
  messages) and `random` seed 4 (763 records of 914 messages), each at L = 10 and spread 0.
- Retracts. Every record, retracts included, is compared edge for edge with the model, which
  places each retract at E + 4.
- Coverage. The CI run used the 11 tests of `dv/coverage/ci_tests.txt`, with 62 points excluded
  (each with a reason) and all 120 bins of the 17 covergroups hit. `make coverage` of the whole
  list (53 tests) passed every test with the same figures, and the CI list reached all 949 points
  that the whole list reached.
- Proofs. Every assumption of the pipeline and context proofs is proved by another proof, but
  `messages` also assumes a trigger end of at most byte 262 (see Known issues).
- Gate level. The netlist, the records compared and the reset check are described in
  [doc/implementation.rst](doc/implementation.rst).
- Mutants. In CI 29 rows ran in the guarded build and row 26 on its own copy. Rows 4 and 21 were
  proved equivalent with eqy on a copy of the changed expression at the widths of the unit
  (`dv/mutants/m4.eqy`, `m21.eqy`). The test plan gives the history of the table. Rows 13 and 31
  name `lane_pressure` and `state_forwarding`. In CI a design assertion stops each of them first,
  and on their own copies both tests also fail on a record that differs from the model with
  `+NO_RTL_ASSERT` (`make mutants MUTANT='13 31' MUTANT_JOBS=1 NPROC=2`, and the tests run by
  hand on the copies).
- CI time. The `.ci/run` of this RTL and testbench passed every step in 1,325 s on an otherwise
  idle 8-core machine. The full-size testbench build took 302 s, the proofs 59 s, the coverage
  build 131 s and its tests 47 s, and the mutants 343 s, with a peak of 1.4 GB in one process. An
  earlier run of the same code beside a 3-job `make coverage` and a layout sign-off took 1,460 s. On 2 cores
  (`taskset -c 0,1`, with `make targets` and `make coverage` on the other six) every step passed
  in 3,522 s. The testbench build took 1,074 s there, the proofs 61 s and the mutants 833 s.

### Synthesis

`make synth` synthesizes every unit of the shipped build on its own with ORFS on ASAP7 and times it
with OpenSTA before placement at the slow corner, against `syn/kw.sdc` at 2.78 ns. In the
`make synth-unit UNIT=<unit>` runs on this RTL every unit has positive setup slack, from +397.1 ps
(`kw_state` at E3) to +1,624.0 ps (`kw_ctx`). The largest units are `kw_binner` (1,399,247 cells)
and `kw_node` (1,087,434 cells). The figures of each unit and each stage edge are in
[doc/implementation.rst](doc/implementation.rst).

### Layout

`make pnr` lays out each unit on its own at a layout build and signs it off at the slow (WC) and
fast (BC) corners. It fails on an unrouted net, a router violation, or negative setup or hold slack.
The table gives the figures of `make pnr UNIT=<unit>` on this RTL, as worst slack in ps with the
total negative slack in brackets where it is not zero. Cells include inserted buffers. The settings
and their reasons, area, run time, memory and the history of each unit are in
[doc/implementation.rst](doc/implementation.rst).

| Unit | Build | Cells | Setup WC | Setup BC | Hold WC | Hold BC | Router violations | Status |
|---|---|---:|---:|---:|---:|---:|---:|---|
| `kw_msgsplit` | `KW_CFG_PNR` | 3,832 | +485.2 | +950.8 | +45.8 | +5.5 | 0 | pass |
| `kw_ctx` | `KW_CFG_PNR` | 6,921 | +1,268.9 | +1,775.5 | +52.5 | +5.3 | 0 | pass |
| `kw_ingress` | `KW_CFG_PNR` | 16,943 | +332.3 | +884.3 | +51.5 | +3.8 | 0 | pass |
| `kw_csr` | `KW_CFG_PNR` | 22,100 | +1,296.4 | +1,770.9 | +53.3 | +6.2 | 0 | pass, from an earlier run on the same RTL and settings |
| `kw_align` | `KW_CFG_PNR` | 27,753 | +547.4 | +707.5 | +47.8 | +4.7 | 0 | pass |
| `kw_feature` | `KW_CFG_PNR_REDUCED` | 26,279 | +794.4 | +1,561.5 | +37.7 | +4.8 | 0 | pass |
| `kw_binner` | `KW_CFG_PNR_REDUCED` | 22,151 | +569.5 | +1,371.1 | +38.3 | +2.0 | 0 | pass |
| `kw_tree` | `KW_CFG_PNR_REDUCED` | 19,954 | +299.2 | +651.7 | +56.4 | +5.1 | 0 | pass, signed off again against the current split of `dirs_t` |
| `kw_instcam` | `KW_CFG_PNR_REDUCED` | 34,545 | +253.1 | +754.8 | +48.0 | +5.1 | 0 | pass |
| `kw_extract` | `KW_CFG_PNR_REDUCED` | 41,450 | +441.3 | +1,334.6 | +52.9 | +2.7 | 0 | pass |
| `kw_state` | `KW_CFG_PNR` | 49,518 at global route | +186.7 at global route | not reported | not reported | +7.7 at global route | detailed route stopped, 18 nets unroutable | miss |
| `kw_node` | `KW_CFG_PNR_REDUCED` | 17,481 | +171.0 | +664.1 | +49.7 | +5.9 | 0 | pass |

The `kw_state` row comes from its fifth attempt, which stopped in detailed routing. Its cells are
counted before the hold check after global route, and its slacks are the worst of both corners
with global route parasitics after that check.

## Known issues

| Item | Reason |
|---|---|
| `make pnr` not clean | `kw_state` has no passing layout, so `make pnr` without `UNIT=` fails. Its detailed route stopped with 18 unroutable nets next to the pins of one column of RAM tiles with 20 um channels, and with 19 with 10 um channels. Its tile origins are rounded to the placement rows only, so every tile pin lies off the M4 tracks. Snapping the tiles to the track grid has not been tried (see [doc/implementation.rst](doc/implementation.rst)). |
| Gate-level run from an earlier testbench | `make gls` ran `random` seed 1 with an earlier feed of `random`, and has not been repeated on this testbench. |
| Coverage in CI from a chosen list | CI runs only the 11 tests of `dv/coverage/ci_tests.txt`, built at -O0, so after a change to the RTL or the tests it can pass with fewer points reached until `make coverage` runs the whole list. |
| Node to tree crossing margin | The crossing meets its budget before placement with the context id of `slot_i` driven ideally, and with a `BUFx2` driving its 96 loads the `kw_node` side would be -56.4 ps. No layout at 32 trees shows how that net is buffered (see [doc/implementation.rst](doc/implementation.rst)). |
| Front-end crossings timed per unit | The wire between unit floorplans is only in the crossing budgets, and the front end has been timed whole (`kw_front`) only before placement (see [doc/implementation.rst](doc/implementation.rst)). |
| Thin hold margins after layout | Every unit that passes ends with 2.0 to 6.2 ps of hold slack at the fast corner, below the 10 ps repair margin, and `kw_extract` needs 25 ps more on its output ports. The repair adds 1,000 to 7,000 buffers per unit, nearly all on port paths without logic, because `syn/kw.sdc` applies the whole 50 ps clock uncertainty to hold and asks for 20 ps of hold at each output port (a minimum output delay of -20 ps), and a hold uncertainty of its own has not been tried. |
| E5 lane selects of `kw_binner` not timed | The last `make synth-unit UNIT=kw_binner` gave no figure for the comparator lane selects registered at E5. |
| Gate-level check at a reduced build | The whole block at `KW_CFG_PNR` would not fit the flattening and Verilator build on a 23 GB machine, so `make gls` runs at `KW_CFG_SMALL`. Its Icarus check covers an idle reset only, and no layout netlist has been simulated. |
| Frames built before the simulation | `dv/gen/kw_gen.py` builds the frames, and so their start alignments and message lengths, before the simulation starts. Ensembles, gaps, bursts, live writes and swap points are drawn with `randomize()`. |
| Solver limits of Verilator 5.052 | Its z3 interface mishandles `dist` constraints, signed ranges under `->` and rand array indices, so branch percentages and per-entry values are drawn from `kw_rng` within the limits that `randomize()` chose. |
| Coverage measure | Line points cover procedural blocks only, so continuous assignments are not in the line figure, and toggle, expression and FSM coverage are not measured. Tree and comparator instances beyond those of `KW_CFG_SMALL` are not measured. |
| Sell threshold at the highest score | A score at the highest value meets every buy threshold, so buy wins and a sell threshold there never changes an action. A fault in the sell half of the folded threshold compare of `kw_tree` for that case alone is found only by its assertion. |
| Trigger end of an unwritten descriptor | The proof `messages` assumes a trigger end of at most byte 262, which every shadow write keeps but a descriptor not written since power-up could exceed (see Proofs in [doc/testplan.rst](doc/testplan.rst)). The loading sequence of [doc/interface.rst](doc/interface.rst) writes every shadow word before `CTX_ARM`, which rules this out, and `a_finish_written` checks it in simulation. |
| Flip window of `swap_drain` | `swap_drain` stalls `rready` at random, which widens the window in which each flip is known to lie to 14 to 60 edges. So only 1 of its 16 swaps shows the old context's last message ending after the flip, although the lower bound of `SWAPPED` is checked on all 16. |
| Counts in the target logs | The target tests print messages and records checked, but no count of retracts, of messages without a record or of contexts. Those are checked only through the comparison of every record with the model. |
| Context selects listed by hand | The proofs reach the context select of each unit through a list read from the RTL, which no tool checks, so a new select is missed until it is added to the list and the harness. |
| Slew and capacitance at sign-off | `make pnr` prints slew and capacitance violations without failing on them, as the layout requirement states. Every unit that passes has none, and `kw_state` had 6 pins over the slew limit at global route. |
