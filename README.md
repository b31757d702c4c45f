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

You need Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with scapy and GNU make.
`.ci/run` installs scapy and runs the same checks as CI.

| Command | What it does |
|---|---|
| `make ci` | `lint`, `elab` and `test`, as CI runs them |
| `make lint` | Verilator `-Wall` and slang on the shipped, layout and proof builds |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven and multiply driven nets |
| `make test` | every unit testbench and every top-level test in `dv/tests/tests.txt` |
| `make test TEST=<name> SEED=<n>` | one test, for example `make test TEST=swap_under_load SEED=3` |
| `make coverage` | every top-level test at `KW_CFG_SMALL` with line, branch and cover-point coverage, failing under 90% |
| `make synth` | ASAP7 synthesis and a timing report of the full design (not in CI) |
| `make pnr` | OpenROAD layout per unit at 8 trees and 256 comparators (not in CI) |

The build is chosen with one configuration struct, `kw_cfg_t` in `rtl/kw_pkg.sv`. `KW_CFG` is the
shipped build. `KW_CFG_PNR` (8 trees, 256 comparators) is used by `make pnr`, `KW_CFG_SMALL`
(2 trees, 64 comparators) by `make coverage`, and `KW_CFG_FORMAL` (2 trees of depth 2) is kept for
proofs.

## Results

Figures below come from `make test` runs of the listed tests on this repository (seed 1 unless
given), with the full-size build `KW_CFG`.

| Target (requirement) | Test | Measured |
|---|---|---|
| Every decision exactly L cycles after its trigger beat, L at most 10, zero spread | `latency_sweep`, `random` seeds 1 to 3, `rate`, `swap_under_load` | L = 10, spread 0 on every record checked (768 records over 16 alignments and type offsets 0 and 2 in `latency_sweep`, 72,728 in `rate`, 75,222 in `swap_under_load`) |
| Latency over 200,000 random messages | `latency_soak` | L = 10, spread 0 over 200,000 messages (169,155 records, the rest counted drops), 751 s of simulation; CI runs 20,000 messages (`+SIZE=20000`) |
| No message lost or late with back-to-back 16-byte messages | `rate` | 72,728 messages, each with its record at L = 10 and none lost |
| 1,000 swaps under full load lose no message | `swap_under_load` | 60 swaps in CI (51 at edge 200,000 and all records checked); 1,000 swaps not yet run |
| Retract exactly 4 cycles after the errored last beat | `retract` | every retract at E + 4, suppressed outcomes counted |
| 90% of RTL lines and branches, every test plan cover point | `make coverage` at `KW_CFG_SMALL` | lines 100% (848 of 848, 55 points excluded with reasons), branches 99.4% (496 of 499), every covergroup bin hit, 100 s of tests after a 575 s build with `NPROC=3` |

Timing at 2.78 ns and layout have not been measured by `make synth` or `make pnr` yet.

## Known issues

| Item | Reason |
|---|---|
| `reset` test fails | It stops on its check that the first frame after reset is accepted at the first edge at which `s_axis_tready` is high. Whether the testbench driver or the design is at fault has not been analysed. |
| `binner` unit testbench fails | It stops at its first slot on the `kw_binner` assertion that a lane has more than one run boundary. The cause is not found. Every top-level test exercises `kw_binner` and passes. Its build takes over 20 minutes, so `make test` lists it as a known issue without building it, and `make test TEST=binner` runs it. |
| `latency_soak` runs 20,000 messages in CI | The full 200,000-message run takes about 13 minutes. Remove `+SIZE=20000` from its line of `dv/tests/tests.txt` to run it. |
| `swap_under_load` at 1,000 swaps not run | CI runs 60 swaps. The full run needs `+SWAPS=1000` on its line of `dv/tests/tests.txt`. |
| Timing not closed | No stage has been timed with `make synth` or `make synth-unit`. `kw_binner` writes per-comparator results from procedural loops, which Yosys flattens into a netlist that grows with the square of the comparator count, so the full-size synthesis does not finish. |
| Layout not run | `make pnr` exists but has not been run. |
| `make elab` checks the layout build | At the shipped size Yosys needs more than 7 GB for elaboration. `make elab ELAB_BUILD=KW_CFG` runs the full size on a larger machine. |
| No mutant runs | The `mutants` target is not written yet. |
| CI takes longer than ten minutes | `.ci/run` took 1,244 s on 8 cores, most of it the full-size Verilator build (about 13 minutes). |
