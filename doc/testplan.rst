Kawau-GBDT test plan
====================

The top-level testbench drives the block only through its ports. A scapy generator writes the feed
definition and the frames of a test, and the SystemVerilog testbench reads them, draws its own
random ensembles, traffic shape, live write timing and swap points with constrained randomization,
loads everything through AXI4-Lite and checks every record, log copy and counter against one
transaction-level reference model. The model, the tests and this plan
are written from the interface specification alone.

Testbench
---------

The testbench is made of plain classes in ``dv/tb/kw_tb_pkg.sv``, which includes the random
stimulus classes of ``dv/tb/kw_tb_rand.svh``, and one module, ``tb_top``.

.. list-table::
   :header-rows: 1

   * - Class
     - Role
   * - ``kw_ensemble``
     - draws a model that passes the ARM checks: the bias, the leaf range, the share of right
       default directions and the share of node ranks inside the feature's run, then the parts
       below. It writes the model into a ``kw_image`` and checks the pool rule on the result.
   * - ``kw_feature_draw``
     - one feature: enable, descriptor among those a type enables, state word, shift, offset, and
       its run in the pool (length, unused stretch before it, sorted thresholds), placed in a
       shuffled feature order
   * - ``kw_tree_draw``
     - the 63 nodes and 64 leaves of one tree
   * - ``kw_type_rules``
     - the eight update rules of one type
   * - ``kw_act_table``
     - ``INST_ACT`` thresholds of every instrument, some with sell at or above buy
   * - ``kw_traffic_shape``
     - idle gaps and back-to-back bursts of frames, with new limits every 64 to 512 frames
   * - ``kw_live_write``
     - the beat of a frame at which an ``INST_CAM`` or ``INST_ACT`` write is issued, inside the
       window of the frames file, and the write as the model sees it
   * - ``kw_swap_point``
     - the idle time before an ARM, and the context in use from a sequence number on
   * - ``kw_image``
     - one copy of the context image, with the implemented-bit masks and zlib's CRC-32
   * - ``kw_stream_driver``
     - drives frames on ``s_axis`` with the idle gaps that ``kw_traffic_shape`` drew and records the
       edge of every beat
   * - ``kw_axil_driver``
     - AXI4-Lite master with one write and one read in flight; register addresses come from
       ``sw/kw_regs.h`` through ``dv/tb/kw_dpi.c``
   * - ``kw_monitor``
     - records every ``m_dec`` transfer and every ``m_log`` transfer with its edge
   * - ``kw_model``
     - frame parsing, filter, delineation, types, field and feature lanes, CAM lookup, state,
       features, bins, trees, score, action, outcome precedence, errored frames, retracts and
       counters
   * - ``kw_scoreboard``
     - compares records in order, bit for bit and edge for edge, measures L and its spread, and
       checks the log stream against the records and the FIFO depth

Each random class has ``rand`` fields and ``constraint`` blocks, and ``randomize()`` solves them
with z3, which must be on ``PATH``. A failed ``randomize()`` ends the test. Every object is seeded
from the test seed before it is drawn, so a seed always gives the same run. Verilator 5.052 finds
``dist`` constraints unsatisfiable and never meets a signed range under ``->``, so the percentages
that choose between branches are drawn from ``kw_rng`` before the solver runs, and signed ranges
are written under ``if``. Because ``randomize()`` manages only about 100 calls a second, values
that come one per node, leaf, threshold, instrument, frame or cycle are drawn from ``kw_rng``,
within the limits that ``randomize()`` chose.

The generator fixes what the frames hold: layouts, message lengths and start alignments. For each
frame it writes the least idle gap that the test needs. ``kw_traffic_shape`` draws a gap of at most
the feed option ``idle_max`` (40 unless set, 20 in ``latency_soak``, 0 in ``rate``,
``latency_sweep``, ``log`` and ``swap_under_load``), and the larger of the two is used. For each
live write the generator writes a window of beats, and ``kw_live_write`` draws the beat, keeping the
writes of one frame in order.

The model runs when the traffic of a test has drained, over the frames in the order in which they
were transferred. Live writes (``INST_CAM`` commits and ``INST_ACT`` writes) are logged with the
edges of their data and response transfers, and the model applies them to each lookup and update
by the windows of the specification. A write that falls inside a window where the order is free is
reported as a stimulus error, so the tests keep clear of those windows. The context of each message
comes from ``CTX_SWAP_SEQ``, which the testbench reads after every flip.

At the end of every traffic test the testbench reads all 21 counters (``LO`` then ``HI``) and
``IRQ_STATUS`` and compares them with the model. ``LOG_DROPS`` is compared with the number of log
copies that the scoreboard found missing, and ``SWAPS`` with the swaps the testbench made.

Running
-------

The build uses ``--x-assign unique --x-initial unique`` and every run adds
``+verilator+rand+reset+2``. One build serves every test.

.. code-block:: sh

   python3 dv/gen/kw_gen.py --test NAME --seed N --out DIR [+PLUSARGS]
   tb_kw +TEST=NAME +SEED=N +FEED=DIR/feed.txt +FRAMES=DIR/frames.txt [+PLUSARGS] +verilator+rand+reset+2

``dv/tests/tests.txt`` lists every test as ``name seed known_issue [plusargs]``. The simulation
prints its progress and ends with one line, ``TEST PASSED name`` or ``TEST FAILED name: reason``.

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+SWAPS=n``
     - make n swaps during traffic, alternating two models by rollback
   * - ``+FRESH_EVERY=n``
     - load a fresh model before every n-th swap
   * - ``+LOOP``
     - replay the frames until the swaps are done
   * - ``+LOG_READY=p``
     - hold ``m_log_tready`` high in p percent of the cycles (85 by default)
   * - ``+LOG_HOLD``
     - hold ``m_log_tready`` low until the traffic has drained
   * - ``+SIZE=n``
     - read by the generator: beats for ``rate``, messages for ``latency_soak``
   * - ``+MAX_CYCLES=n``
     - cycle watchdog (4,000,000 by default)
   * - ``+TRACE=n``
     - print the first n model decisions
   * - ``+NO_RTL_ASSERT``
     - switch off the assertions of the design, to look past a known failure
   * - ``+DUMP_IMAGE``
     - write every loaded image to ``NAME.hex`` in the run folder

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
     - Cover points
   * - ``model_selfcheck``
     - zlib CRC-32 check value of "123456789"
     - CRC-32
   * - ``smoke``
     - one message, one decision
     - decision record, latency
   * - ``registers``
     - reset values, RW and unimplemented bits, RO words, SLVERR for holes, bad strobes and RO
       writes, ``CTX_ARM`` read, a write and a read accepted together, ``IRQ_STATUS`` RW1C and
       ``irq``, ``INST_CAM`` staging and readback, ``INST_ACT`` sign extension, ``SHADOW``
       readback, then traffic with counter checks
     - every register of the map, SLVERR, counter ``LO`` and ``HI``
   * - ``random``
     - random gaps and every frame kind: VLAN, IP options, bad checksum, fragments, filtered
       datagrams, other EtherTypes, double tags, other protocols, runts, padding, truncated
       datagrams, short remnants, ninth messages, short lengths, FCS errors, CAM misses, unknown
       types, flagged passes, messages without key; three seeds, one with a framing of a one-byte
       length field
     - every discard reason, every outcome
   * - ``latency_sweep``
     - back-to-back 16-byte messages at all 16 start alignments with type byte offsets 0 and 2
     - latency per alignment, zero spread
   * - ``swap``
     - messages before any model, each ARM check failing (CRC, pool order, pool rank, three type
       rules), arm on an idle line, second ARM, ``CTX_CRC_EXPECT`` and shadow access while scanning,
       swaps and rollback under traffic, a fresh model
     - ``FAIL_CODE`` 1 to 3, SLVERR while pending, ``SWAPPED``, ``CTX_SWAP_SEQ``, rollback
   * - ``shared_beat``
     - two types with descriptor 5 at different offsets ending and starting in one beat, with swaps
       between two models with different pool maps
     - shared beats across contexts
   * - ``field_after_trigger``
     - one message at all 16 alignments, with features on fields after the trigger; every decision
       must have the same score
     - fields after the trigger missing
   * - ``state_before_key``
     - state-based features on fields before and after the key, at start offsets 0 and 4
     - state feature before the key missing
   * - ``no_feature_lanes``
     - a type without feature fields after one with features, on both parities
     - all-default path
   * - ``cam_rewrite``
     - ``INST_CAM`` rewrite, with and without ``CLEAR_STATE``, and two commits, between key match
       and end of a 600-byte message
     - discarded update, cleared state, rewritten key
   * - ``act_in_flight``
     - ``INST_ACT`` rewrite and key recommit during a 600-byte message
     - thresholds read at the match
   * - ``remnant_cut``
     - datagrams that end 1 to 15 bytes into a message that starts mid-beat in the trigger beat of
       the previous message
     - short remnant rejected
   * - ``lane_alignment``
     - a 31-byte message with two-byte fields ending at 12, 14, 26, 28 and 30 (trigger), each
       feeding two features, at alignments 0 and 1 of a shared beat; equal scores
     - feature lanes per beat
   * - ``cam_miss``, ``unknown_type``
     - a third of the messages miss the CAM or carry an unknown type code
     - drop counters
   * - ``same_instrument``
     - one instrument only, messages of 12 lengths back to back
     - state forwarding at every spacing
   * - ``saturation``
     - offsets, shifts and thresholds that saturate features at both ends, bias near the score
       limits
     - sat16 and sat22 at both ends
   * - ``missing_features``
     - disabled features and descriptors, flagged passes
     - default directions
   * - ``truncated``
     - frames cut inside the last message
     - flagged pass at the end of the message plus 10
   * - ``retract``
     - FCS errors on frames whose early records left, with drops among them
     - retract at E + 4, span, ``DROP_FCS``, updates kept
   * - ``accept_boundary``
     - a flip calibrated with one-beat messages, then a message whose first bytes arrive one beat
       before the flip and whose 16th byte arrives at it
     - ``CTX_SWAP_SEQ`` names the straddling message
   * - ``log``
     - ``m_log_tready`` low during the traffic
     - ``LOG_DROPS``, ``LOG_DROP`` interrupt, log order
   * - ``reset``
     - reset in the middle of a frame, records before it checked, ports quiet during it, a frame
       and an AXI4-Lite read in the first ready cycle, reset state, arming the copy loaded before
     - reset in mid-traffic, first cycle after reset
   * - ``rate``
     - frames back to back, every payload beat full of 16-byte messages
     - no message lost or late
   * - ``latency_soak``
     - random messages, zero spread
     - latency target
   * - ``swap_under_load``
     - swaps under full load, alternating two models by rollback, a fresh model every fiftieth swap
     - swap target, no message mixes contexts

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Size in CI
     - Full size
   * - Latency, L = 10 with zero spread
     - ``latency_soak``
     - 20,000 messages
     - ``+SIZE=200000``
   * - Rate, 100,000 beats
     - ``rate``
     - 100,000 beats
     - as in CI
   * - Swap, 1,000 swaps under load
     - ``swap_under_load``
     - 60 swaps
     - ``+SWAPS=1000``
   * - Retract at E + 4
     - ``retract``
     - every errored frame
     - as in CI

To run a target at full size, pass the plusarg on the command line of the make target, for example
``make test TEST=swap_under_load SEED=1`` with ``+SWAPS=1000`` added to its line of the test list.

Decisions on unclear points
---------------------------

These points are not fixed by the specification, and the model takes the reading given here.

* A message dropped as no model or unknown type has its outcome at the beat of its last present
  byte. A CAM miss whose trigger is present has it at the trigger beat. This only matters for
  ``DROP_FCS`` near the edge E + 4.
* ``FIELD_OVERFLOW`` and ``FEATURE_OVERFLOW`` also count in messages dropped as no key or CAM miss,
  and in suppressed messages.
* The generator keeps the key and the trigger inside the first four fields of their beat at every
  alignment, so a key or trigger without a lane never occurs. The model reports one as a stimulus
  error.
* Unlisted bits of the global registers read as 0.
* The acceptance of a message, which decides its context, happens at the beat of its 16th byte.
