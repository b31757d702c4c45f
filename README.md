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
`read_slang`, Python 3 with scapy and GNU make. `.ci/run` installs scapy and z3 and runs the same
checks as CI.

| Command | What it does |
|---|---|
| `make ci` | `lint`, `elab`, `test`, `formal` and `coverage-ci`, as CI runs them |
| `make lint` | Verilator `-Wall` and slang on the shipped, layout and proof builds |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven and multiply driven nets |
| `make test` | every unit testbench and every top-level test in `dv/tests/tests.txt` |
| `make test TEST=<name> SEED=<n>` | one test, for example `make test TEST=swap_under_load SEED=3` |
| `make formal` | SymbiYosys proofs of fixed latency, context atomicity and ordering at `KW_CFG_FORMAL` |
| `make coverage` | every top-level test at `KW_CFG_SMALL` with line, branch and cover-point coverage, failing under 90% or on an unhit bin |
| `make coverage-ci` | the same build and checks with only the tests of `dv/coverage/ci_tests.txt`, which reach every point that the whole list reaches |
| `make coverage-select` | `make coverage`, then a new `dv/coverage/ci_tests.txt` chosen from its per-test data |
| `make mutants [MUTANT=<id>]` | the rows of `dv/mutants/mutants.tsv`, each applied to its own copy of the sources and run against its test at `KW_CFG_SMALL` (not in CI) |
| `make targets` | the four targets at their full figures on the shipped build (not in CI) |
| `make synth`, `make synth-unit UNIT=<unit>` | ASAP7 synthesis of every unit (or one) at full size and a timing table per stage (not in CI) |
| `make pnr` | OpenROAD layout per unit at 8 trees and 256 comparators (not in CI) |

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
come from a run of the whole test list at `KW_CFG_SMALL` (`make test SIM_BUILD=KW_CFG_SMALL`),
because no run at the shipped size had finished on this RTL when they were recorded. A first run
found testbench faults in `reset`, `reset_first_cycle` and `arm_pool`, and after their fixes all 44
top-level tests of the list passed at `KW_CFG_SMALL`. CI runs the same list at the shipped size.

| Target (requirement) | Measured by | Figure |
|---|---|---|
| Every decision exactly L cycles after its trigger beat, L at most 10, zero spread | `make test` (`latency_sweep`, `random` seeds 1 to 3, `rate`, `swap_under_load`, `latency_soak` at 20,000 messages) | L = 10, spread 0 on every record of every test (768 records over 16 alignments and type offsets 0 and 2 in `latency_sweep`, 16,940 in `latency_soak`, the rest of its 20,003 messages counted drops) |
| Latency over 200,000 random messages | `make targets` (`latency_soak`) | not run on this RTL (see Known issues) |
| No message lost or late with back-to-back 16-byte messages for 100,000 beats | `make test` (`rate`) | 72,728 messages, each with its record at L = 10 and none lost |
| 1,000 swaps under full load lose no message | `make targets` (`swap_under_load`) | not run (see Known issues); `make test` runs 60 swaps with 46,566 records, none lost and each with its context |
| Retract exactly 4 cycles after the errored last beat | `make test` (`retract`, `random`) | every record, retracts included, is compared edge for edge with the model, which places each retract at E + 4 |
| 90% of RTL lines and branches, every cover point of the test plan | `make coverage` at `KW_CFG_SMALL`, and `make coverage-ci` in CI | lines 100% (665 of 665), branches 100% (509 of 509), 58 points excluded with a reason each, all 115 covergroup bins hit; `make coverage-ci` reaches the same from 10 of the 45 tests |
| Fixed latency, context atomicity and ordering proved | `make formal` at `KW_CFG_FORMAL` | 41 properties pass, 30 by k-induction and 11 to a stated bound (depth 20 or 26), and all 11 cover points are reached, in 89 s on 8 cores; the scope of each proof is in the test plan |
| 30 one-line RTL faults caught | `make mutants` at `KW_CFG_SMALL` (not in CI) | 27 of the 30 rows run: 23 killed by their test, 2 proved equivalent with eqy (`dv/mutants/m4.eqy`, `m21.eqy`), 2 survived their first test and were killed by `saturation` in a run by hand, to which their rows now point; rows 28 to 30 not run (see Known issues) |
| CI within 30 minutes on 8 cores and 100 minutes on 2 | `.ci/run` | missed: a run on an 8-core machine shared with other jobs spent 13 minutes in lint and 1 in elab, and its full-size testbench build had passed 35 minutes when this was written (see Known issues) |

### Synthesis

`make synth` synthesizes every unit of the shipped build on its own with the ORFS flow on ASAP7
(slang front end, `-noabc`, fakeregfile tiles behind `kw_ram_1r1w`) and times each netlist with
OpenSTA at the slow corner against `syn/kw.sdc` at 2.78 ns. A flat `kw_top` is not synthesized,
because ABC alone takes more than an hour on `kw_node`, `kw_tree` and `kw_binner`. Each unit is
elaborated inside `kw_top`, so its struct ports have their full-size widths. A registered unit port
is given a fifth of the period on each side, and the five unit outputs that are not registered
share one period with the unit that they drive, as `syn/kw.sdc` states. The timing is before
placement (ideal clock, no wire load), and only data pins and outputs are checked, because the
reset net is not buffered yet. `make synth-unit UNIT=<unit>` runs one unit, and
`scripts/synth_table.py` prints a unit's figures and its slack per stage edge.

The figures below come from `make synth-unit` runs of each unit. A unit whose RTL changed after its
run says so, and a unit that has no full-size run has no figure.

| Unit | Cells | Flops | Area (um2) | Worst setup slack (ps) | RTL |
|---|---:|---:|---:|---:|---|
| `kw_ingress` | 7,689 | 2,078 | 1,346 | +104.8 | current |
| `kw_msgsplit` | 2,477 | 258 | 308 | +26.3 | current |
| `kw_extract` | 97,889 | 10,166 | 11,666 | -403.0 | current, with every bit of `split_t` given half the period (see Known issues) |
| `kw_instcam` | 118,714 | 16,808 | 15,985 | +508.4 | current |
| `kw_state` (20 RAM tiles) | 38,610 | 4,848 | 10,555 | +397.1 | current |
| `kw_feature` | 138,265 | 5,146 | 14,586 | +674.8 | before its rewrite into generate scopes |
| `kw_binner` | | | | | not synthesized at full size |
| `kw_node` | | | | | not synthesized at full size; at 8 trees 271,391 cells and +91.3 ps |
| `kw_tree` | 503,284 | 66,506 | 61,614 | +858.0 | current |
| `kw_align` | 22,803 | 3,856 | 3,052 | +719.8 | current |
| `kw_ctx` | 4,863 | 511 | 676 | +1,624.0 | current |
| `kw_csr` | 15,084 | 2,725 | 2,185 | +1,558.0 | current |

Per stage edge, the slack of the paths that end there:

| Edge | Worst setup slack (ps) | Unit and path |
|---|---:|---|
| E1 | -187.2 | `kw_extract`, from `split_t` to its type entry registers (`kw_msgsplit` +26.3 from the `beat_t` crossing to `split_t`) |
| E2 | -232.2 | `kw_extract`, from `split_t` to the key and lane selects |
| E3 | +397.1 | `kw_state`, the state RAM side of the CAM crossing (the `kw_instcam` side has +508.4) |
| E4, E5 | +674.8 | `kw_feature` before its rewrite (E4 to E5 alone +684.5) |
| E6 | not measured | `kw_binner` |
| E7 | +91.3 at 8 trees | `kw_node` to `kw_tree` through the bank next state (at 32 trees not measured; `kw_tree` alone +858.0) |
| E8 | +1,768.5 | `kw_tree`, carry-save sum with the action thresholds |
| E9 | +719.8 | `kw_align`, from the `score_t` crossing to the port register (`kw_tree`'s side +983.5) |
| E10 | +719.8 | `kw_align` port register |

## Known issues

| Item | Reason |
|---|---|
| Targets at full length not run on this RTL | `make targets` runs `latency_soak` at 200,000 messages, `rate` at 100,000 beats, `swap_under_load` at 1,000 swaps (a fresh model every 50th), `retract` and `random`, and prints what each measured. It was not run after this round of RTL changes, because the full-size build and the 1,000-swap run do not fit beside the other runs here. CI runs the same tests shorter (`latency_soak` at 20,000 messages, `swap_under_load` at 60 swaps). An earlier RTL measured L = 10 with zero spread over 200,000 messages. |
| Timing not fully measured at the shipped size | `kw_node` and `kw_binner` have no full-size synthesis, because ABC did not finish within the runs that the shared machine allowed (`kw_node` took 35 minutes at 8 trees; both full-size runs were stopped after more than an hour in ABC). `kw_node` meets 2.78 ns at 8 trees with +91.3 ps, so at 32 trees its context select and bin multiplexers may miss. `kw_feature` was rewritten after its synthesis. `kw_msgsplit` meets with only +26.3 ps. So `make synth` has not finished on this RTL, and E6 and the node to tree crossing at 32 trees have no figure. |
| `make elab` checks the layout build | At the layout build it takes 56 s and 0.5 GB. At the shipped size it peaked at 1.2 GB and was stopped by its 600 s limit while Yosys was still converting processes on a heavily loaded machine. `make elab ELAB_BUILD=KW_CFG` runs it at the shipped size. |
| Mutants are not in CI | `make mutants` ran 27 of its 30 rows. It builds the testbench once for every mutant, which CI cannot afford beside the full-size build within its time limits. |
| Coverage in CI from a chosen list | CI runs the 10 tests of `dv/coverage/ci_tests.txt`, chosen by `make coverage-select` from a run of the whole list, on a build compiled at -O0. It took 473 s with `NPROC=2` on a heavily loaded 8-core machine (`make coverage` with `NPROC=8` took 729 s there), and from its CPU time it should add 3 to 4 minutes to CI on 8 quiet cores and about 5 on 2, which has not been measured. After a change to the RTL or the tests the list can go stale. CI then still checks the targets, but it can pass with fewer points reached than the whole list would reach, so rerun `make coverage-select` after such a change. |
| CI time | `.ci/run` is over its 30-minute aim on 8 cores, and the 2-core run with `taskset -c 0,1` was not made. Most of the time is the full-size testbench build, in which one generated C++ file, a 67,000-line evaluation function of the shipped design, took gcc over half an hour of CPU time on its own. Verilator's `--output-split-cfuncs 4000` left that function whole at the shipped size, so it is not used. A 2-core machine will take well over an hour for the build alone. |
| Layout not run | `make pnr` exists but has not been run on this RTL. |
| Start alignments and message lengths come from the frame generator | The testbench draws ensembles, gaps, bursts, live writes and swap points with `randomize()`, but the frames, and so their alignments and lengths, are built by `dv/gen/kw_gen.py` before the simulation starts. |
| Solver limits of Verilator 5.052 | `dist` constraints, signed ranges under `->`, and rand array indices are mishandled by its z3 interface, so branch percentages and per-entry values are drawn from `kw_rng` within the limits that `randomize()` chose. The heavy tests run 21% to 32% longer than before, waiting for z3. |
| Record and retract on one edge | If a record and a retract fell due on the same edge, `kw_align` would send the retract and lose the record while counting it. The design argues that this cannot happen (design review row 18), and the proof `link` holds it to depth 26 only. |
| `kw_ctx` in-flight counter | Its 8-bit count of a context's messages in flight does not saturate. The proof `context` assumes fewer than 255 messages in flight, which the pipeline depth and the 8 messages per datagram keep far away. |
| Coverage measure | Verilator gives line points to procedural blocks only, so continuous assignments are not in the line figure. Toggle, expression and FSM coverage are not measured. Coverage is measured at `KW_CFG_SMALL`, so the tree and comparator instances beyond its 2 trees and 64 comparators are not measured. |
| Action thresholds at the score limits | No test sets a buy threshold at the lowest score or a sell threshold at the highest together with a saturated score. The folded threshold compare in `kw_tree` is checked there by its assertion only. |
| Front end E0 to E2 timing | With the `split_t` crossing given half the period on every bit, `kw_extract` misses 2.78 ns by 403 ps (worst path from `split_i` to its field overflow count, E1 entry registers -187.2 ps, E2 key and lane selects -232.2 ps). Most `split_t` bits leave registers in `kw_msgsplit`, so the uniform budget is pessimistic for them, but the bits decoded from `beat_t` pass through three units in one cycle, and the true slack of that chain needs the three front-end units synthesized together. No fix has been attempted yet. |
| Mutant rows 28 to 30 not run | The run was stopped with these three still building. `make mutants MUTANT='13 19 28 29 30'` runs them and the two rows whose test was changed. Mutant runs need ccache on `PATH`. |
