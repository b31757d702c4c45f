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
`read_slang`, SymbiYosys with yices (`make formal`), Python 3 with scapy and GNU make. `make mutants` also needs eqy, and with `MUTANT=`
ccache. `.ci/run` installs scapy and z3 and runs the same checks as CI.

| Command | What it does |
|---|---|
| `make ci` | `lint`, `elab`, `test`, `formal`, `coverage-ci` and `mutants`, as CI runs them |
| `make lint` | Verilator `-Wall` and slang on the shipped, layout, reduced layout and proof builds |
| `make elab` | Yosys elaboration of the shipped build, failing on latches, loops inside a module, undriven and multiply driven nets (a loop across units is left to Verilator lint) |
| `make test` | every unit testbench and every top-level test in `dv/tests/tests.txt` |
| `make test TEST=<name> SEED=<n>` | one test, for example `make test TEST=swap_under_load SEED=3` |
| `make formal` | SymbiYosys proofs of fixed latency, context atomicity and ordering at `KW_CFG_FORMAL` |
| `make coverage` | every top-level test at `KW_CFG_SMALL` with line, branch and cover-point coverage, failing under 90%, on an unhit bin, or when the CI list misses a point that the whole list reaches |
| `make coverage-ci` | the same build and checks with only the tests of `dv/coverage/ci_tests.txt`, which reach every point that the whole list reaches |
| `make coverage-select` | `make coverage`, then a new `dv/coverage/ci_tests.txt` chosen from its per-test data |
| `make mutants` | every row of `dv/mutants/mutants.tsv` in one guarded build at `KW_CFG_SMALL`, each row's test run with `+MUTANT=<id>` |
| `make mutants MUTANT=<id>` | one row (or several) on its own copy of the sources at `KW_CFG_SMALL` |
| `make targets` | the four targets at their full figures, and `random` seed 4, on the shipped build (not in CI) |
| `make synth`, `make synth-unit UNIT=<unit>` | ASAP7 synthesis of every unit (or one) at full size and a timing table per stage (not in CI) |
| `make pnr`, `make pnr UNIT=<unit>` | OpenROAD layout and sign-off of every unit (or one) at the layout builds (not in CI) |
| `make gls` | ORFS synthesis of the whole `kw_top` at `KW_CFG_SMALL`, the `smoke` and `random` seed 1 tests on its netlist in Verilator, and a reset of the netlist from unknown state in Icarus that fails on any unknown valid, ready or response output (not in CI, needs about 14 GB free, because the Icarus build of about 6 GB runs beside the flattening of about 7 GB) |

`SIM_BUILD=<build>` builds the top-level testbench at another build of the configuration struct, for
example `make test SIM_BUILD=KW_CFG_PNR BUILD_DIR=build/pnr TEST=smoke`, which builds several times
faster than the shipped size.

The build is chosen with one configuration struct, `kw_cfg_t` in `rtl/kw_pkg.sv`. `KW_CFG` is the
shipped build. `KW_CFG_PNR` (8 trees, 256 comparators) and `KW_CFG_PNR_REDUCED` (1 tree, 32
comparators, 64 instruments, 4 types of 8 descriptors, 8 features, 2 feature lanes) are used by
`make pnr`, `KW_CFG_SMALL` (2 trees, 64 comparators) by the coverage targets, `make mutants` and
`make gls`, and `KW_CFG_FORMAL` (2 trees of
depth 2, 4 features, 16 comparators, 4 thresholds per feature, 4 instruments, 2 state words, 2 types of 4 descriptors, one
filter entry and a log FIFO of 2) by `make formal`.

## Release status

This version is not release 1.0. Every feature is in RTL and tested at the top level, the targets
are measured, and coverage, proofs and mutants pass in CI, but `make pnr` is not clean. Ten of the
twelve units pass. `kw_state` meets setup and hold at global route, but its detailed route stops
on pins of the RAM tiles that it cannot reach in the routing channel of one tile column, and
`kw_extract` routes cleanly but misses hold at the fast corner by 5.2 ps after sign-off parasitics
(see Layout and Known issues).

## Results

Each figure below names the make target that measured it on this repository. The test figures
come from the `make test` step of `.ci/run` on a clean clone of this RTL and testbench, which built
the testbench at the shipped size and passed every unit testbench and all 46 top-level tests of the
list (50 in all). `random` seed 4, which `make targets` runs, also passes on that build with the
strengthened feed of `random` (`make test TEST=random SEED=4`). The targets of `make targets` other than
`swap_under_load` were run again on that build, through `scripts/run_tests.py --list` with the
other lines of `dv/tests/targets.txt`, and gave the figures below (`latency_soak` 200,004 messages
with 169,174 records at L = 10 and spread 0). The 1,000 swaps of `swap_under_load` come from a run
on this RTL made before the new invariants of the proofs `link` and `messages` were added to the
testbench as assertions.

| Target (requirement) | Measured by | Figure |
|---|---|---|
| Every decision exactly L cycles after its trigger beat, L at most 10, zero spread | `make test` (`latency_sweep`, `random` seeds 1 to 3, `rate`, `swap_under_load`, `latency_soak` at 20,000 messages) | L = 10, spread 0 on every record of every test (768 records over 16 alignments and type offsets 0 and 2 in `latency_sweep`, 16,940 in `latency_soak`, the rest of its 20,003 messages counted drops) |
| Latency over 200,000 random messages | `make targets` (`latency_soak`) | L = 10, spread 0 over 200,004 messages (169,174 records, the rest counted drops), run once on the CI build of this RTL |
| No message lost or late with back-to-back 16-byte messages for 100,000 beats | `make test` (`rate`) | 72,728 messages, each with its record at L = 10 and none lost |
| 1,000 swaps under full load lose no message | `make targets` (`swap_under_load`) | 1,000 swaps (a fresh model every 50th) with 993,408 messages, each with its record, none lost and each with its context, L = 10, spread 0, run once on the CI build of this RTL in 2,919 s; `make test` runs 60 swaps with 74,028 records, none lost and each with its context |
| Retract exactly 4 cycles after the errored last beat | `make test` (`retract`, `random`) | every record, retracts included, is compared edge for edge with the model, which places each retract at E + 4 |
| 90% of RTL lines and branches, every cover point of the test plan | `make coverage` at `KW_CFG_SMALL` (every test of the list); `make coverage-ci` in CI (its 10 tests of `dv/coverage/ci_tests.txt`) | `make coverage-ci` in the `.ci/run` below: lines 100% (715 of 715), branches 100% (529 of 529), 62 points excluded with a reason each, all 115 bins of the 15 covergroups hit. The last `make coverage` (all 46 tests passed, the same figures, and the CI list reaching all 944 points that the whole list reached) ran before `lane_alignment`, `random` and `same_instrument` were strengthened and has not been repeated |
| Fixed latency, context atomicity and ordering | `make formal` at `KW_CFG_FORMAL` | 79 properties pass, all by k-induction, and all 13 cover points are reached, in 51 s in the `.ci/run` below. Every assumption of the pipeline and context proofs is proved by another proof. The proof `messages` also assumes that a known type's trigger ends at or before byte 262, which every shadow write keeps (see Known issues). The scope of each proof is in the test plan |
| The synthesized netlist passes a top-level test and, started from X in Icarus, leaves reset with every control output known | `make gls` at `KW_CFG_SMALL` (not in CI) | The netlist of the whole `kw_top` has 609,055 cells, 57,745 flops and 20 RAM tiles, with +569.6 ps of setup slack before placement at the slow corner. `smoke` and `random` seed 1 (as it was before its feed gave most features thresholds) pass on it in Verilator, with every record compared bit for bit at L = 10 and spread 0 (762 records in `random`). In Icarus 11 of the 14 valid, ready and response bits are unknown before reset, and all 14 are known and at their specified values from the fall of `rst_n` through 200 idle cycles after its rise, with the data inputs at zero and again unknown. The run took 58 minutes of synthesis, 11 minutes of flattening and 34 minutes of Verilator build, at up to 7.7 GB |
| 30 one-line RTL faults caught | `make mutants` at `KW_CFG_SMALL`, in CI | in the `.ci/run` below, all 30 rows (29 in the guarded build and row 26 on its own copy): 28 killed and rows 4 and 21 proved equivalent with eqy on a copy of the changed expression at the unit's widths (`dv/mutants/m4.eqy`, `m21.eqy`), none waived, in 373 s. Rows 13, 19 and 31 survived their first tests, which were strengthened and now kill them (rows 13 and 31 through design assertions only, see Known issues). Rows 3, 11 and 30 left the table because their lines are gone, and rows 31 to 33 were drawn in their place |
| CI within 30 minutes on 8 cores and 100 minutes on 2 | `.ci/run` on a clean clone with an empty `HOME` | This RTL and testbench: every step passed in 2,051 s with `NPROC=4`, on an 8-core machine running a 3-thread detailed route and, for part of the time, a synthesis beside it: lint, elab 89 s, full-size testbench build 565 s, 50 tests, proofs 51 s, coverage build 225 s and tests 47 s, mutants 373 s. That is not a measure of the target. The last run with all 8 cores took 1,610 s (26.8 minutes) on an earlier commit of the same RTL, with one two-thread layout beside it. On 2 cores (`taskset -c 0,1`) an earlier run took 4,774 s (79.6 minutes) and failed at mutant row 31, which then survived its test |

### Synthesis

`make synth` synthesizes every unit of the shipped build on its own with the ORFS flow on ASAP7
(slang front end for extraction and flat units, the Yosys reader for units with kept blocks, `-noabc`, fakeregfile tiles behind `kw_ram_1r1w`) and times each netlist with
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

The figures below come from `make synth-unit UNIT=<unit>` runs on this RTL, one unit at a time on a
machine shared with layout jobs. Every unit but `kw_binner` was run again on this RTL and gave the
same figures as before, except `kw_node` (its node walk is now a loop) and `kw_tree` (its side of
the node to tree crossing is now 1,000 ps). `kw_binner` comes from an earlier run on the same RTL.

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
| `kw_node` | 1,087,434 | 48,428 | 124,105 | +538.5 | current, the same with and without the constant propagation that `syn/config.mk` now sets for `kw_node`, because at this size no bin is constant (7.3 min, 4.2 GB, most of it OpenSTA on the flat netlist) |
| `kw_tree` | 503,284 | 66,506 | 61,614 | +468.0 | current (20 min, 1.9 GB) |
| `kw_align` | 22,803 | 3,856 | 3,052 | +719.8 | current |
| `kw_ctx` | 4,863 | 511 | 676 | +1,624.0 | current |
| `kw_csr` | 15,084 | 2,725 | 2,185 | +1,558.0 | current |

Per stage edge, the slack of the paths that end there:

| Edge | Worst setup slack (ps) | Unit and path |
|---|---:|---|
| E0 | +2,144.0 | `kw_ingress`, `s_axis_tvalid` to its capture flop, with no logic between (the data, keep, last and user bits +2,157.6) |
| E1 | +1,089.9 | `kw_front`, type entry registers of `kw_extract` (alone: `kw_msgsplit` +723.1 from the payload end crossing, `kw_extract` +775.8) |
| E2 | +1,053.5 | `kw_front`, field overflow count of `kw_extract` (`kw_extract` alone: field overflow count +682.7, lane selects +979.1) |
| E3 | +397.1 | `kw_state`, the state RAM side of the CAM crossing (the `kw_instcam` side has +508.4) |
| E4 | +1,265.9 | `kw_feature`, field minus offset (`kw_state` +1,352.8) |
| E5 | +1,176.9 | `kw_feature`, feature values (`kw_state` +1,277.5; the `kw_binner` lane selects were not timed in its last run) |
| E6 | +711.9 | `kw_binner`, bins per feature |
| E7 | +468.0 | `kw_tree` side of the node to tree crossing (`dirs_t`, 1,000 ps), through the leaf select to the leaf registers. The `kw_node` side (1,780 ps) has +538.5 and the node banks +1,516.7 |
| E8 | +1,768.5 | `kw_tree`, carry-save sum with the action thresholds (the threshold sums of each instrument) |
| E9 | +719.8 | `kw_align`, from the `score_t` crossing to the port register (`kw_tree`'s side +983.5) |
| E10 | +2,005.0 | `kw_align`, from the port register to `m_dec_data` |

The `kw_node` side of the crossing is timed with the context id of `slot_i` driven ideally, as
every input port is. That bit reaches 96 loads, three per tree. Driven by one `BUFx12f` the side
keeps +421.9 ps, and by one `BUFx2` it drops to -56.4 ps (OpenSTA on the flattened netlist of
`make synth-unit UNIT=kw_node`, with `set_driving_cell` on that port), so the crossing relies on the layout of
the whole block buffering that net, which no layout here shows at the shipped size.

### Layout

`make pnr` lays out each unit on its own with the stock ORFS flow on ASAP7, from one configuration
(`syn/config.mk`) and one set of constraints (`syn/kw.sdc`, 2.78 ns). The whole block is far past
40,000 cells at every build that the testbench runs (609,055 cells at `KW_CFG_SMALL`, from
`make gls`), so it is laid out unit by unit. Six units use the layout build `KW_CFG_PNR` (8 trees,
256 comparators and the shipped size of everything else). The six that pass 40,000 cells at that
build (`kw_extract`, `kw_instcam`, `kw_feature`, `kw_binner`, `kw_node` and `kw_tree`) use the
reduced layout build `KW_CFG_PNR_REDUCED` (1 tree, 32 comparators, 64 instruments, 4 types of 8
descriptors, 8 features and 2 feature lanes), which brings each of them under 40,000 cells (see
Reduced layout build below). Each unit is elaborated inside `kw_top` as for synthesis, then placed, given a clock
tree and routed, and `syn/pnr/report.tcl` checks the result with OpenRCX parasitics at the slow
(WC) and fast (BC) corners. The target fails on an unrouted net, a router violation, or negative
setup or hold slack at either corner. `make pnr UNIT=<unit> NUM_CORES=<n>` lays out one unit with
n threads, and its reports are in `<BUILD_DIR>/pnr/<unit>/`. `PNR_RESUME=1` continues a stopped layout after
its last finished stage. That is sound only when no setting in `syn/config.mk` has changed, because
ORFS does not see such a change (it does redo the stages after a changed `syn/kw.sdc`).

A unit with many ports for its logic gets a lower utilization, so that every pin fits on its die
edge, and `kw_instcam` and `kw_extract` get a lower utilization and density and a derated global
route, so that their detailed route converges (see below). Timing is repaired to a margin of 20 ps for setup and 10 ps for hold, and the repair may add
as many buffers as the unit has instances, because every port that reaches a flop through no logic
needs hold buffers of its own (`syn/pnr/repair.tcl`). `kw_state` repairs hold to zero slack, as
`syn/config.mk` explains: with a 10 ps margin its first repair pass visits about 4,000 endpoints
one buffer at a time, and the port paths that need a second pass wait behind them. After global
route, `syn/pnr/post_grt.tcl` times hold with the global route parasitics and, while any endpoint
is negative, repairs it to 10 ps and routes the changed nets again, at most three times, because
the incremental route after the flow's own repair can move hold by 20 ps or more near the RAM
tiles. The 20 RAM
tiles of `kw_state` are placed by `syn/pnr/macros.tcl` as a fixed grid in the middle of the core,
with a 10 um routing channel on the pin side of each column. Port delays are taken from the clock
arrival at one of the unit's own flops, so that after clock tree synthesis the registers beyond the
ports see the unit's insertion delay at each corner, as they would on a balanced clock tree.

The figures come from `make pnr UNIT=<unit> NUM_CORES=<n>` runs (n = 2 to 5) on this RTL, with
several layouts, a gate-level run or a CI run sharing an 8-core machine, so the times are well above
those of an idle machine. The first six rows and `kw_state`'s earlier attempts predate the hold
check after global route (`syn/pnr/post_grt.tcl`), which acts only where hold is negative after
global route, and the split of the node to tree crossing in `syn/kw.sdc`, which does not touch
their ports. `syn/pnr/report.tcl` now signs off against the constraints of the repository rather
than the copy that the flow took at its start. Slack is the worst slack with the total negative
slack in brackets, in ps. Cells include the buffers that the flow inserts, and area is that of cells
and RAM tiles.

| Command | Build | Cells | Area (um2) | Setup WC | Setup BC | Hold WC | Hold BC | Router violations | Time | Memory | Result |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| `make pnr UNIT=kw_msgsplit` | `KW_CFG_PNR` | 3,832 | 409 | +485.2 (0) | +950.8 (0) | +45.8 (0) | +5.5 (0) | 0 | 29 min | 1.9 GB | pass |
| `make pnr UNIT=kw_ctx` | `KW_CFG_PNR` | 6,921 | 827 | +1,268.9 (0) | +1,775.5 (0) | +52.5 (0) | +5.3 (0) | 0 | 49 min | 3.0 GB | pass |
| `make pnr UNIT=kw_ingress` | `KW_CFG_PNR` | 16,943 | 2,079 | +332.3 (0) | +884.3 (0) | +51.5 (0) | +3.8 (0) | 0 | 112 min | 4.4 GB | pass |
| `make pnr UNIT=kw_csr` | `KW_CFG_PNR` | 22,100 | 2,690 | +1,296.4 (0) | +1,770.9 (0) | +53.3 (0) | +6.2 (0) | 0 | 124 min | 6.7 GB | pass, from an earlier run on the same `kw_csr` RTL and settings |
| `make pnr UNIT=kw_align` | `KW_CFG_PNR` | 27,753 | 3,467 | +547.4 (0) | +707.5 (0) | +47.8 (0) | +4.7 (0) | 0 | 144 min | 6.8 GB | pass |
| `make pnr UNIT=kw_feature` | `KW_CFG_PNR_REDUCED` | 26,279 | 2,899 | +794.4 (0) | +1,561.5 (0) | +37.7 (0) | +4.8 (0) | 0 | 156 min | 6.3 GB | pass |
| `make pnr UNIT=kw_binner` | `KW_CFG_PNR_REDUCED` | 22,151 | 2,597 | +569.5 (0) | +1,371.1 (0) | +38.3 (0) | +2.0 (0) | 0 | 120 min | 6.6 GB | pass |
| `make pnr UNIT=kw_tree` | `KW_CFG_PNR_REDUCED` | 19,954 | 2,444 | +299.2 (0) | +651.7 (0) | +56.4 (0) | +5.1 (0) | 0 | 108 min | 6.1 GB | pass, laid out with the earlier even split of `dirs_t` (+689.2 and +1,041.7 ps setup then) and signed off again against the current split |
| `make pnr UNIT=kw_instcam` | `KW_CFG_PNR_REDUCED` | 34,545 | 4,544 | +253.1 (0) | +754.8 (0) | +48.0 (0) | +5.1 (0) | 0 | 195 min | 11.5 GB | pass (third attempt, utilization 25, density 0.45, layer adjustment 0.40) |
| `make pnr UNIT=kw_extract` | `KW_CFG_PNR_REDUCED` | 40,630 | 4,458 | +443.8 (0) | +1,336.4 (0) | +52.6 (0) | -5.2 (-24.9) | 0 | 250 min, of which about 34 min paused | 12.3 GB | miss (second attempt, utilization 25, density 0.45, layer adjustment 0.40): hold at the fast corner after sign-off parasitics |
| `make pnr UNIT=kw_state` | `KW_CFG_PNR` | 50,518 at global route | 11,329 before the hold check | +211.7 (0) at global route | +478.5 (0) at global route | +49.9 (0) at global route | +8.2 (0) at global route | detailed route stopped by 19 unroutable nets | 167 min to global route, 14 min of detailed routing | 13.3 GB | miss (fourth attempt): the detailed router found no path for 19 nets in the routing channel of one column of RAM tiles |
| `make pnr UNIT=kw_node` | `KW_CFG_PNR_REDUCED` | 17,481 | 2,128 | +171.0 (0) | +664.1 (0) | +49.7 (0) | +5.9 (0) | 0 | 111 min | 5.4 GB | pass (third attempt, constants propagated into `kw_node_tree`) |

`kw_binner` and `kw_tree` ran through in one `make pnr` each. Their make runs reported a failure
after the sign-off had passed, because `scripts/orfs.sh` was edited while they ran and bash read
the changed file at the old offset. `kw_tree` was then signed off again against the current
constraints with the sign-off step of `make pnr` (`syn/pnr/report.tcl` on the routed database).

`kw_instcam` and `kw_extract` did not finish detailed routing in their earlier attempts at
utilization 40 and density 0.60, with violations falling on every pass but 813 and 1,627 left
after more than three hours. Global route had no overflow, but it filled every allowed M2 track in
6 to 9% of the gcells, and 77% of the first pass's violations in `kw_instcam` are on M2, mostly
end-of-line spacing next to cell pins. The wiring comes from the logic rather than from one
region. In `kw_instcam` each entry's 64 key flops sit together while every key bit reaches all
entries, so the commit key and entry selects (26% of the global route wire), the lookup key (17%)
and the key readback multiplexer (23%) cross the whole array, against 10% for the compare. In
`kw_extract` the E3 field gather, 64 byte multiplexers of 32 inputs fed by the 256-bit window,
takes 55% of the wire, and the densest gcells are at the west edge where the window enters. Both
units now get utilization 25, density 0.45 and a global route layer adjustment of 0.40
(`syn/pnr/fastroute.tcl`), as `syn/config.mk` explains. With them `kw_instcam` routed with 6,813,
810, 356, 2 and 0 violations in its five passes, and `kw_extract` routed with 9,168, 1,219, 624, 8 and 0 violations, but misses hold at the fast corner
after sign-off by 5.2 ps (total -24.9 ps). The failing paths run from the `field_o` flops through
an inverter and the output buffer to the `field_o` ports, with the 20 ps minimum output delay and
the 50 ps clock uncertainty, which `syn/kw.sdc` applies to hold as well. The hold repair of the
flow left them at its 10 ps margin with global route parasitics, and the OpenRCX parasitics of
sign-off took at least 15 ps of that. Its detailed route was paused twice, for about 17 minutes each,
to keep three detailed routes within the memory of the machine.

`kw_state` repairs hold after clock tree synthesis to zero slack. At global route the repair of
the flow ends at +0.03 ps, but the incremental route after it leaves RAM write pins at -23.4 ps at
the fast corner (`pending_words_q[333]` to the `wdata_in[13]` pin of a tile). The check after
global route (`syn/pnr/post_grt.tcl`) repairs hold with the global route parasitics to the usual
10 ps margin and routes the changed nets again: the worst hold slack was -23.4, -8.3 and -2.9 ps
before its three passes and +8.2 ps after them, with the setup slack at +211.7 ps and 6 pins over
the slew limit. The fourth attempt repeated these figures exactly and took 44 minutes for the check.
Its detailed route then stopped after 14 minutes with `DRT-0255`: the maze router found no path for
19 nets, all in routing boxes at x = 103.7 to 107.7 um. That is the 10 um channel on the pin side
of the grid column that holds the tiles `u_state_ram.g_row[1].g_column[0]` to `[3]`, and the
failing pins are their `wdata_in`, `wmask_in`, `rdata_out`, `waddr_in` and `rclk` pins and two
cells next to them. Each column of four tiles brings about 800 pins, all on M4 on one edge, into a
channel 10 um wide, and the router also warned that no routing track passes through the centre of
at least 1,000 tile pins. A wider channel or fewer tiles per column in `syn/pnr/macros.tcl` is the
next step, and it needs a layout from the floorplan on. The detailed route was run with 5 threads
after the layout was resumed from its global route (`make pnr UNIT=kw_state PNR_RESUME=1`), because
the first 2-thread start of it was stopped to give it the cores of a paused route.

`kw_node` missed setup in its first attempt with the even split of the node to tree crossing
(-54.0 ps during the repair at global route, on all 63 `dirs_o` bits, from the context id of
`slot_i`). The routed `kw_tree` needs about 650 ps of its side, so `syn/kw.sdc` gives `kw_node`
1,780 ps from the clock edge (which includes the 556 ps port delay of `slot_i`) and `kw_tree`
1,000 ps. In the second attempt 2,296 pins inside the kept `kw_node_tree` were over the 320 ps slew
limit, and `repair_design` repaired none of them. `kw_node` pads the bins of its features to 32
feature codes with zeros, and hierarchical synthesis mapped `kw_node_tree` without those constants,
so about half of its cells selected and compared constant bins fed from tie cells. Timing treats
such nets as constant, and `repair_design` skips a constant driver. `syn/config.mk` now sets
`SYNTH_OPT_HIER` for `kw_node`, so that ORFS propagates the constants into the kept block before
mapping. The unit shrinks from 34,222 to 16,688 cells at synthesis and has no slew violation after
placement, clock tree synthesis or global route.

The `kw_csr` row comes from a run on the same `kw_csr` RTL and flow settings, made before the
front-end constraints of `syn/kw.sdc` changed, which do not apply to its ports. `kw_feature`, `kw_binner` and
`kw_node` are synthesized hierarchically: extraction keeps one `kw_feature_lane`, one
`kw_binner_group` and one `kw_node_tree`, and ORFS maps each once, and OpenROAD then links the netlist flat, so every later stage works on the
whole unit.

#### Reduced layout build

The sizes of `KW_CFG_PNR_REDUCED` were chosen from trial syntheses of the six units at smaller
builds of the configuration struct, so that each falls under 40,000 cells. The table gives the
ORFS synthesis cell counts at both layout builds. At the reduced build the carry-save sum of
`kw_tree` and the context select of `kw_node` are far smaller than at the shipped size, so their
layout says little about stage edges E7 and E8, which rest on the synthesis figures.

| Unit | Cells at `KW_CFG_PNR` | Cells at `KW_CFG_PNR_REDUCED` |
|---|---:|---:|
| `kw_extract` | 97,889 (an earlier RTL) | 36,865 |
| `kw_instcam` | 118,714 | 30,140 |
| `kw_feature` | 138,265 (before its rewrite into lanes) | 23,890 |
| `kw_binner` | not synthesized (1,399,247 at the shipped size) | 19,479 |
| `kw_node` | 271,391 (before constants were propagated into `kw_node_tree`) | 16,688 |
| `kw_tree` | not synthesized (503,284 at the shipped size) | 17,009 |

## Known issues

| Item | Reason |
|---|---|
| Mutants 13 and 31 found by assertions only | `lane_alignment` and `same_instrument` were strengthened and kill rows 13 and 31 again, through the lane order assertion of `kw_feature` and the stale-flag assertion of `kw_state`. With `+NO_RTL_ASSERT` both tests pass on these mutants, as `saturation` and `cam_rewrite` do, so no record or counter shows either fault. `lane_alignment` repeats one message, so each tree takes one path, and row 13 does not change it. |
| Coverage in CI from a chosen list | CI runs the 10 tests of `dv/coverage/ci_tests.txt`, chosen by `make coverage-select` from a run of the whole list, on a build compiled at -O0. `make coverage` checks that the list still reaches every point that the whole list reaches, but CI does not run the whole list, so after a change to the RTL or the tests CI can pass with fewer points reached until `make coverage` is run. |
| CI time | The last 2-core figure (4,774 s, a run that failed at mutant row 31) and the last 8-core figure (1,610 s) come from earlier commits, on a machine shared with layout jobs. This commit was run only with `NPROC=4` beside a layout job (2,051 s). |
| `make pnr` not clean | Of the twelve units, `kw_msgsplit`, `kw_ctx`, `kw_ingress`, `kw_csr`, `kw_align`, `kw_feature`, `kw_binner`, `kw_tree`, `kw_node` and `kw_instcam` pass. `kw_state` (fourth attempt) meets setup and hold at global route, but its detailed route stopped with 19 nets that the router found no path for, all in the 10 um channel on the pin side of one column of four RAM tiles. A wider channel or fewer tiles per column in `syn/pnr/macros.tcl` has not been tried. `kw_extract` (second attempt) routes with no violation and meets setup, but misses hold at the fast corner after sign-off by 5.2 ps (total -24.9 ps) on paths from its `field_o` flops to its ports, which the flow repaired to 10 ps with global route parasitics. A larger hold margin for this unit, or a hold uncertainty of its own, has not been tried. So `make pnr` without `UNIT=` fails. |
| Node to tree crossing margin | At the shipped size before placement the `kw_node` side of `dirs_t` has +538.5 ps and the `kw_tree` side +468.0 ps (`make synth-unit`), both with the context id of `slot_i` driven ideally. It fans out to 96 loads, and with a `BUFx2` driving it the `kw_node` side would be -56.4 ps. Only the reduced layout build (one tree) has been laid out, so the buffering of that net at 32 trees is not shown by any layout. |
| Front-end crossings are timed per unit | `split_t.current` passes the `kw_ingress` capture flops through `kw_msgsplit` without logic, and the payload end (`beat_end_t`) is split 1,400 ps (`kw_ingress`) to 1,380 ps (`kw_msgsplit`). Each unit meets its side of these budgets after layout, but the wire between unit floorplans is only in the budgets, and the three front-end units have been timed together (`kw_front`) only before placement. The `valid` and `start` fields of `beat_t` pass one AND gate after their flops and are budgeted as registered. |
| Thin hold margins after layout | Every unit that passes `make pnr` ends with 2.0 to 6.2 ps of hold slack at the fast corner, below the 10 ps that the repair aims for, because the OpenRCX parasitics of sign-off take about half the margin, and in `kw_extract` they took all of it (-5.2 ps). The hold repair adds 1,000 to 7,000 buffers per unit, nearly all on paths from a port to a flop or from a flop to a port through no logic. `syn/kw.sdc` gives such paths a 20 ps minimum port delay and applies the whole 50 ps clock uncertainty to hold as well as setup, and it takes the port-delay reference from the first flop of the unit by name, which in `kw_state` arrived 27 ps earlier than the endpoint flop. A hold uncertainty of its own, with a written reason, would cut the buffers, and has not been tried. |
| Gate-level check at a reduced build | `make gls` checks the netlist of the whole `kw_top` at `KW_CFG_SMALL` (2 trees, 64 comparators), not at the layout build. The whole block at `KW_CFG_PNR` would be about 1.2 million cells (an estimate from the unit synthesis figures), and its flattening and Verilator build would not fit a 23 GB machine. Its Icarus check covers an idle reset only, and no layout netlist has been simulated. |
| Start alignments and message lengths come from the frame generator | The testbench draws ensembles, gaps, bursts, live writes and swap points with `randomize()`, but the frames, and so their alignments and lengths, are built by `dv/gen/kw_gen.py` before the simulation starts. |
| Solver limits of Verilator 5.052 | `dist` constraints, signed ranges under `->`, and rand array indices are mishandled by its z3 interface, so branch percentages and per-entry values are drawn from `kw_rng` within the limits that `randomize()` chose. |
| Coverage measure | Verilator gives line points to procedural blocks only, so continuous assignments are not in the line figure. Toggle, expression and FSM coverage are not measured. Coverage is measured at `KW_CFG_SMALL`, so the tree and comparator instances beyond its 2 trees and 64 comparators are not measured. |
| Sell threshold at the highest score | `score_limits` sets buy thresholds at the lowest score and sell thresholds at the highest, with scores saturated at both ends and on and next to each limit. A score at the highest value meets every buy threshold, so buy wins and a sell threshold there can never change an action. A fault in the sell half of the folded threshold compare of `kw_tree` for that case alone would not show at the ports, and only its assertion checks it. |
| Trigger end of an unwritten descriptor | A shadow write stores a descriptor end of at most byte 262, and the proof `messages` assumes that. A descriptor that has not been written since power-up could hold an end of 511, and then the trigger of a message of about 500 bytes or more would fire in every slot once the slot offset saturates. The CRC scan does not see the ninth bit of the end, because the readback returns the offset in 8 bits. The loading sequence of the interface specification writes every word of the shadow copy before `CTX_ARM`, which rules this out, and the assertion `a_finish_written` checks it in simulation. |
| Slew and capacitance at sign-off | `syn/pnr/report.tcl` counts slew and capacitance violations after detailed routing and prints them, but `make pnr` fails only on an unrouted net, a router violation or negative setup or hold slack, as the layout requirement states. Every unit that passes has 0 of each. `kw_state` had 6 pins over the slew limit at global route. |
