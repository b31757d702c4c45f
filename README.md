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
[doc/design_review.rst](doc/design_review.rst) and the tests in [doc/testplan.rst](doc/testplan.rst).
Software includes [sw/kw_regs.h](sw/kw_regs.h).

## Using it

You need Verilator 5.052, z3 (the solver behind the testbench's `randomize()`), slang, Yosys with
`read_slang`, Python 3 with scapy and GNU make. `make mutants` also needs eqy, and with `MUTANT=`
ccache. `.ci/run` installs scapy and z3 and runs the same checks as CI.

| Command | What it does |
|---|---|
| `make ci` | `lint`, `elab`, `test`, `formal` and `coverage-ci`, as CI runs them |
| `make lint` | Verilator `-Wall` and slang on the shipped, layout and proof builds |
| `make elab` | Yosys elaboration of the shipped build, failing on latches, loops, undriven and multiply driven nets |
| `make test` | every unit testbench and every top-level test in `dv/tests/tests.txt` |
| `make test TEST=<name> SEED=<n>` | one test, for example `make test TEST=swap_under_load SEED=3` |
| `make formal` | SymbiYosys proofs of fixed latency, context atomicity and ordering at `KW_CFG_FORMAL` |
| `make coverage` | every top-level test at `KW_CFG_SMALL` with line, branch and cover-point coverage, failing under 90%, on an unhit bin, or when the CI list misses a point that the whole list reaches |
| `make coverage-ci` | the same build and checks with only the tests of `dv/coverage/ci_tests.txt`, which reach every point that the whole list reaches |
| `make coverage-select` | `make coverage`, then a new `dv/coverage/ci_tests.txt` chosen from its per-test data |
| `make mutants` | every row of `dv/mutants/mutants.tsv` in one guarded build at `KW_CFG_SMALL`, each row's test run with `+MUTANT=<id>` |
| `make mutants MUTANT=<id>` | one row (or several) on its own copy of the sources at `KW_CFG_SMALL` |
| `make targets` | the four targets at their full figures on the shipped build (not in CI) |
| `make synth`, `make synth-unit UNIT=<unit>` | ASAP7 synthesis of every unit (or one) at full size and a timing table per stage (not in CI) |
| `make pnr`, `make pnr UNIT=<unit>` | OpenROAD layout and sign-off of every unit (or one) at 8 trees and 256 comparators (not in CI) |
| `make gls` | ORFS synthesis of the whole `kw_top` at `KW_CFG_SMALL`, the `smoke` and `random` seed 1 tests on its netlist in Verilator, and a reset of the netlist from unknown state in Icarus that fails on any unknown valid, ready or response output (not in CI, needs about 8 GB free) |

`SIM_BUILD=<build>` builds the top-level testbench at another build of the configuration struct, for
example `make test SIM_BUILD=KW_CFG_PNR BUILD_DIR=build/pnr TEST=smoke`, which builds several times
faster than the shipped size.

The build is chosen with one configuration struct, `kw_cfg_t` in `rtl/kw_pkg.sv`. `KW_CFG` is the
shipped build. `KW_CFG_PNR` (8 trees, 256 comparators) is used by `make pnr`, `KW_CFG_SMALL`
(2 trees, 64 comparators) by the coverage targets and `make mutants`, and `KW_CFG_FORMAL` (2 trees of
depth 2, 4 features, 16 comparators, 4 thresholds per feature, 4 instruments, 2 state words, 2 types of 4 descriptors, one
filter entry and a log FIFO of 2) by `make formal`.

## Results

Each figure below names the make target that measured it on this repository. The test figures
come from the `make test` step of one `.ci/run` on a clean clone, which built the testbench at the
shipped size and passed every unit testbench and all 45 top-level tests of the list (49 in all).

| Target (requirement) | Measured by | Figure |
|---|---|---|
| Every decision exactly L cycles after its trigger beat, L at most 10, zero spread | `make test` (`latency_sweep`, `random` seeds 1 to 3, `rate`, `swap_under_load`, `latency_soak` at 20,000 messages) | L = 10, spread 0 on every record of every test (768 records over 16 alignments and type offsets 0 and 2 in `latency_sweep`, 16,940 in `latency_soak`, the rest of its 20,003 messages counted drops) |
| Latency over 200,000 random messages | `make targets` (`latency_soak`) | L = 10, spread 0 over 200,004 messages (169,174 records, the rest counted drops), run once on the CI build of this RTL |
| No message lost or late with back-to-back 16-byte messages for 100,000 beats | `make test` (`rate`) | 72,728 messages, each with its record at L = 10 and none lost |
| 1,000 swaps under full load lose no message | `make targets` (`swap_under_load`) | 1,000 swaps (a fresh model every 50th) with 993,408 messages, each with its record, none lost and each with its context, L = 10, spread 0, run once on the CI build of this RTL in 2,919 s; `make test` runs 60 swaps with 74,028 records, none lost and each with its context |
| Retract exactly 4 cycles after the errored last beat | `make test` (`retract`, `random`) | every record, retracts included, is compared edge for edge with the model, which places each retract at E + 4 |
| 90% of RTL lines and branches, every cover point of the test plan | `make coverage` at `KW_CFG_SMALL` (every test of the list); `make coverage-ci` in CI (its 10 tests of `dv/coverage/ci_tests.txt`) | `make coverage` on this RTL: all 45 tests passed, lines 100% (715 of 715), branches 100% (529 of 529), 62 points excluded with a reason each, all 115 covergroup bins hit, and the CI list reaches all 944 points that the whole list reached. `make coverage-ci` gave the same figures |
| Fixed latency, context atomicity and ordering proved | `make formal` at `KW_CFG_FORMAL` | 41 properties pass, 30 by k-induction and 11 to a stated bound (depth 20 or 26), and all 11 cover points are reached, in 89 s on 8 cores; the scope of each proof is in the test plan |
| The synthesized netlist passes a top-level test and, started from X in Icarus, leaves reset with every control output known | `make gls` at `KW_CFG_SMALL` (not in CI) | The netlist of the whole `kw_top` has 609,055 cells, 57,745 flops and 20 RAM tiles, with +569.6 ps of setup slack before placement at the slow corner. `smoke` and `random` seed 1 pass on it in Verilator, with every record compared bit for bit at L = 10 and spread 0 (762 records in `random`). In Icarus 11 of the 14 valid, ready and response bits are unknown before reset, and all 14 are known and at their specified values from the fall of `rst_n` through 200 idle cycles after its rise, with the data inputs at zero and again unknown. The run took 58 minutes of synthesis, 11 minutes of flattening and 34 minutes of Verilator build, at up to 7.7 GB |
| 30 one-line RTL faults caught | `make mutants` at `KW_CFG_SMALL`, in CI | 30 rows in the guarded build of the 6-core CI run above: 27 killed, rows 4 and 21 proved equivalent with eqy (`dv/mutants/m4.eqy`, `m21.eqy`), none waived, and row 31 survived its test `same_instrument`. A guarded run with `cam_rewrite` killed row 31, and its row now names that test. Rows 3, 11 and 30 left the table because their lines are gone, and rows 31 to 33 were drawn in their place. The guarded verdicts of the 27 rows that also ran on their own copies match those runs |
| CI within 30 minutes on 8 cores and 100 minutes on 2 | `.ci/run` on a clean clone with an empty `HOME` | missed on 8 cores, not yet measured on a quiet machine: one run on 6 cores (`taskset -c 2-7`) of this 8-core machine, shared with layout and synthesis jobs, took 2,660 s (lint 3 min, elab 31 s, full-size testbench build 1,364 s, 49 tests about 7 min, proofs 95 s, coverage 213 s, mutants 581 s) and failed only because mutant 31 survived its test (see Known issues). On 2 cores (`taskset -c 0,1`, at the same time as the 6-core run) it took 4,774 s (79.6 minutes, within the 100-minute limit), with the full-size testbench build at 1,880 s, and failed only at the same mutant. Row 31 now names `cam_rewrite`, so neither run is of the exact commit that lands. |

### Synthesis

`make synth` synthesizes every unit of the shipped build on its own with the ORFS flow on ASAP7
(slang front end, `-noabc`, fakeregfile tiles behind `kw_ram_1r1w`) and times each netlist with
OpenSTA at the slow corner against `syn/kw.sdc` at 2.78 ns. Each unit is elaborated inside
`kw_top`, so its struct ports have their full-size widths. The per-tree node banks
(`kw_node_tree`), the pool rows of 32 comparators (`kw_binner_group`) and the feature lanes
(`kw_feature_lane`) are kept as modules, identical copies are merged, and ORFS maps each once with
`SYNTH_HIERARCHICAL=1`, because ABC did not finish within an hour on the flat netlists.
`make synth-unit UNIT=kw_front` synthesizes `kw_ingress`, `kw_msgsplit` and `kw_extract` together,
so that the front-end paths are timed whole. A registered unit port is given a fifth of the period
on each side, and the four unit outputs that are not registered share one period with the unit
that they drive, as `syn/kw.sdc` states. The timing is before placement (ideal clock, no wire
load), and only data pins and outputs are checked, because the reset net is not buffered yet.
`scripts/synth_table.py` prints a unit's figures and its slack per stage edge.

The figures below come from `make synth-unit` runs of each unit on a machine shared with other
jobs. Where the RTL changed after the run, the table says how.

| Unit | Cells | Flops | Area (um2) | Worst setup slack (ps) | RTL |
|---|---:|---:|---:|---:|---|
| `kw_ingress` | 7,742 | 2,097 | 1,356 | +532.0 | current |
| `kw_msgsplit` | 2,550 | 258 | 314 | +723.1 | current |
| `kw_extract` | 94,236 | 9,897 | 11,247 | +682.7 | current |
| `kw_front` (the three above together) | 104,877 | 12,251 | 12,892 | +1,053.5 | current |
| `kw_instcam` | 118,714 | 16,808 | 15,985 | +508.4 | current |
| `kw_state` (20 RAM tiles) | 38,610 | 4,848 | 10,555 | +397.1 | current |
| `kw_feature` | 135,840 | 5,146 | 14,235 | +938.1 | current |
| `kw_binner` | 1,399,247 | 60,998 | 148,077 | +711.9 | current (the generate form of each row's comparators gave 1,404,911 cells and +716.4 ps) |
| `kw_node` | 1,084,714 | 48,428 | 122,745 | +128.0 | the same logic with each tree's node walk as generate scopes; the loop that replaced it was not synthesized here |
| `kw_tree` | 503,284 | 66,506 | 61,614 | +858.0 | current |
| `kw_align` | 22,803 | 3,856 | 3,052 | +719.8 | current |
| `kw_ctx` | 4,863 | 511 | 676 | +1,624.0 | current |
| `kw_csr` | 15,084 | 2,725 | 2,185 | +1,558.0 | current |

Per stage edge, the slack of the paths that end there:

| Edge | Worst setup slack (ps) | Unit and path |
|---|---:|---|
| E1 | +1,089.9 | `kw_front`, type entry registers of `kw_extract` (`kw_extract` alone +775.8) |
| E2 | +1,310.2 | `kw_front`, gather registers of `kw_extract` (`kw_extract` alone: field overflow count +682.7, lane selects +979.1) |
| E3 | +397.1 | `kw_state`, the state RAM side of the CAM crossing (the `kw_instcam` side has +508.4) |
| E4 | +1,266 | `kw_feature`, field minus offset |
| E5 | +1,177 | `kw_feature`, feature values (`kw_binner` lane selects +1,624) |
| E6 | +711.9 | `kw_binner`, bins per feature |
| E7 | +128.0 | `kw_node` side of the node to tree crossing (`dirs_t`, half the period); the node banks +1,497 and `kw_tree` alone +858.0 |
| E8 | +1,768.5 | `kw_tree`, carry-save sum with the action thresholds |
| E9 | +719.8 | `kw_align`, from the `score_t` crossing to the port register (`kw_tree`'s side +983.5) |
| E10 | +719.8 | `kw_align` port register |

### Layout

`make pnr` lays out each unit on its own with the stock ORFS flow on ASAP7, from one configuration
(`syn/config.mk`) and one set of constraints (`syn/kw.sdc`, 2.78 ns). It uses `KW_CFG_PNR`, which
has 8 trees and 256 comparators and the shipped size of everything else. Each unit is elaborated
inside `kw_top` as for synthesis, then placed, given a clock tree and routed, and
`syn/pnr/report.tcl` checks the result with OpenRCX parasitics at the slow (WC) and fast (BC)
corners. The target fails on an unrouted net, a router violation, or negative setup or hold slack
at either corner. `make pnr UNIT=<unit> NUM_CORES=<n>` lays out one unit with n threads, and its
reports are in `<BUILD_DIR>/pnr/<unit>/`.

A unit with many ports for its logic gets a lower utilization, so that every pin fits on its die
edge. Timing is repaired to a margin of 20 ps for setup and 10 ps for hold, and the repair may
add as many buffers as the unit has instances, because every port that reaches a flop through no
logic needs hold buffers of its own (`syn/pnr/repair.tcl`). The 20 RAM tiles of
`kw_state` are placed by `syn/pnr/macros.tcl` as a fixed grid in the middle of the core, with a
10 um routing channel on the pin side of each column. Port delays are taken from the clock arrival
at one of the unit's own flops, so that after clock tree synthesis the registers beyond the ports
see the unit's insertion delay at each corner, as they would on a balanced clock tree.

These runs were made on the RTL before the front end was re-pipelined (so the `kw_msgsplit` row is of the earlier front end) and before the comparator and node loops. The figures come from one `make pnr UNIT=<unit> NUM_CORES=3` run of each unit on a machine shared
with other jobs (load average 20 to 45 on 8 cores), so the run times are several times those of an
idle machine. Slack is the worst slack with the total negative slack in brackets, in ps. Cells
include the buffers that the flow inserts, and area is that of cells and RAM tiles.

| Command | Cells | Area (um2) | Setup WC | Setup BC | Hold WC | Hold BC | Router violations | Time | Memory | Result |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| `make pnr UNIT=kw_msgsplit` | 3,982 | 421 | +6.0 (0) | +47.5 (0) | +4.0 (0) | -23.4 (-2,821) | 0 | 41 min | 3.1 GB | miss, hold at BC |
| `make pnr UNIT=kw_ctx` | 7,533 | 872 | +1,271.0 (0) | +1,769.9 (0) | +64.6 (0) | +11.3 (0) | 0 | 73 min | 2.9 GB | pass |
| `make pnr UNIT=kw_ingress` | 17,347 | 2,103 | +56.1 (0) | +674.7 (0) | +59.5 (0) | +1.1 (0) | 0 | 146 min | 6.0 GB | pass |
| `make pnr UNIT=kw_csr` | 22,100 | 2,690 | +1,296.4 (0) | +1,770.9 (0) | +53.3 (0) | +6.2 (0) | 0 | 124 min | 6.7 GB | pass |
| `make pnr UNIT=kw_align` | | | | | | | | | | not run |
| `make pnr UNIT=kw_state` | | | | | | | | | | stopped in clock tree synthesis (see below) |

`kw_msgsplit` misses hold at the fast corner on about 120 bits of `split_o` that come from
`beat_i` through logic alone (for example `beat_i[145]` to `split_o[58]`). The two crossing budgets
of `syn/kw.sdc` leave 90 ps for that logic at the slow corner. The minimum port delays and the clock
uncertainty ask for at least about 50 ps on the same paths at the fast corner, and logic that slow
at the fast corner takes more than 90 ps at the slow one, so no buffering meets both. The fix
belongs in the RTL or in the crossing budgets, and none has been made.

`kw_state` placed with +246 ps of setup slack, but in clock tree synthesis the hold repair stopped
improving at -35.7 ps (total -1,204 ps) on flops that a port drives through one buffer (for example
`slot_i[62]`, whose only load has 2.1 ns of setup slack), while it kept adding buffers elsewhere.
The same stall came back when the run was resumed from its placement with the raised buffer cap.
Both runs were stopped by hand, the first after about 6,000 buffers, and the cause has not been
found.

The `kw_ingress` and `kw_csr` runs were suspended from outside the flow for about 30 minutes in
detailed routing, which is part of their run times. Their hold repair after clock tree synthesis
inserted 7,199 and 3,411 buffers, so their area is 56% and 24% above synthesis.
`kw_align` was not started, because only two layouts were run at a time on this machine.

`kw_msgsplit` and `kw_ctx` ran before the hold margin was lowered from 20 to 10 ps and the buffer
cap raised (`syn/pnr/repair.tcl`), and their figures were checked again with the current
`syn/pnr/report.tcl`.

#### Units past 40,000 cells

Six units are larger than 40,000 cells at the layout build, and they have not been laid out. At
about 18 GB for 60,000 cells they would also pass the 20 GB memory limit of the target. The table
gives the ORFS synthesis cell count of five trial builds of the configuration struct, made with
`scripts/orfs.sh synth` on a copy of the sources. Every size that a trial build does not name is
that of the layout build.

| Trial build | Trees | Comparators | Instruments | Types | Descriptors | Features | Feature lanes |
|---|---:|---:|---:|---:|---:|---:|---:|
| A | 1 | 64 | 64 | 4 | 16 | 16 | 8 |
| B | 2 | 64 | 64 | 4 | 16 | 16 | 8 |
| C | 1 | 64 | 64 | 4 | 8 | 16 | 8 |
| D | 1 | 32 | 64 | 4 | 8 | 8 | 4 |
| E | 1 | 32 | 64 | 4 | 8 | 8 | 2 |

| Unit | Cells at the layout build | Cells at trial builds |
|---|---:|---|
| `kw_extract` | 97,889 | A 50,983, C 37,167 |
| `kw_instcam` | 118,714 | A 30,140 |
| `kw_feature` | 138,265 (before its rewrite) | A 89,335, D 41,136, E 24,396 |
| `kw_binner` | not synthesized | A 78,633, D 24,715 |
| `kw_node` | 271,391 | A 24,022 |
| `kw_tree` | not synthesized (503,284 at 32 trees) | A 17,009, B 32,696 |

Going by these figures, build E brings each of the six under 40,000 cells (`kw_binner` was
measured at build D, which has more feature lanes). It is not in `rtl/kw_pkg.sv` yet. The figures
at the layout build for `kw_extract`, `kw_instcam`, `kw_feature` and `kw_node` are those of the
synthesis table. The first three elaborate to the same netlist at both builds. At build E the
carry-save sum of `kw_tree` and the context select of `kw_node` are far smaller than at the shipped
size, so their layout would say little about E7 and E8, which rest on the synthesis figures.

## Known issues

| Item | Reason |
|---|---|
| Coverage in CI from a chosen list | CI runs the 10 tests of `dv/coverage/ci_tests.txt`, chosen by `make coverage-select` from a run of the whole list, on a build compiled at -O0. `make coverage` checks that the list still reaches every point that the whole list reaches, but CI does not run the whole list, so after a change to the RTL or the tests CI can pass with fewer points reached until `make coverage` is run. |
| CI time | The full-size testbench build is most of the CI time. It was cut from over two hours to about 25 CPU-minutes of gcc by writing the comparator pool and node walk as loops (Verilator had turned each generate scope into flat code), and by building with `-fno-dfg`, `--output-split-cfuncs 3000` and `--output-groups 0`. The runs recorded above were made on a machine shared with layout jobs that swapped it during the 6-core build, so a quiet 8-core figure is not known and may still be over the 30-minute aim. |
| Layout incomplete | Of the six units that fit, `kw_ctx`, `kw_ingress` and `kw_csr` pass `make pnr`, `kw_msgsplit` misses hold at the fast corner by 23.4 ps on its `beat_t` to `split_t` paths, `kw_state` stalled in hold repair, and `kw_align` was not run. The six units past 40,000 cells need a reduced build that `rtl/kw_pkg.sv` does not have yet, so `make pnr` without `UNIT=` fails on them. |
| Node to tree crossing margin | `kw_node` drives `dirs_t` with +128.0 ps before placement. In the hierarchical netlist the fanout of the slot's context and the bins to the 32 tree instances is unbuffered, so the margin is expected to shrink after placement. The whole path through `kw_node` and `kw_tree` has not been synthesized together. |
| Synthesis of the loop form of `kw_node_tree` | `kw_node_tree` was rewritten from generate scopes into a loop for the simulator after its synthesis run. The loop unrolls into the same per-node logic, but the `kw_node` figures in the synthesis table come from the generate form. `kw_binner_group` went through the same rewrite and was synthesized again in its loop form (the table's figure). |
| Front-end timing is before placement | `split_t.current` passes the `kw_ingress` capture flops through `kw_msgsplit` without logic, and only the joint `kw_front` run times that wire. The `valid` and `start` fields of `beat_t` pass one AND gate after their flops and are budgeted as registered. |
| Start alignments and message lengths come from the frame generator | The testbench draws ensembles, gaps, bursts, live writes and swap points with `randomize()`, but the frames, and so their alignments and lengths, are built by `dv/gen/kw_gen.py` before the simulation starts. |
| Solver limits of Verilator 5.052 | `dist` constraints, signed ranges under `->`, and rand array indices are mishandled by its z3 interface, so branch percentages and per-entry values are drawn from `kw_rng` within the limits that `randomize()` chose. The heavy tests run 21% to 32% longer than before, waiting for z3. |
| Record and retract on one edge | If a record and a retract fell due on the same edge, `kw_align` would send the retract and lose the record while counting it. The design argues that this cannot happen (design review row 18), and the proof `link` holds it to depth 26 only. |
| `kw_ctx` in-flight counter | Its 8-bit count of a context's messages in flight does not saturate. The proof `context` assumes fewer than 255 messages in flight, which the pipeline depth and the 8 messages per datagram keep far away. |
| Coverage measure | Verilator gives line points to procedural blocks only, so continuous assignments are not in the line figure. Toggle, expression and FSM coverage are not measured. Coverage is measured at `KW_CFG_SMALL`, so the tree and comparator instances beyond its 2 trees and 64 comparators are not measured. |
| Action thresholds at the score limits | No test sets a buy threshold at the lowest score or a sell threshold at the highest together with a saturated score. The folded threshold compare in `kw_tree` is checked there by its assertion only. |
