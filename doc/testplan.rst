Kawau-GBDT test plan
====================

The top-level testbench drives the block only through its ports. A scapy generator writes the feed
definition and the frames of a test, and the SystemVerilog testbench reads them, draws its own
random ensembles from the seed, loads everything through AXI4-Lite and checks every record, log
copy and counter against one transaction-level reference model. The model, the tests and this plan
are written from the interface specification alone.

Testbench
---------

The testbench is made of plain classes in ``dv/tb/kw_tb_pkg.sv`` and one module, ``tb_top``.

.. list-table::
   :header-rows: 1

   * - Class
     - Role
   * - ``kw_ensemble``
     - draws a model that passes the ARM checks: features with offsets, shifts and state words,
       pool runs with sorted thresholds, nodes with default directions, leaves, bias and update rules
   * - ``kw_image``
     - one copy of the context image, with the implemented-bit masks and zlib's CRC-32
   * - ``kw_stream_driver``
     - drives frames on ``s_axis`` with the idle gaps of the frames file and records the edge of
       every beat
   * - ``kw_axil_driver``
     - AXI4-Lite master with one write and one read in flight by default, or several of each,
       with a delay per request on its address and data channels and random low stretches of
       ``bready`` and ``rready``; register addresses come from ``sw/kw_regs.h`` through
       ``dv/tb/kw_dpi.c``
   * - ``kw_monitor``
     - records every ``m_dec`` transfer and every ``m_log`` transfer with its edge
   * - ``kw_model``
     - frame parsing, filter, delineation, types, field and feature lanes, CAM lookup, state,
       features, bins, trees, score, action, outcome precedence, errored frames, retracts and
       counters
   * - ``kw_scoreboard``
     - compares records in order, bit for bit and edge for edge, measures L and its spread, and
       checks the log stream against the records and the FIFO depth

A checker module, ``kw_port_checks``, is instantiated in ``tb_top`` and runs in every test. It
models the internal reset as released at the second rising edge after ``rst_n`` rises, and its
concurrent assertions check that no port presents or accepts a transfer while that reset is
asserted, that write responses, read data and log records hold until they are taken, and that no
response comes before its request. The reset tests also check that ``s_axis_tready`` is high at
the first edge after the release.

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
   * - ``reset_idle``
     - reset of an idle block after checked traffic, the state after reset, messages dropped
       before the first swap, then a full load, ARM, swap and traffic
     - reset alone, state after reset, no model until the first swap
   * - ``reset_frame``
     - reset after one to three beats of a frame whose remaining bytes form a whole frame; those
       bytes are the first transferred after reset and must be parsed as a frame
     - reset mid-frame, first beat after reset starts a frame
   * - ``reset_datagram``
     - reset while at least two decisions are between their trigger beat and their record
     - messages in flight discarded
   * - ``reset_scan``
     - reset during the CRC scan after ARM, then both image copies armed from what they kept
     - reset while scanning, copies kept
   * - ``reset_drain``
     - long messages, swaps until ``CTX_STATUS`` reads ``DRAINING``, then reset and both copies
       armed
     - reset while draining
   * - ``reset_axil``
     - reset with a write response held by ``bready`` and a read response held by ``rready``,
       ``irq`` high from the written ``IRQ_ENABLE``
     - pending responses dropped, ``irq`` low in reset
   * - ``reset_log``
     - ``m_log_tready`` low until the log FIFO is full and copies are dropped, reset, then
       ``m_log_tvalid`` must stay low with ``m_log_tready`` still low
     - log entries discarded
   * - ``reset_first_cycle``
     - three resets, each with a frame and one AXI4-Lite request waiting from the edge after
       ``rst_n`` rises: write address and data together, write data before address, and a read;
       every handshake at the first edge its ready is high
     - first cycle after reset on every channel
   * - ``reset_pulse``
     - a reset of one edge in mid-frame, and ``rst_n`` falling again one and two edges after it
       rises, with a read and a frame waiting through both resets
     - short and repeated resets
   * - ``axil_handshake``
     - 400 random accesses with up to three writes and three reads in flight, random address and
       data delays and random low stretches of ``bready`` and ``rready``; a read and a write of one
       register together, back-to-back accesses, address before data and data before address, a
       second write and a second read while a response is held; SLVERR for unmapped addresses,
       bad strobes and read-only words; every access refused while scanning and while draining,
       with nothing changed; three seeds
     - AXI4-Lite handshakes, SLVERR cases of the register map
   * - ``arm_pool``
     - shadow images that break the pool rule (a second run, a run split by a hole, descending
       thresholds, thresholds descending as signed numbers only, 32 entries, interleaved and
       nested runs) each refused with code 2 during traffic, then a correct image with a run of
       31 and adjacent runs swapped in, and the untouched copy swapped back
     - ``FAIL_CODE`` 2 for every pool rule, nothing changed by a failure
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
* A read returns the value of the last write whose response was transferred at or before the edge
  of the read address. A later write whose address and data were transferred before the read data
  may be seen or not. A read and a write whose address and data are transferred at one edge must
  see the write.
* If ``rst_n`` is first sampled high at edge R, the internal reset is released at edge R + 1, so
  ``s_axis_tready`` must be high at edge R + 2 and every port must be quiet at edges R and R + 1.
