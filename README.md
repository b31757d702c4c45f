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
| `make ci` | `lint`, `elab`, `test` and `formal`, as CI runs them |
| `make lint` | Verilator `-Wall` and slang on the shipped, layout and proof builds |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven and multiply driven nets |
| `make test` | every unit testbench and every top-level test in `dv/tests/tests.txt` |
| `make test TEST=<name> SEED=<n>` | one test, for example `make test TEST=swap_under_load SEED=3` |
| `make formal` | SymbiYosys proofs of fixed latency, context atomicity and ordering at `KW_CFG_FORMAL` |
| `make coverage` | every top-level test at `KW_CFG_SMALL` with line, branch and cover-point coverage, failing under 90% or on an unhit bin (not in CI) |
| `make mutants [MUTANT=<id>]` | the rows of `dv/mutants/mutants.tsv`, each applied to its own copy of the sources and run against its test at `KW_CFG_SMALL` (not in CI) |
| `make targets` | the four targets at their full figures on the shipped build (not in CI) |
| `make synth`, `make synth-unit UNIT=<unit>` | ASAP7 synthesis of every unit (or one) at full size and a timing table per stage (not in CI) |
| `make pnr` | OpenROAD layout per unit at 8 trees and 256 comparators (not in CI) |

`SIM_BUILD=<build>` builds the top-level testbench at another build of the configuration struct, for
example `make test SIM_BUILD=KW_CFG_PNR BUILD_DIR=build/pnr TEST=smoke`, which builds several times
faster than the shipped size.

The build is chosen with one configuration struct, `kw_cfg_t` in `rtl/kw_pkg.sv`. `KW_CFG` is the
shipped build. `KW_CFG_PNR` (8 trees, 256 comparators) is used by `make pnr`, `KW_CFG_SMALL`
(2 trees, 64 comparators) by `make coverage` and `make mutants`, and `KW_CFG_FORMAL` (2 trees of
depth 2, 4 features, 16 comparators, 4 thresholds per feature, 4 instruments, 2 state words, 2 types of 4 descriptors, one
filter entry and a log FIFO of 2) by `make formal`.

## Results

Each figure below names the make target that measured it on this repository. Test figures are from
the full-size build `KW_CFG` unless the row names another build.

| Target (requirement) | Measured by | Figure |
|---|---|---|
| Every decision exactly L cycles after its trigger beat, L at most 10, zero spread | `make test` (`latency_sweep`, `random` seeds 1 to 3, `rate`, `swap_under_load`, `latency_soak` at 20,000 messages) | @LATENCY@ |
| Latency over 200,000 random messages | `make targets` (`latency_soak`) | not run on this RTL (see Known issues) |
| No message lost or late with back-to-back 16-byte messages for 100,000 beats | `make test` (`rate`) | @RATE@ |
| 1,000 swaps under full load lose no message | `make targets` (`swap_under_load`) | not run (see Known issues); `make test` runs 60 swaps: @SWAPS@ |
| Retract exactly 4 cycles after the errored last beat | `make test` (`retract`, `random`) | every record, retracts included, is compared edge for edge with the model, which places each retract at E + 4 |
| 90% of RTL lines and branches, every cover point of the test plan | `make coverage` at `KW_CFG_SMALL` (not in CI) | lines 100% (848 of 848), branches 99.4% (496 of 499), 55 points excluded with a reason each, every covergroup bin hit |
| Fixed latency, context atomicity and ordering proved | `make formal` at `KW_CFG_FORMAL` | 41 properties pass, 30 by k-induction and 11 to a stated bound (depth 20 or 26), and all 11 cover points are reached; the scope of each proof is in the test plan |
| 30 one-line RTL faults caught | `make mutants` at `KW_CFG_SMALL` (not in CI) | @MUTANTS@ |
| CI within 30 minutes on 8 cores and 100 minutes on 2 | `.ci/run` | @CI@ |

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
| `kw_extract` | @EXTRACT@ |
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
| E1 | +26.3 | `kw_msgsplit`, from the `beat_t` crossing through the length field and acceptance to the sequence register |
| E2 | @E2@ | `kw_extract` |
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
@KNOWN@
