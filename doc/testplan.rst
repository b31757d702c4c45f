Kawau-GBDT test plan
====================

The top-level testbench drives the block only through its ports. A scapy generator writes the feed
definition and the frames of a test, and the SystemVerilog testbench reads them, draws its own
random ensembles, traffic shape, live write timing and swap points with constrained randomization,
loads everything through AXI4-Lite and checks every record, log copy and counter against one
transaction-level reference model. The model and the tests are written from the interface
specification. The proof and mutant sections of this plan, and the state check of ``fcs_state``,
also name RTL signals and lines.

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
       With the feed option ``edge_word`` it also draws the edge rules, feature and root of
       ``fcs_state_cam``, and keeps every other feature off the descriptors of the edge types
   * - ``kw_feature_draw``
     - one feature: enable, descriptor among those a type enables, state word, shift, offset, and
       its run in the pool (length, unused stretch before it, sorted thresholds), placed in a
       shuffled feature order. With the feed option ``spread_pool`` it leaves one comparator for
       each feature placed after it, and with ``pool_pairs_only`` only the features of
       ``feat_pairs`` get runs, with one comparator left for each of them placed after it
   * - ``kw_tree_draw``
     - the 63 nodes and 64 leaves of one tree. The feed option ``node_features`` limits the
       features that nodes test, and ``presence_nodes`` gives that percentage of the nodes rank 31
       and a right default direction, so that such a node goes left exactly when its feature is
       present
   * - ``kw_type_rules``
     - the eight update rules of one type, drawn from the ops and descriptors of the feed options
       ``update_ops`` and ``update_descs`` where the feed names them
   * - ``kw_score_ladder``
     - a model for ``score_limits`` whose score follows the bin of one feature: thresholds 1 to 31
       on the descriptor that the feed option ``ladder_desc`` names, trees whose walk ends at the
       leaf of that bin, and per bin a leaf sum, split at random over the trees, that places the
       score on one side of one end of the score range, with the bias at the limit or up to 32,767
       inside it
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
     - AXI4-Lite master with one write and one read in flight by default, or several of each,
       with a delay per request on its address and data channels and random low stretches of
       ``bready`` and ``rready``; register addresses come from ``sw/kw_regs.h`` through
       ``dv/tb/kw_dpi.c``
   * - ``kw_monitor``
     - records every ``m_dec`` transfer and every ``m_log`` transfer with its edge
   * - ``kw_model``
     - frame parsing, filter, delineation, types, field and feature lanes, CAM lookup, state
       updates held until their frame's last beat, features, bins, trees, score, action, outcome
       precedence, errored frames, retracts and counters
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

A checker module, ``kw_port_checks``, is instantiated in ``tb_top`` and runs in every test. It
models the internal reset as released at the second rising edge at which ``rst_n`` is high, and
its concurrent assertions check that no port presents or accepts a transfer while that reset is
asserted, that write responses, read data and log records hold until they are taken, and that no
response comes before its request. The reset tests also check that ``s_axis_tready`` is first
sampled high, so that the first beat is taken, at the fourth edge at which ``rst_n`` is high.

A reset can only be seen to leave ``INST_ACT`` and the image copies alone through the write ports,
because in simulation a reset that clears a write's index or address together with its valid bit
never stores anything. ``kw_csr`` and ``kw_ctx`` therefore assert, with no disable on reset, that
at every edge in reset the index and data of the ``INST_ACT`` write port and the copy, address and
data of the shadow write bus hold what the edge before loaded. At the first edge in reset that is
the write that the reset cuts, if one was loaded. ``reset_axil`` drives both writes into a reset
with nonzero values.

The model runs when the traffic of a test has drained, over the frames in the order in which they
were transferred. Live writes (``INST_CAM`` commits and ``INST_ACT`` writes) are logged with the
edges of their data and response transfers, and the model applies them to each lookup and update
by the windows of the specification. A write that falls inside a window where the order is free is
reported as a stimulus error, so the tests keep clear of those windows. The context of each message
comes from ``CTX_SWAP_SEQ``, which the testbench reads after every flip.

At the end of every traffic test the testbench reads all 49 counters (``LO`` then ``HI``) and
``IRQ_STATUS`` and compares them with the model. ``LOG_DROPS`` is compared with the number of log
copies that the scoreboard found missing, and ``SWAPS`` with the swaps the testbench made.

Every checked run then prints seven lines that begin with ``[tb] traffic:``. They give the frames,
beats and messages sent, the records checked, the decisions by action, flagged passes and
retracts (each retract confirmed at E + 4), the messages without a record by reason (no model,
unknown type, no key, CAM miss, FCS suppression), the records per context, the swaps (armed,
swapped, to a fresh model, rollbacks, refused), and L with its spread. A run fails when a retract
is not confirmed at E + 4 or an accepted message has neither a record nor a counted drop, and
``make targets`` fails when a log lacks one of these lines.

Two lines
~~~~~~~~~

A second instance of the stream driver drives ``s_axis_b`` with filler bytes from a source of its
own, so line A's beats are the same whether or not line B runs. A two-line test places every copy
at the edge that the generator chose, so the testbench knows each beat's capture edge on each
port. The generator draws the datagrams once, puts each datagram's sequence number into its
datagram header at the place that the feed option ``sequence_field`` gives (the value of
``SEQUENCE_FIELD``), and schedules one copy per line at the 25 Gb/s line rate, the copy of line B
a skew after line A's, with loss and FCS errors drawn per line. A copy never starts before its line
has carried the previous copy at the line rate, so a skew that shrinks faster than the source
pauses is held back by the line. The feed option ``lines`` is the ``LINE_CTRL`` value written
before the traffic. Register writes that a test places in mid-traffic (``LINE_CTRL`` in
``ab_enable``) land in the middle of a long frame on both lines.

After the traffic, the cycle-level merge model (``kw_merge`` in ``dv/tb/kw_merge.svh``) takes every
frame of both ports with its capture edges, channel, sequence number and FCS flag, and the
``LINE_CTRL`` and ``RESYNC`` writes, each from two edges after its response. The idle timers take
``IDLE_LIMIT`` and ``LINE_CTRL`` writes from edge v, the edge before the first at which the
write's ``s_axil_bvalid`` is sampled high. The model keeps an idle count per enabled line that
restarts at the release of the internal reset, the edge after each first beat and, for a line that
a write enables, edge v - 1, and it sets ``DOWN`` at the first edge at which a limit other than 0
is in effect and the count has reached it. It predicts which copies enter the merged stream and
each beat's merged edge. For the buffer check at a first beat, each dual-line frame of the line
counts the beats captured before its release, at most 96, so a copy that passes through counts
only up to its verdict edge and a copy dropped before its end stops counting there. A single-line
frame takes no space. A frame without a sequence beat (not IPv4, a fragment, not UDP, or a UDP
length under 8 in the beat before the first payload byte) is known to have no channel at its last
beat, and one that fails only the header checksum or a UDP length check in the beat of the first
payload byte at its sequence beat.
The transaction-level model then counts the ``RX_*`` counters over every frame that a line did
not ignore, and processes the messages of the copies accepted into the merged stream, in merged
order, at their merged edges. A record of a copy that did not wait is therefore due exactly L
after its trigger beat at its port, one of a copy that waited L plus the wait of its trigger
beat, and a retract 4 plus the wait of the errored last beat. The latency line counts only
records that did not wait. The per-line counters and ``LOST`` come from the merge model, and
``LINE_STATUS``, ``NEWEST[k]``, ``LONGEST_WAIT`` and the ``LINE_DOWN`` bits of ``IRQ_STATUS`` are
compared with it at the end, the ``LINE_DOWN`` bits counting only a line going down after the
latest clear of its bit. ``LINE_STATUS`` is also read every 5 to 60 cycles during the traffic
(except in ``ab_rate``), and a read that differs from the model at its response edge is replayed
over its span. Its ``DOWN`` bits must match the model at an edge from the read's address transfer
to the edge before its response, and its other bits at an edge from three before the address to
the response. A
two-line run prints three more lines: the counters of each line, the delayed frames, the longest
wait and the records that left after a wait, and the counts of the two cases of the feed options
``expect_preemption_refused`` and ``expect_places_out_of_order`` below.

Because the merge model alone decides which copies are accepted, a test also checks its
prediction against what the specification promises for the stimulus, through feed options:

* ``no_loss``: every datagram that arrived good on at least one line is accepted exactly once from
  a good copy, and neither buffer overflows. Datagrams lost on both lines are only counted in
  ``LOST``.
* ``no_wait_fromN`` and ``no_wait_toN``: no copy accepted from a first beat in that stretch of the
  stimulus waited. The stretches are identical lines with a settled lead.
* ``expect_overflow``: at least one frame found its buffer full and one reached its 97th beat.
* ``expect_overlong``: dual-line frames of more than 96 beats were accepted after passing through,
  accepted after a play and dropped while waiting, each once alone and once with a twin on the
  other line, and every accepted one ended at its 96th merged beat.
* ``check_state``: the state RAM is compared word for word with a model run over the accepted
  copies, as in ``fcs_state``.
* ``expect_preemption_refused``: at least one first beat of the leading line met the play of a
  frame that had been preempted before, while that frame was not judged yet, and waited.
* ``expect_places_out_of_order``: at least one first beat found a free frame place only because
  places are given back in the order of their release, with an older frame still held.

Every run also fails when a first beat falls between the data transfer of a ``LINE_CTRL`` write and
four edges after its response, or a verdict or sequence beat of a resynced channel between the data
transfer of a ``RESYNC`` write and four edges after its response, because the specification leaves
the order free there. The merge model lists any other point where the specification leaves the
order free and the stimulus reached it (the start of a play and an errored last beat one edge
apart, a buffer release and a first beat, a beat captured at its own frame's release edge);
``ab_fcs_twin`` reaches the first of these.

Line arbiter unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/arbiter/tb_arbiter.sv`` drives ``kw_arbiter`` alone with the beats of both lines as
``kw_ingress`` presents them, and predicts each case with the merge model. After every edge it
compares the merged beat with its frame status, ``ingress_taken`` and every per-line counter and
``LOST`` with the model. ``LINE_STATUS``, the windows and ``LONGEST_WAIT`` are compared at the end
of a case. The 37 directed cases place frames at the edges where the merge rules change an outcome
(``tb_arbiter_cases.svh``), and random seeds 1 to 20 draw skew, loss, errors and channels.
``+seed_first=n +seed_count=m`` runs other seeds, and ``+case=text`` runs the cases whose name
contains the text. A case stops at its first mismatch.

A directed case that reaches a rule where the merge model lags the specification carries a mark.
The mark gives the reason and lists each mismatch that the lag causes by field, by its span of
edges counted from the case's reset, and by the value that the unit shows and the value of the
model. A listed mismatch does not stop the case, so the rest of the case is still compared. For
the merged beat, the mark lists the edges at which the model plays a frame that the unit drops.
These beats are taken out of the expected stream before the case runs, so the unit must show no
beat there and the tags of later frames are still checked. The newest number of a window is listed
relative to the first number of the case. A marked case prints ``KNOWN`` and does not fail the
testbench only when it shows every listed mismatch at every edge of its span and no other
mismatch. Any other mismatch fails it, and so does a listed mismatch that is not seen, which is
reported as a stale mark. Correct or remove the mark when the model changes. The two marked cases
whose edges follow a sequence beat place it with a fixed payload start and a fixed sequence field.

.. list-table:: Marked cases of the arbiter unit testbench
   :header-rows: 1

   * - Case
     - Lag of the merge model
     - Listed mismatches (unit for model)
   * - holder of a disabled line preempted
     - keeps the preempted frame of the disabled line B waiting and plays it
     - merged beats at edges 25 to 44, ``LINE_ACCEPTED`` and ``LINE_DELAYED`` of B 0 for 1 from
       edge 29, and at the end the newest number of channel 0 (+0 for +5) and ``LONGEST_WAIT``
       (0 for 15)
   * - line disabled at the drop of a received copy
     - drops the waiting copy of the disabled line B ahead of rule 8
     - ``LINE_DUPLICATE`` of B 1 for 0 from edge 21
   * - first beat of a line at edge v - 1 of its disable
     - samples the enables at edge v, where the unit samples them at v - 1
     - merged beats at edges 10 to 21, ``LINE_ACCEPTED`` of B 0 for 1 from edge 14,
       ``ingress_taken`` of B 0 for 1 at edge 23, and at the end channel 0 unseeded and the lead
       on A
   * - rejected frames past 96 beats
     - counts in ``LINE_OVERFLOW`` a frame known at its sequence beat to have no channel
     - ``LINE_OVERFLOW`` of A 0 for 1 from edge 107, and of B from edge 109

The case ``play of a late sequence beat against the leading line at line rate`` sends 60
datagrams. Line A sends a 4-beat frame every 10 cycles and loses datagrams w and w + 4, and line B
sends every datagram 60 cycles after line A's slot. B's copy of w has 6 beats and its sequence
beat at beat 5. The case requires that this copy is cut at least once and accepted in the end. It
prints how often the copy's play started and was cut, its wait, whether B's copy of w + 4 was
accepted, and ``LINE_OVERFLOW`` of B.

The cases ``preempted copy of the lagging line with its twin accepted`` and ``preempted copy of
the lagging line that the leading line lost`` send identical lines of one channel, with line B 100
cycles behind line A and 5-beat frames every 11 to 15 cycles. Datagram n has 7 beats and its
sequence beat at beat 5. Edges are counted from the first beat of B's copy of n, which passes
through at edge 0 and is preempted at edge 1 by A's frame of n + 7. Its sequence beat is captured
at edge 6, and A's frame of n + 8 starts at edge 12. Every other copy of B starts two edges after
a first beat of A. In the first case, B's copy of n must be dropped at edge 8 by rule 8 without
being played, every beat of line A must have wait 0, ``LINE_CUT`` of B must be 1, and
``LINE_DELAYED`` of A and ``LONGEST_WAIT`` must be 0. In the second case line A loses n. B's copy
must then be preempted once, start its play at edge 8 (the later of k + 2 and G edges after the
last beat of the frame that preempted it), be accepted, and wait at least P and at most 8 cycles
on every beat, with ``LONGEST_WAIT`` equal to the wait of its sequence beat. Both cases require
that the lead never moves and that nothing overflows.

The case ``runt of the leading line against a passing frame`` runs 15 rounds. In each round line
A leads and loses a datagram that line B then delivers in a frame of 4, 5 or 6 beats with its
sequence beat at beat 3, on a free stream from edge 0. A runt of line A follows at edge 0, 1, 2, 3
or 4. B's frame must never be cut and must be accepted whole. The runt must pass only where the
stream is free, which is at edge 0 (both first beats can pass and the leading line wins, so B's
frame is played with wait P) and at edge 4 behind a 4-beat frame. Everywhere else it must be
dropped, and B's frame must pass through with wait 0.

Running
-------

The build uses ``--x-assign unique --x-initial unique``, and one build serves every test.
``make test`` runs the unit testbenches and every line of ``dv/tests/tests.txt``, which lists each
test as ``name seed known_issue [plusargs]``, one line per seed. The list has 80 lines.
``make test TEST=name SEED=n`` runs one test with the plusargs of its line, or of its first line
for a seed that the list does not hold. For each line, ``scripts/run_tests.py`` runs the generator
and then the simulation in the folder ``build/tests/NAME_N`` and writes the simulation's command
to ``command.txt`` there:

.. code-block:: sh

   python3 dv/gen/kw_gen.py --test NAME --seed N --out DIR [+PLUSARGS]
   build/sim/Vtb_top +TEST=NAME +SEED=N +FEED=DIR/feed.txt +FRAMES=DIR/frames.txt \
       +verilator+rand+reset+2 +verilator+seed+N [+PLUSARGS]

The simulation prints its progress and ends with one line, ``TEST PASSED name`` or
``TEST FAILED name: reason``. A test passes only with the ``TEST PASSED`` line and exit code 0.

Stimulus files
~~~~~~~~~~~~~~

The generator writes ``feed.txt`` and ``frames.txt``. Both have one item per line with fields
separated by blanks. Numbers are decimal unless written with ``0x``, and a line that starts with
``#`` is a comment. The generator takes the plusargs of the test's line and uses only
``+SIZE=n``, which it also accepts as ``--size n``.

.. list-table:: Lines of ``feed.txt``
   :header-rows: 1

   * - Line
     - Meaning
   * - ``framing HDR_LEN LEN_OFFSET LEN_WIDE LEN_BIG_ENDIAN LEN_ADJUST TYPE_OFFSET``
     - datagram header length, the length field's offset, whether it has two bytes, whether it is
       big-endian and its adjust, and the type byte offset
   * - ``filter K ENABLE PORT_ENABLE GROUP_ENABLE PORT GROUP``
     - filter entry K
   * - ``type T CODE KEY TRIGGER``
     - type T with its type code and the descriptors of its key and trigger
   * - ``desc T D OFFSET LENGTH BIG_ENDIAN SIGNED``
     - descriptor D of type T
   * - ``inst INDEX KEY``
     - the instrument key of ``INST_CAM`` entry INDEX
   * - ``option NAME VALUE``
     - a setting that shapes the ensemble or the traffic that the testbench draws, for example
       the descriptors that features may use, whether features use state words, or ``idle_max``

Types and descriptors that are not listed are disabled.

.. list-table:: Lines of ``frames.txt``
   :header-rows: 1

   * - Line
     - Meaning
   * - ``frame GAP FCS TIMESTAMP HEXBYTES``
     - one frame, with the least number of idle cycles before its first beat, the FCS-error flag,
       the arrival timestamp and the frame bytes
   * - ``framing HDR_LEN LEN_OFFSET LEN_WIDE LEN_BIG_ENDIAN LEN_ADJUST TYPE_OFFSET``
     - a new framing, applied while the line is idle before the next frame
   * - ``cam FIRST LAST INDEX KEY VALID CLEAR``
     - an ``INST_CAM`` commit during the next frame
   * - ``act FIRST LAST INDEX BUY SELL``
     - an ``INST_ACT`` write during the next frame
   * - ``copy PORT START FCS TIMESTAMP HEXBYTES``
     - one line's copy of a datagram in a two-line test, on line A (0) or B (1), whose first beat
       is transferred START edges after the traffic starts
   * - ``reg AT NAME INDEX VALUE``
     - a write of ``LINE_CTRL``, ``RESYNC``, ``IDLE_LIMIT``, ``SEQUENCE_FIELD`` or
       ``LONGEST_WAIT``, issued AT edges after the traffic starts
   * - ``cam_edge MESSAGE SIDE INDEX KEY VALID CLEAR``
     - an ``INST_CAM`` commit that the testbench places on an edge of message MESSAGE (counted
       from 0) of the next frame: its data at w = k + 8 with SIDE ``before``, or its response at
       b = k - 8 with SIDE ``after``, where k is the edge of the message's key beat

A ``cam`` or ``act`` line belongs to the next ``frame`` line. The write is issued on AXI4-Lite when
beat B of that frame (counted from 0) is transferred, and the testbench draws B from FIRST to LAST,
keeping the writes of one frame in their order. A ``cam_edge`` line also belongs to the next frame,
which then waits for a quiet line and starts at an edge that the testbench chooses.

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
       ``irq``, ``INST_CAM`` staging and readback, a ``CTRL`` write without ``COMMIT``, ``INST_ACT``
       sign extension, ``SHADOW`` readback, then traffic with counter checks
     - every register of the map, SLVERR, counter ``LO`` and ``HI``
   * - ``random``
     - random gaps and every frame kind: VLAN, IP options, bad checksum, fragments, filtered
       datagrams, other EtherTypes, double tags, other protocols, runts, padding, truncated
       datagrams, short remnants, ninth messages, short lengths, FCS errors, CAM misses, unknown
       types, flagged passes, messages without key; three seeds, one with a framing of a one-byte
       length field. The pool keeps one comparator for every feature placed after the current one,
       so that most features have thresholds at the reduced builds and unsigned fields with the top
       bit set move bins
     - every discard reason, every outcome
   * - ``header_limits``
     - a two-byte little-endian length field at offset 15, whose second byte is read as 0, and a
       third of the frames with a UDP length under 8
     - length field at the last offset, short UDP length discarded
   * - ``frame_limits``
     - frames back to back at the limits of parsing: IHL 5 to 15 with and without a tag, 40 option
       bytes of ones whose word sum folds twice, sums one off, IHL 0 to 4 with a correct sum, frames
       cut at every length through the headers and the first message, a UDP length past the IPv4
       payload with the padding completing the datagram, a UDP length short of it, payloads of 0 and
       16 bytes, UDP length 65,535 cut short and whole, frames ending at every byte of a beat on the
       trigger, eight messages ending on or one byte past a beat boundary with and without a ninth,
       length fields with the adjust at +8 past 16 bits, at -32,768 and at +200 on one byte, and
       filter entries 0 and 15 with ports 0 and 65,535 and groups 0.0.0.0 and 255.255.255.255
     - discard at every header length, payload from the UDP length, filter table limits
   * - ``latency_sweep``
     - back-to-back 16-byte messages at all 16 start alignments with type byte offsets 0 and 2
     - latency per alignment, zero spread
   * - ``swap``
     - messages before any model, each ARM check failing (CRC, pool order, pool rank, rank 31,
       four type rules), arm on an idle line, second ARM, ``CTX_CRC_EXPECT`` and shadow access while scanning,
       swaps and rollback under traffic, a fresh model
     - ``FAIL_CODE`` 1 to 3, SLVERR while pending, ``SWAPPED``, ``CTX_SWAP_SEQ``, rollback
   * - ``shared_beat``
     - two types with descriptor 5 at different offsets ending and starting in one beat, with swaps
       between two models with different pool maps
     - trigger and next field in one beat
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
       feeding three features, at alignments 0 and 1 of a shared beat; equal scores. The beat of
       the last three fields holds nine features, one more than its lanes, so the highest of them
       is missing and counted in ``FEATURE_OVERFLOW`` at both alignments
     - feature lanes per beat
   * - ``lane_pressure``
     - messages of 30 to 47 bytes with two groups of three two-byte fields, ending at 9 to 13 and
       at 25 to 29 (trigger), each field feeding three features, so that a group holds nine
       features, one more than the lanes of a beat. Random lengths walk the start alignments, so
       that a group falls in the deferred half of a slot, in its current half, or both groups share
       one slot. Every node tests one of these features, and 40% of the nodes go right exactly when
       their feature is missing
     - ninth feature of a beat missing in either half of a slot
   * - ``cam_miss``, ``unknown_type``
     - a third of the messages miss the CAM or carry an unknown type code
     - drop counters
   * - ``same_instrument``
     - one instrument only, messages of 12 lengths back to back. Every second datagram commits
       another ``INST_CAM`` entry, with a random key, valid bit and ``CLEAR_STATE``, while its
       messages are in flight, which must neither discard nor clear their updates
     - state forwarding at every spacing
   * - ``state_forwarding``
     - three instruments with messages back to back, three of four of them 16 bytes long, in
       datagrams whose first message starts at alignment 0, 7 or 13. Every state word is loaded
       from a field, and every feature and node uses a field minus a state word, so each score
       depends on the update of the message before it. Every second datagram commits another ``INST_CAM`` entry, with a key that no message
       carries, while a message ends in nearly every beat, which must not discard those updates
     - updates kept under commits of other entries
   * - ``saturation``
     - offsets, shifts and thresholds that saturate features at both ends, bias near the score
       limits. Seed 5 makes eight swaps with a fresh model every second swap, so that it draws
       several biases, and seed 7 draws the bias next to the upper limit
     - sat16 and sat22 at both ends
   * - ``score_limits``
     - ``INST_ACT`` written during traffic with every pair of buy and sell thresholds drawn from the
       lowest score, the highest score, one step inside each and an ordinary value, which includes
       buy equal to sell and sell above buy at both limits. Four ladder models are swapped in turn,
       the lower end and the upper end with the bias at the limit, then both again with the bias
       inside. The frames are sent under each model and give every instrument every bin. The test
       fails unless every instrument with a limit threshold gets decisions at raw scores more than
       one past each limit, one past it, on it, one inside it and further inside (ten classes), and
       unless some action differs from the one that the raw score would give. Only a buy threshold
       at the lowest score can give such an action, because a score saturated at the highest value
       meets every buy threshold.
     - buy at the lowest and sell at the highest score, saturated and exact
   * - ``missing_features``
     - disabled features and descriptors, flagged passes
     - default directions
   * - ``truncated``
     - frames cut inside the last message
     - flagged pass at the end of the message plus 10
   * - ``retract``
     - FCS errors on frames whose early records left, with drops among them
     - retract at E + 4, span, ``DROP_FCS``, updates of the errored frame discarded
   * - ``fcs_back_to_back``
     - errored frames with no idle beat around them: the last record that leaves by E + 3 swept
       over all eight messages with drops among them, short errored frames and runts right after a
       frame whose records are still due, two retracts as close as they can be, a train of frames
       of 4 to 14 beats and runts errored at random, Ethernet padding after the payload so that
       decisions and flagged passes leave before the errored last beat, and truncated errored frames
     - suppression only of the errored frame's own outcomes, retract span at the E + 4 boundary
   * - ``fcs_state``
     - three instruments and two types whose update rules are drawn from load, add, subtract,
       increment and clear, on fields before and after the trigger with small values, and every
       feature a field minus a state word. Errored frames of one to five messages on one instrument
       are followed with no idle beat by good ones on the same instrument, two errored frames come
       back to back, errored frames carry a long last message so that their early records leave
       and are retracted, short errored frames have every outcome suppressed, and errored frames
       hold flagged passes, CAM misses and unknown types. When the line is idle, the 8 words of
       every instrument are read from ``u_state.u_state_ram.memory``, gated by
       ``u_state.entry_valid_q``, and compared word for word with the model, ahead of the records.
       The test fails unless the model has an add and an increment rule, some update of an errored
       frame would have changed the state, and some errored frame had a record retracted and an
       outcome suppressed
     - held update applied at a good last beat, dropped at an errored one, read by a later
       message of its frame
   * - ``fcs_state_cam``
     - the feed of ``fcs_state``. Short messages of one instrument are followed in their frame by a
       640-byte message of another, during which the instrument's entry is committed again with
       its own key, with and without ``CLEAR_STATE``, after the short messages have ended. Variants
       have two short messages before the commit, a short message of the instrument after it, or
       the commit on the other instrument, in good and errored frames, and short messages of the
       instrument follow. Twelve directed good frames then place a commit that discards the first
       short message's update exactly on an edge of a later message of the same instrument in the
       frame: at w = k + 8 of a second short message, which must read the pending update, or at
       b = k - 8 of a short message after a 400-byte message of another instrument, which must read
       the words without it (zero after ``CLEAR_STATE``). Each side has three commits with
       ``CLEAR_STATE`` and three without. These two short messages have types of their own (feed
       options ``edge_writer`` and ``edge_reader``). The first one's update increments the edge
       word (``edge_word``) and keeps the others, and every other type keeps that word, so it is
       zero except in a held update of a first message. The later message carries ``edge_value`` in
       its edge field (``edge_desc``), and its only feature is that field minus the edge word, with
       one threshold at ``edge_value``. The root of tree 0 tests it at rank 0, no other node tests
       it, and every leaf left of that root is below every leaf right of it, so the later message's
       score changes with the side of the commit at every build. The state check of ``fcs_state``
       closes the test, which fails unless a commit after a message's last beat discarded its
       update, every placed commit landed on its edge, each later message read on its side in the
       model, and on each side some later message's record would change on the other side. The
       fixed rules of the two edge types do not count for the add and increment rules
     - held update dropped for a commit before its frame's last beat, with and without a later
       message of the frame reading it, and a later message's lookup on each edge of the commit
   * - ``accept_boundary``
     - a flip calibrated with one-beat messages, then a message whose first bytes arrive one beat
       before the flip and whose 16th byte arrives at it
     - ``CTX_SWAP_SEQ`` names the straddling message
   * - ``swap_rejected``
     - the flip calibrated as in ``accept_boundary``, then three datagrams back to back: an accepted
       one, a rejected one and an accepted one whose first message ends in the beat where the
       second starts. The middle datagram has a wrong port, a wrong group or a bad IPv4 header
       checksum (a parse discard). One ARM is made per flip. With the wrong port the flip is placed
       at every edge from two before the first beat to five after the last, and with the other two
       on the last message before, the edge before, the first beat, the beats with the port and
       the first message's 16th byte, the last beat, the edge after and the first two messages
       after. The generator names these edges in the feed options ``flip_edges0`` to
       ``flip_edges2``. ``CTX_SWAP_SEQ`` must name the first message whose 16th byte arrives at or
       after the flip, and a flip inside the rejected datagram must land on the first message of
       the next accepted one
     - swap after a filtered datagram and after a discarded frame, context change inside a shared
       beat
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
       ``irq`` high from the written ``IRQ_ENABLE``. Then six resets in mid-frame, each with an
       ``INST_ACT`` ``SELL`` write (entry 1 to 255, nonzero thresholds) or a ``SHADOW`` write to
       copy 1 left open, ``rst_n`` falling one cycle before, within or one cycle after the cycle in
       which the write port carries it. Entry or word must read as before or as written, every
       other ``INST_ACT`` entry and the two shadow words on each side as before, and both copies
       must pass their CRC scan at the next ARM
     - pending responses dropped, ``irq`` low in reset, writes open at reset to stores that it keeps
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
   * - ``swap_drain``
     - 16 swaps under full load with datagrams of up to 8 messages, twice the usual share of CAM
       misses, unknown types, flagged passes and messages without key, long messages, truncated
       and errored frames. Before every fourth swap one word of the shadow is written wrong, which
       the CRC refuses, and then written again and armed, and every fourth rollback is first
       armed with a wrong CRC. ``bready`` and ``rready`` go low at random for up to 24 cycles.
       ``SWAPPED`` is timed by ``irq``, and the moment it rises the bias of the new shadow is
       rewritten. The test fails unless ``irq`` rises after the last beat of the old context's
       last message and at most 18 edges after it or after the flip (16 cycles, one edge for
       sampling ``irq`` and one for a registered ``irq``), unless a flip meets 8 old messages in
       flight, and unless each of decision, flagged pass, no key, CAM miss and unknown type is the
       old context's last message, ending after the scan was last seen running, at some flip.
       Until every kind has been last, the testbench places a frame after each ARM so that a
       message of a missing kind is the last one accepted before the flip, from the kinds that a
       second model predicts for every message and the ARM to flip time that it measures from
       ``CTX_SWAP_SEQ``, with up to eight swaps added
     - drain of every outcome kind, ``SWAPPED`` bound, rollback and reload after a failed ARM
   * - ``live_edges``
     - ``INST_ACT`` writes and ``INST_CAM`` commits (same key, new key, invalidating, with and
       without ``CLEAR_STATE``) to the instrument of a long message, landing exactly on
       b = k - 8, w = k + 8, b = e - 8 and w = e + 8, with the address and data together, the
       address or the data 24 cycles ahead, or ``bready`` held. Every third datagram has a short
       message of the same instrument after the long one, which must see a write that discards
       the long one's update. Short messages of the instrument follow and read its state. The
       ``cam`` and ``act`` lines give the write, and the testbench, not the beat window, places it.
       The test fails unless every edge and shape is hit exactly and some discarded update would
       have changed the state
     - edges of the live write windows, skewed and held AXI4-Lite channels
   * - ``config_ordering``
     - 50 shadow words of each copy (both ends of every region, pool entries 31 and 32, the first
       and last tree of the build and of the image) are written and read back with the read
       address taken exactly one edge after the write response, and again 0 to 3 edges after the
       write's address and data. 13 words, the first and last of each unit's part, are written
       and ``CTX_ARM`` follows in the first possible cycle after the response, once with the CRC
       of the image with the write, which must swap, and once with the CRC without it, which must
       fail with code 1. ``INST_CAM`` and ``INST_ACT`` are read one edge after a commit or a
       ``SELL`` write, and shadow and global registers are read back to back at the rate the
       slave sets. A short traffic run closes the test
     - a read or an ARM after a write's response sees the write, with the readback and shadow
       write paths of the register copies
   * - ``ab_identical``
     - identical lines at zero skew with line A leading, then line B ahead by more than a frame so
       that it takes the lead, zero skew with line B leading, and constant skews of 3 and 11
       cycles either way
     - pass-through, duplicates cut at their verdict, every record exactly L after its trigger
       beat on the port of the accepted copy. No accepted copy waits at zero skew (``no_wait``),
       every datagram is accepted once and no buffer overflows (``no_loss``)
   * - ``ab_lead_change``
     - the skew changes sign every 2 to 6 datagrams, between 20 and 60 cycles, with small skews
       between
     - lead changes both ways, preempted and played frames, delayed records with their waits,
       ``no_loss``
   * - ``ab_loss``
     - a wandering skew of up to 30 cycles, 10% loss on each line, 4% on both, then 70 numbers of
       one channel lost on both lines; two seeds
     - ``LOST`` exact, delayed frames, ``LONGEST_WAIT``, ``no_loss``
   * - ``ab_fcs_twin``
     - FCS errors on the first copy while its twin waits in the buffer, with the twin lost, with
       the twin preempted by the errored copy of the leading line, on both copies, and on the twin
       after the first copy was accepted, on either line; long messages so that records leave
       before the error; update rules limited to load, add and increment on four instruments with
       state-based features; two seeds
     - a held twin played after an errored first copy, ending good and errored; mark clearing;
       the state RAM word for word (``check_state``), ``no_loss``; the lead moving off a line
       whose copy ended errored, and off a line whose latest errored copy has a twin held in the
       other line's buffer (lead rule 3)
   * - ``ab_fcs_single``
     - line B alone (``LINE_CTRL`` = 2) with errored frames, long messages, and load, add and
       increment rules on four instruments
     - line B alone as the single-line engine, the state RAM word for word after errored frames
   * - ``ab_error_burst``
     - line A leads and sends bursts of 5 to 14 errored long frames at the line rate
     - no overflow and no loss (``no_loss``), the lead moving to line B while line A's copies end
       errored
   * - ``ab_channels``
     - channels 0, 3 and 9 near 1,000,000, 2,000 and 2^32 - 20 (which wraps), with loss, copies
       older than the window, copies inside the window sent again, and a sequence reset of one
       channel before and after a ``RESYNC`` write
     - new, duplicate and stale on each line, wrap, seeding after ``RESYNC``, ``NEWEST``
   * - ``ab_line_down``
     - ``IDLE_LIMIT`` of 400 cycles written just after the first beats on both lines, line B quiet
       past the limit and back, then line A, then both
     - ``DOWN_A``, ``DOWN_B``, ``LINE_DOWN_A`` and ``LINE_DOWN_B`` in ``IRQ_STATUS`` and on
       ``irq``, RW1C of each
   * - ``ab_idle_limit``
     - ``IDLE_LIMIT`` of 400 written while line A has been idle since reset, then a limit of 5,000,
       1,000 quiet cycles on both lines and a limit of 300; then a limit of 0 with both lines down,
       line B disabled and enabled again, and a limit of 100; then, after a clear of both
       ``LINE_DOWN`` bits and under a limit of 200, first beats of line A exactly 200 edges apart
       and a gap of 201 edges on line B
     - a limit written below the count sets ``DOWN`` at edge v, a limit of 0 leaves ``DOWN`` set,
       disabling a line clears its ``DOWN`` and enabling it restarts its count at v - 1, a first
       beat at the edge the count reaches the limit takes the line down for one edge
       (``LINE_DOWN_B`` set, ``LINE_DOWN_A`` clear)
   * - ``ab_overflow``
     - one line sends 80-beat datagrams back to back while the other line's own datagrams of
       another channel, of 10 and of 60 beats, wait until its buffer is full, on each line in
       turn; then a frame of more than 96 beats on each line alone
     - ``OVERFLOW`` at a first beat for frame places and for beats, and at the 97th beat, on both
       lines (``expect_overflow``); delayed plays of the frames that were kept; on each line, frames
       past 96 beats whose 97th beat comes after their release (judged new and passed through,
       cut at a duplicate and at a stale verdict, dropped as already received), each required at
       least once (``expect_released_overflow``)
   * - ``ab_play_drop``
     - one line sends frames back to back while the other line's frame and its long frame wait
       behind them, so that the long frame's 97th beat falls at the next edge at which a play can
       start
     - no play starts at that edge when the long frame is the first candidate, the stream is free
       there for a first beat at the other port, and the next play starts one edge later; each form
       (another line's frame waiting, a first beat at that edge, behind a frame of its own line,
       behind a frame of the other line) is counted and required (``expect_play_drop``)
   * - ``ab_overlong``
     - with each line in turn leading, frames of 100 to 130 beats with eight messages: one on the
       leading line alone, and with a twin on the other line starting 1 edge earlier, in the same
       edge, and 1, 4 and 9 edges later; one on the other line behind a 30-beat frame, alone and
       with a twin on the leading line at the end of that frame or 30 edges later; one on the other
       line 0, 1 and 2 edges after a 96-beat frame
     - the cut after the 96th merged beat with the FCS-error flag (retract, suppressed outcomes,
       discarded updates, cleared mark, so a waiting twin is judged new when played), the drop of
       a waiting frame at its 97th beat and at a play due at that edge, ``OVERFLOW`` once per frame
       (``expect_overlong``)
   * - ``ab_enable``
     - line A alone; line B enabled, line A disabled, both enabled and line B disabled, each write
       in the middle of a frame on both lines
     - single-line and dual-line frames on both lines, resync by ``LINE_CTRL``, a frame finished
       under the enables sampled at its first beat, ``no_loss``
   * - ``ab_reset``
     - reset with a frame in progress on both lines; a frame on each line and an ``ID`` read in
       the first cycle after reset; the second-line registers at their reset values; then both
       lines enabled again with wandering skew, loss and FCS errors
     - reset of the arbiter in mid-traffic, first-cycle transfers on both ports
   * - ``ab_swap``
     - 20 swaps, a fresh model every eighth, under two-line traffic with wandering skew, loss and
       FCS errors
     - swap token on the first message accepted in the merged stream, ``no_loss``
   * - ``ab_edges``
     - frames placed at exact edges: a leading first beat 2 to 5 edges after the other line's
       first beat (its sequence beat is the fourth), a leading first beat one edge before, at and
       after the start of a play, first beats of both lines one and two edges after a last beat
       that moves the lead, a waiting frame whose errored last beat arrives 3 and 2 edges before,
       at and 1 edge after the start of its play, and frames without a channel on both lines,
       waiting, playing and as runts
     - preemption up to the sequence beat and not at the verdict, a play preempted before its
       first beat (not counted in ``LINE_CUT``) and after it, the lead from two edges after its
       last beat, rule 7 of the merge, rule 6 for waiting and playing frames
   * - ``ab_waiting``
     - frames placed at exact edges: a frame of line B that starts 0, 1 and 2 edges after the
       stream frees while an earlier frame of line B waits for its twin to leave, and a play of
       line A preempted by the leading line B 1, 2 and 3 edges after its errored last beat arrived
       (and once at its verdict edge), and a play of line B whose twin line A accepted, preempted
       by the leading line A at the edge of its errored last beat and one edge later
     - a first beat waits behind its line's waiting frame until that frame is dropped as already
       received; a preempted play whose errored last beat has arrived is dropped the edge after;
       a twin preempted at its errored last beat is dropped as already received the edge after
       and counted in ``LINE_DUPLICATE``
   * - ``ab_rate``
     - datagrams of eight 16-byte messages at the 25 Gb/s line rate on both lines, a skew that
       moves by up to 8 cycles per datagram towards a target drawn anew about every 150 datagrams
       between 2 us (720 cycles) either way, 1% independent loss on each line; 4,000 beats per
       line in CI and 100,000 in ``make targets``
     - prints the delayed frames and the longest wait, ``no_loss``
   * - ``ab_starve``
     - channel 0 alone, the sequence number at offset 0 of a 4-byte datagram header, 61 datagrams
       of one 16-byte message each. Line A sends one 62-byte frame (4 beats) every 10 cycles, the
       25 Gb/s line rate, except datagram w, the 13th, whose IPv4 header carries options (IHL 11,
       86 bytes, 6 beats, sequence beat 5) in a slot of 13 cycles. Line A loses w and w + 4, and
       line B sends every datagram 60 cycles after its slot on line A
     - w is preempted once, and the first beat of line A that meets its play waits
       (``expect_preemption_refused``). Apart from the merge model, the test reads ``LINE_OVERFLOW`` of
       both lines, which must be 0, requires a record of w + 4, and requires the record of w to
       leave at most L + 10 cycles after w's trigger beat (its last beat) at port B. The bound
       comes from the rules: w is preempted at the latest at the merged edge of its sequence beat,
       then line A's 4-beat frame and G = 2 idle edges go by, and its play enters beat 5 five edges
       after its first beat, unpreempted
   * - ``ab_line_rate``
     - both lines at the 25 Gb/s line rate for 600 datagrams, with a skew that wanders by up to 6
       cycles per datagram within 120 cycles either way and jumps about every 40th datagram. The
       datagrams come in runs of 4 to 11 of random size (1 to 8 messages of 16 to 119 bytes), of 6
       to 19 of minimum size (one 16-byte message), or of 3 to 6 of minimum size followed by 1 or 2
       long ones (eight messages of 80 to 119 bytes). Half the frames carry IPv4 options (IHL 6 to
       15) and a quarter an 802.1Q tag. About every fourth datagram that is not long and holds at
       most two messages is lost or ends with an FCS error on one line, with at least three good
       datagrams between two such events; two seeds
     - no overflow and no loss (``no_loss``), and frame places given back out of arrival order
       (``expect_places_out_of_order``). A first beat of the leading line waits behind the play of
       a frame preempted before only when the other line lost that frame's twin, which seed 1
       reaches twice and seed 2 does not, so the test does not require it (``ab_starve`` does).
       Only short datagrams are lost or corrupted, because while the other line's copy of a long
       one plays, the leading line can deliver more frames than its 4 places hold
   * - ``ab_skew_options``
     - channel 0 alone, identical datagrams on both lines at the 25 Gb/s line rate, line B 96 to
       105 cycles behind line A, about 300 datagrams in rounds. A round opens with a datagram whose
       IPv4 options (IHL 15) make it 7 beats long with its sequence beat at beat 6, some with an
       802.1Q tag. Line A then carries 5-beat frames (IHL 5 to 8, a quarter tagged), so that a
       frame of 4 or 5 beats starts 1 or 2 edges after line B's copy of that datagram and the next
       one follows at the line rate. Between rounds come 1 to 4 datagrams of random size (1 to 8
       messages of 16 to 119 bytes, half with IPv4 options, a quarter tagged); two seeds
     - Without the merge model, the test reads ``LINE_DELAYED`` and ``LINE_OVERFLOW`` of both lines
       and ``LONGEST_WAIT``, which must be 0, and the lead in ``LINE_STATUS``, which must be line A,
       and requires every record to leave exactly L after the capture of its trigger beat at its
       own port. It also requires ``LINE_CUT_B`` above 0 and at least one line-B copy cut by a
       frame short enough that the copy could start a play before rule 8 of the merge can drop it,
       with a first beat of line A during that play. ``no_loss`` and no wait over the whole run
       (``no_wait_from0``)
   * - ``ab_runt_preempt``
     - channel 0 alone, 20 rounds with line A leading. In each, line B alone carries a datagram of 4
       to 6 beats (sequence beat 3) on a free stream, and line A a one-beat frame of 14 to 16 bytes
       0, 1, 2, 3 or 4 edges after its first beat, four rounds at each edge. A datagram of line A
       alone before each round brings the lead back to line A; two seeds
     - A runt never preempts. Without the merge model, the test reads ``LINE_CUT`` of both lines,
       which must be 0, ``LINE_DELAYED_B`` and ``LONGEST_WAIT``, which must be the number of rounds
       with the runt in the same edge and 2, and requires every record to leave exactly L after its
       trigger beat at its own port, or L + 2 for line B's datagram of a round with the runt in the
       same edge, which waits behind the runt. ``no_loss``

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
     - 200,000 messages
   * - Rate, 100,000 beats
     - ``rate``
     - 100,000 beats
     - as in CI
   * - Swap, 1,000 swaps under load
     - ``swap_under_load``
     - 60 swaps
     - 1,000 swaps
   * - Retract at E + 4
     - ``retract``
     - every errored frame
     - as in CI
   * - A/B rate: identical lines at the line rate, skew up to 2 us, 1% loss per line
     - ``ab_rate``
     - 4,000 beats per line
     - 100,000 beats per line

``make targets`` runs every target at its full size from ``dv/tests/targets.txt``, on the shipped
build and outside CI. That list holds the tests of the table and ``random`` at seed 4, six runs in
all, and the figures that each run measured are printed at the end. A run whose log lacks one of
them fails, and for ``ab_rate`` the figures include the line of delayed frames and the longest
wait.

Coverage
--------

``make coverage`` builds the top-level testbench at the reduced build ``KW_CFG_SMALL`` (2 trees
and 64 comparators, every other size as shipped) with Verilator's ``--coverage-line`` and
``--coverage-user``. It runs every test of ``dv/tests/tests.txt`` with the plusargs of its line,
``NPROC`` at a time and the longest of the previous run first, so the long tests run at their CI
sizes and none is shortened further. Each run writes its own data file, and ``verilator_coverage``
merges them and writes annotated sources. ``scripts/coverage.py`` then reads the merged data file
and prints the lines and branches covered in each file of ``rtl/`` and in total, the number of
points that each exclusion removed, and the bins of every covergroup. The testbench, the bound
properties of ``dv/formal/`` and Verilator's own library do not count.

The run fails when lines or branches are under 90% in total, when any covergroup bin is unhit, when
a test fails that is not marked as a known issue, when a test other than a known issue writes no
data, when an exclusion matches no point or matches a point that a test reached, or when a line of
the data file cannot be parsed. A known issue that stops with an error writes no data, so its
coverage is missing from the total. You find the report in ``coverage/report.txt`` of the build
folder, every point left unhit in ``coverage/uncovered.txt`` and the annotated sources in
``coverage/annotated/``.

Verilator places its line points on blocks of procedural code, and a source line counts as covered
when a block that contains it ran. A continuous assignment has no line point. Its conditional
operators have branch points (``cond_then`` and ``cond_else``), as do the arms of every ``if`` and
``case``. Toggle, expression and FSM coverage are not measured.

Coverage in CI
~~~~~~~~~~~~~~

CI runs ``make coverage-ci``. It builds the same testbench, runs only the tests of
``dv/coverage/ci_tests.txt`` and applies the same checks. Every line of that list must be a line of
``dv/tests/tests.txt``, so each test runs exactly as it does in the whole list, and CI still runs
every test at the shipped size in ``make test``.

``make coverage-select`` runs ``make coverage`` and then writes the CI list from the data file of
each test. It takes first the test that adds the most new points (line blocks, branches and bins)
per second of its run, until the chosen tests reach every point that the whole list reached, and
then drops any test that the others make redundant. After a run of the whole list, ``make coverage``
also checks from the same data that the tests of the CI list reach every point that the whole list
reached, and fails naming the points missed, or a line of the list that is not in
``dv/tests/tests.txt``. Run it after a change to the RTL or the tests. CI does not run the whole
list, so in CI a stale list still has to meet the targets but can reach fewer points without
failing.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists every excluded point with its reason. An exclusion names a
file (a glob), the kind of point (``line``, ``branch``, ``branch:`` and an arm such as ``else``, or
``all``) and a match. The match is a regular expression on the first source line of the point, a
regular expression that starts a region running to the next ``endmodule``, the name of a function
(its lines from the header to ``endfunction``), or the whole file. No exclusion uses a line number,
so they survive edits of the RTL. The run fails when an exclusion no longer matches, and when it
matches a point that a test reached, because only points that no test can reach are excluded:
property declarations, which Verilator counts as blocks that never run, the constant functions of
``kw_tree`` and ``kw_ctx_crc`` that are called only at elaboration, a ``case`` default that no
state encoding reaches, and an arm for a type count that is not a power of two, which no build has.

Cover points
~~~~~~~~~~~~

The covergroups are in ``dv/tb/kw_cover_pkg.sv``. They are sampled from the reference model as it
processes each frame, from the records seen on ``m_dec``, from ``CTX_STATUS`` after every ARM and
from the log copies that the scoreboard found missing. Nothing is sampled inside the RTL.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
     - Sampled
   * - ``cg_start``
     - start alignment 0 to 15 of every accepted message, crossed with a type byte offset of 0 or
       above 0
     - model, each accepted message
   * - ``cg_outcome``
     - FCS suppression, no model, unknown type, no key, CAM miss, flagged pass, decision
     - model, each outcome, by its reason of highest precedence
   * - ``cg_shared_beat``
     - the trigger of one message and the first field of the next in one beat
     - model, each message of a known type
   * - ``cg_same_instrument``
     - 0 to 8 cycles, and more, from the last beat of an applied state update to the key beat of the
       next message of the same instrument
     - model, each state update
   * - ``cg_swap_in_datagram``
     - messages of one datagram in two contexts (or without a model and then with one)
     - model, each accepted message
   * - ``cg_swap_in_beat``
     - a message that starts in the last beat of the message before it, in the same context or in
       the other one
     - model, each accepted message with a model
   * - ``cg_swap_after_reject``
     - the first message of a new context, by the last frame without messages since the message
       before it: none, a filtered datagram or a discarded frame
     - model, each first message of a context
   * - ``cg_truncated``
     - whole or cut by the end of its datagram, crossed with trigger present or not
     - model, each message of a known type
   * - ``cg_saturation``
     - feature below -32,768, in range, above 32,767 before saturation
     - model, each present feature
   * - ``cg_score``
     - score below and above the 22-bit range before saturation, and in range
     - model, each scored message
   * - ``cg_default_direction``
     - feature present or missing, crossed with left or right, at every node of a walk
     - model, each node visited
   * - ``cg_cam_rewrite``
     - state update kept, or discarded by a commit of the instrument while the message was in flight
     - model, each state update
   * - ``cg_held_update``
     - the held updates of an instrument at their frame's last beat: applied, dropped for an FCS
       error or dropped for a CAM commit, crossed with whether a later message of the frame read
       them, and a drop for a commit that came after the message's last beat
     - model, each instrument updated by a frame
   * - ``cg_commit``
     - ``INST_CAM`` commit with and without ``CLEAR_STATE``
     - model, each commit applied
   * - ``cg_retract``
     - errored frames with no, one or several records out before E + 4, with and without suppressed
       outcomes, and a retract span that holds counted drops
     - model, each errored frame
   * - ``cg_log``
     - no log copy dropped, some dropped
     - scoreboard, each check
   * - ``cg_arm``
     - ARM success and ``FAIL_CODE`` 1 (CRC), 2 (pool) and 3 (type)
     - ``CTX_STATUS`` read after each ARM
   * - ``cg_record``
     - record kind, action and context id on ``m_dec``
     - monitor, each record
   * - ``cg_line_verdict``
     - each line crossed with no channel, new, duplicate and stale (a waiting copy dropped for an
       already received number counts with its verdict)
     - merge model, each dual-line frame
   * - ``cg_line_merge``
     - each line crossed with pass-through, played, preempted, cut at its verdict, delayed and
       overflow
     - merge model, each dual-line frame
   * - ``cg_line_drop``
     - each line crossed with a full buffer at the first beat, the 97th beat, an already received
       number while waiting, and an errored last beat while waiting
     - merge model, each dual-line frame dropped other than at its verdict
   * - ``cg_lead_change``
     - lead moved to line A, to line B
     - merge model, each edge
   * - ``cg_held_twin``
     - a copy that waited while its twin, judged new, ended with an FCS error, then played and
       ended good or errored
     - merge model, each played copy judged new
   * - ``cg_line_down``
     - ``DOWN`` set on line A, on line B
     - merge model, each two-line run

Results
~~~~~~~

The table below comes from ``make coverage-ci NPROC=2`` of this RTL and testbench on a shared
machine, which passed the 11 tests of the CI list (build 271 s, tests 97 s, 369 s in all). It
excluded 62 points: 51 on property declarations, 4 in the constant functions of ``kw_tree``, 5 in
the constant function of ``kw_ctx_crc``, the ``case`` default of ``kw_ctx`` and one ``else`` arm of
``kw_state``. Every point left after the exclusions was reached, and all 120 bins of the 17
covergroups were hit. Of the CI list, only ``swap_rejected`` reaches the bin ``filtered`` of
``cg_swap_after_reject``, and it reaches ``new_context`` of ``cg_swap_in_beat`` four times, against
once for ``axil_handshake``. ``kw_mux`` has branch points only, because its logic is continuous
assignments.

The last ``make coverage NPROC=3`` of the whole list ran all 53 tests on 3 cores of a machine
shared with a CI run (tests 399 s, 10.7 minutes in all). Every test passed, the figures were those
of the CI run above (715 of 715 lines, 529 of 529 branches, 120 of 120 bins), and the 11 tests of
the CI list reached all 949 points that the whole list reached. ``swap_rejected`` was added to the
CI list by hand.

.. list-table:: ``make coverage-ci NPROC=2`` at ``KW_CFG_SMALL``, this RTL and testbench
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``kw_align.sv``
     - 56/56 (100.0%)
     - 26/26 (100.0%)
   * - ``kw_axil_slave.sv``
     - 40/40 (100.0%)
     - 28/28 (100.0%)
   * - ``kw_binner.sv``
     - 6/6 (100.0%)
     - 10/10 (100.0%)
   * - ``kw_binner_group.sv``
     - 45/45 (100.0%)
     - 14/14 (100.0%)
   * - ``kw_csr.sv``
     - 95/95 (100.0%)
     - 50/50 (100.0%)
   * - ``kw_ctx.sv``
     - 71/71 (100.0%)
     - 34/34 (100.0%)
   * - ``kw_ctx_check.sv``
     - 57/57 (100.0%)
     - 28/28 (100.0%)
   * - ``kw_ctx_crc.sv``
     - 11/11 (100.0%)
     - 2/2 (100.0%)
   * - ``kw_extract.sv``
     - 41/41 (100.0%)
     - 28/28 (100.0%)
   * - ``kw_extract_table.sv``
     - 24/24 (100.0%)
     - 16/16 (100.0%)
   * - ``kw_feature.sv``
     - 30/30 (100.0%)
     - 26/26 (100.0%)
   * - ``kw_feature_lane.sv``
     - 7/7 (100.0%)
     - 6/6 (100.0%)
   * - ``kw_ingress.sv``
     - 55/55 (100.0%)
     - 70/70 (100.0%)
   * - ``kw_instcam.sv``
     - 10/10 (100.0%)
     - 22/22 (100.0%)
   * - ``kw_log_fifo.sv``
     - 4/4 (100.0%)
     - 10/10 (100.0%)
   * - ``kw_msgsplit.sv``
     - 42/42 (100.0%)
     - 32/32 (100.0%)
   * - ``kw_mux.sv``
     - 0/0 n/a (no line point)
     - 24/24 (100.0%)
   * - ``kw_node.sv``
     - 1/1 (100.0%)
     - 4/4 (100.0%)
   * - ``kw_node_tree.sv``
     - 10/10 (100.0%)
     - 16/16 (100.0%)
   * - ``kw_ram_1r1w.sv``
     - 1/1 (100.0%)
     - 8/8 (100.0%)
   * - ``kw_reset_sync.sv``
     - 1/1 (100.0%)
     - 2/2 (100.0%)
   * - ``kw_state.sv``
     - 84/84 (100.0%)
     - 47/47 (100.0%)
   * - ``kw_tree.sv``
     - 24/24 (100.0%)
     - 26/26 (100.0%)
   * - total
     - 715/715 (100.0%)
     - 529/529 (100.0%)

An earlier ``make coverage-ci`` with the build reused reached the same figures in 247 s. The CI
list was chosen by ``make coverage-select`` from an earlier run of the whole list.

The times below were measured on 8 cores shared with other jobs. The runs with ``NPROC=2`` saw a
load average of 20 to 50. The run with ``NPROC=8`` started at a load average of 8 from other jobs,
which rose to 50 while its tests ran. So every figure is well above what a quiet machine needs.
CPU time is the user and system time of the make command and all its children, z3 included. The
two ``make coverage-ci`` runs used the same 10 tests, the CI list before ``swap_rejected``.

.. list-table:: Coverage runs at ``KW_CFG_SMALL`` on a shared 8-core machine
   :header-rows: 1

   * - Run
     - Build
     - Tests
     - Wall
     - CPU
   * - ``make coverage-select NPROC=2``, evaluation code at -O1
     - 1,270 s
     - 462 s
     - 1,736 s
     - not measured
   * - ``make coverage-ci NPROC=2``, -O1
     - 1,067 s
     - 70 s
     - 1,138 s
     - 1,190 s
   * - ``make coverage-ci NPROC=2``, -O0
     - 311 s
     - 161 s
     - 473 s
     - 507 s
   * - ``make coverage NPROC=2``, -O0, build reused
     - none
     - 1,097 s
     - 1,099 s
     - 1,159 s
   * - ``make coverage NPROC=8``, -O0
     - 205 s
     - 522 s
     - 729 s
     - 1,397 s

At -O0 the build takes about a third of its time at -O1 and the tests about twice theirs, so the
coverage build compiles its evaluation code at -O0 (``COV_OPT``). At -O0 the build needs about
300 s of CPU time, most of it in C++ files compiled side by side, and the 10 tests that the CI list
then held about 200 s. From these figures, ``make coverage-ci`` should take 3 to 4 minutes on 8 quiet cores
and about 5 minutes on 2, and ``make coverage``, whose tests need about 1,100 s of CPU time, about
6 minutes on 8 cores and about 13 on 2. These are estimates, because no run was made on a quiet
machine. A run whose folder holds no earlier times starts its tests in the order of the list, so
the CI list is written longest first.

Proofs
------

``make formal`` runs SymbiYosys on the proof build, ``KW_CFG_FORMAL``. It has 2 trees of depth 2,
4 features, 16 comparators with at most 4 thresholds per feature, 4 instruments, 2 state words,
2 message types of 4 descriptors, 1 filter entry and a 2-entry log FIFO. Lanes, messages per
datagram, the record and L = 10 are as shipped. Yosys reads only immediate assertions and
one-expression properties through ``read_slang``, so every proof reads the RTL without its own
assertions and binds a harness from ``dv/formal/`` into ``kw_top``. Each harness property is an
immediate assertion on a signal that the harness computes.

A proof can free nets of ``kw_top`` (cut points), and the solver then chooses their value in every
cycle. A freed net only adds behaviour, so a property proved with it free also holds with its real
driver. Where a proof needs the driver's behaviour, it assumes it, and the proof or simulation
named in the assumption table asserts it where it is produced. ``rst_n`` is low in the first cycle
and free afterwards, so resets in mid-traffic are part of every proof.

.. list-table::
   :header-rows: 1

   * - Proof
     - Logic kept
     - Free nets
     - Method
   * - ``frontend``
     - ``kw_ingress``, ``kw_msgsplit``, ``kw_extract``
     - ``context_state``, ``shadow_write``, ``global_config``
     - k-induction, depth 8
   * - ``messages``
     - ``kw_ingress``, ``kw_msgsplit``, ``kw_extract``
     - ``context_state``, ``shadow_write``, ``global_config``
     - k-induction, depth 8
   * - ``pipeline``
     - frame status of ``kw_ingress``, ``kw_instcam`` to ``kw_align``
     - ``slot_extract``, ``key_request``, ``lane_select``, ``field_lanes``, ``score``,
       ``cam_commit``
     - k-induction, depth 10
   * - ``context``
     - ``kw_ctx``
     - ``accept``, ``retire``, ``context_request``, ``global_config``, the six readback answers
     - k-induction, depth 8
   * - ``link``
     - ``kw_ingress`` to ``kw_align``
     - ``context_state``, ``shadow_write``, ``global_config``, ``score``, ``cam_commit``,
       ``key_request``, ``lane_select``, ``field_lanes``
     - k-induction, depth 12

Every proof also has a cover task, which must reach the events of its harness's ``kw_fv_cover``
cells: a record, a drop, a retract and a record of context 1 (pipeline), a triggered outcome and a
message of context 1 (frontend), a flagged outcome, a trigger after a message's first slot and a
second message's outcome (messages), a shadow write (context), and a record, a retract and a
record on the edge before its frame's retract from frames on ``s_axis`` (link). This shows that
the assumptions leave the behaviour under proof possible. ``make formal`` prints one line per
property and cover point and fails on a counterexample, an undecided or unreached property, a
time-out (480 s per task), a property missing from the solver's model, or a missing tool.

Properties
~~~~~~~~~~

The edges are those of the stage budget in the Kawau-GBDT design description. A slot's control fields are
``valid``, ``first``, ``last``, ``outcome``, ``trigger``, ``message_sequence``, ``context_id``,
``parity``, ``tag``, ``swap``, ``no_model`` and ``unknown_type``.

.. list-table::
   :header-rows: 1

   * - Property
     - Proof
     - Statement
   * - ``latency_outcome``
     - pipeline
     - an outcome event at E2 yields exactly one record or one counted drop 7 cycles later (E9)
   * - ``latency_record``
     - pipeline
     - a record other than a retract has an outcome event 7 cycles before, with its sequence number
   * - ``latency_nothing_else``
     - pipeline
     - no record and no drop count without an outcome event 7 cycles before
   * - ``retract_at_e4``
     - pipeline
     - a retract is transferred 4 cycles after a transferred last beat with the FCS-error flag
   * - ``slot_three_after_beat``
     - frontend
     - a valid E2 slot has its beat transferred on ``s_axis`` 3 cycles before
   * - ``slot_at_instcam`` to ``slot_at_sum``
     - pipeline
     - the slot at E3, E4, E5, E6, E7 (``kw_tree`` leaves) and E8 has the control fields of the E2
       slot 1 to 6 cycles before
   * - ``feature_context_select``
     - pipeline
     - the context select of ``kw_feature`` at E3 is the context of the E3 slot
   * - ``record_context_id``
     - pipeline
     - a record carries the context of its E2 outcome slot
   * - ``retire_with_last_slot``
     - pipeline
     - a retirement report is the last slot of a message, 7 cycles after E2, with its context
   * - ``sequence_order``, ``sequence_in_step``
     - pipeline
     - records and drops resolve in sequence order, each number once
   * - ``accept_takes_active``, ``first_slot_takes_active``
     - frontend
     - an accepted message takes the active context of its acceptance edge
   * - ``accept_is_first_slot``
     - frontend
     - the acceptance report is the first slot of the message map, with its context
   * - ``split_keeps_context``, ``slot_carries_split``
     - frontend (``split_keeps_context`` also messages)
     - later slots keep the context and sequence number of the first slot, from E1 to E2
   * - ``split_sequence_step``, ``next_sequence_in_step``
     - frontend (``next_sequence_in_step`` also messages)
     - accepted messages take consecutive sequence numbers
   * - ``marks_on_valid_slots``, ``split_parity_is_sequence_bit``, ``parity_is_sequence_bit``
     - frontend
     - slot marks need a valid slot, a trigger is an outcome, and parity is sequence bit 0
   * - ``split_slot_after_accept``, ``first_slot_opens``, ``slots_share_message``
     - messages
     - slots after the first belong to an open message and share its fields
   * - ``one_outcome_per_message``, ``outcome_by_last_slot``, ``outcome_sequence_step``
     - messages
     - every accepted message has exactly one outcome event, at or before its last slot, in
       sequence order
   * - ``inflight_counts``, ``old_context_drained``
     - context
     - ``kw_ctx``'s in-flight counts equal the acceptance and retirement reports, and the inactive
       context has none outside draining
   * - ``shadow_write_inactive``, ``shadow_write_drained``
     - context
     - a shadow write goes to the inactive copy, and only when none of its messages is in flight
   * - ``latency_port``
     - link
     - a record other than a retract is transferred exactly L cycles after a beat on ``s_axis``
   * - ``one_port_event``
     - link
     - no record is due in ``kw_align`` at the edge of a retract
   * - ``retract_when_sent``
     - link
     - a retract appears exactly when the frame of an errored last beat 4 cycles before already has
       a record on ``m_dec``
   * - ``retire_accepted``, ``accept_room``
     - link
     - every retirement belongs to an accepted message, and fewer than 255 are in flight

The k-induction of the link and messages proofs needs the invariants below. Each is proved with
the properties it supports, and a frame number in them counts the frames on ``s_axis`` from reset
by their first beats.

.. list-table::
   :header-rows: 1

   * - Property
     - Proof
     - Statement
   * - ``frames_counted``
     - link
     - the harness's own frame count and beat history are empty until the first beat
   * - ``ingress_first_beat``, ``ingress_tag_per_frame``
     - link
     - ``kw_ingress`` expects a first beat exactly when the beats on ``s_axis`` are outside a
       frame, and its tag is the number of the latest frame modulo 16
   * - ``ingress_payload_in_frame``, ``ingress_end_in_beat``
     - link, messages
     - ``kw_ingress`` starts and holds a payload only inside a frame, and its payload end count
       never exceeds 16 bytes
   * - ``frame_status_pulses``, ``frame_status_tag``
     - link
     - the frame status reports a first beat, a last beat and an FCS error 2 cycles after the beat,
       with the tag of the latest frame
   * - ``split_inside_payload``
     - link, messages
     - ``kw_msgsplit`` holds a header or a message only inside a live payload
   * - ``split_message_tag``
     - link
     - an open message keeps the tag of its frame
   * - ``map_tag_of_beat`` to ``tree_tag_of_beat``
     - link
     - a valid slot at E1, E2, E3, E4, E5, E6, E7 (``kw_tree`` leaves) and E8 has its beat
       transferred on ``s_axis`` 2 to 9 cycles before, and carries the tag of that beat's frame
   * - ``align_error_marked``
     - link
     - when ``kw_align`` registers an FCS error, its frame table marks that tag errored, and the
       tag is that of the frame of the errored beat
   * - ``align_sent_after_start``, ``align_sent_when_old``, ``align_sent_recorded``
     - link
     - ``kw_align`` marks a tag as sent only after a frame has started, only once the latest frame
       that it has seen started at least L cycles before, and then exactly when a record of that
       frame is on ``m_dec`` or has been
   * - ``split_open_message``
     - link, messages
     - a message is open at E1 exactly while ``kw_msgsplit`` is inside it
   * - ``split_context_held``
     - link
     - the later slots of a message at E1 keep its context
   * - ``count_in_flight``
     - link
     - each context's messages in flight are those open at E1 and those whose last slot is at E2 to
       E8 or in the retirement report, so at most 9
   * - ``open_follows_split``, ``open_matches_split``
     - messages
     - the open message at E2 and the offset of its latest slot are those at E1 one cycle before,
       with the same fields and trigger descriptor
   * - ``split_entry_held``, ``split_offset_steps``, ``split_offset_next``
     - messages
     - while a message is open, ``kw_extract`` gives each of its slots the type entry of its first
       slot, and each slot's offset is the previous one plus 16, saturated at 511
   * - ``open_trigger_place``
     - messages
     - the trigger of an open E2 message without an outcome ends past its latest slot, and that of
       one with an outcome ends inside or before it
   * - ``outcome_pending``, ``open_sequence_latest``
     - messages
     - the accepted messages without an outcome event at E2 are the newest ones, at most three,
       and the open E2 message is the newest but for one just accepted

Each unit selects its model copy with the ``context_id`` of a slot that these properties cover:
``kw_extract`` with the message map (E1), ``kw_feature`` with the E2 slot and its own E3 register,
``kw_state`` with the E3 slot, ``kw_binner`` with its context copies from ``kw_feature``
(``map_context_at_state``, ``lane_context_at_feature``), ``kw_node`` and ``kw_tree`` with their
per-tree copies of the E6 slot (``tree_slot_at_binner``), and ``kw_tree`` with the E7 slot. This list was read from the RTL and is not checked by a
tool, so a new select must be added to it and to the harness.

.. list-table:: Assumptions
   :header-rows: 1

   * - Assumption
     - Proof
     - Asserted by
   * - well-formed E2 slot stream (the messages and frontend properties above)
     - pipeline
     - messages and frontend
   * - no record is due at a retract edge
     - pipeline
     - link
   * - shadow writes avoid the active copy and the copy of an open message
     - messages
     - context, and ``a_shadow_write_idle_copy`` in simulation
   * - an acceptance report carries the active context
     - context
     - ``accept_takes_active``
   * - a retirement belongs to an accepted message
     - context
     - link
   * - fewer than 255 messages of one context in flight
     - context
     - link
   * - every CAM commit copy equals the commit (``assume_commit_copy``)
     - pipeline, link
     - context (``commit_copies_agree``), and ``a_commit_copies_agree`` in simulation
   * - a valid E1 slot of a known type whose trigger is enabled has a trigger end of at most 262
       (``finish_written``)
     - messages
     - ``a_finish_written`` in simulation only

Every proof is a k-induction, so each property holds for runs of any length from reset under the
assumptions of its proof. Every assumption of the pipeline and context proofs is a property of
another proof, and no proof rests on its own properties through another. The only assumption that
no proof asserts is the trigger end of the messages proof. A shadow write stores a descriptor's end
as its 8-bit offset plus its length, at most 255 + 7 = 262, so only a descriptor flop that was
never written since power-up can hold more. An end of 511 would let the trigger of a message of
about 500 bytes or more land again in every slot once the slot offset saturates at 511. The CRC
scan does not see the ninth bit of the end, because the readback returns the offset in 8 bits, so
it would not reject such a descriptor if the rest of its word matched the expected image.

The proofs leave out the following, which only simulation checks:

* Datapath values (fields, state words, features, bins, leaves, score, CAM match) are free or
  unconstrained. No property states a value.
* The ARM scan reads 6,144 words at four a cycle, so no proof reaches a real swap. In the context
  proof the readback answers are free, so any scan may pass and flip the context.
* The global configuration and ``INST_CAM`` commits are free in every cycle.

The harnesses reach these signals inside units by name: ``u_ingress.first_q``,
``u_ingress.live_q``, ``u_ingress.start_q``, ``u_ingress.tag_q``, ``u_ingress.end_count_q``,
``u_msgsplit.phase_q``, ``u_msgsplit.lookup_q``, ``u_msgsplit.offset_q``,
``u_extract.trigger_desc``, ``u_extract.slot_entry``, ``u_feature.context_e3``,
``u_tree.slot_leaf_q``, ``u_align.record_valid``, ``u_align.retract_valid``,
``u_align.errored_q``, ``u_align.sent_q``, ``u_align.error_valid_q``, ``u_align.error_tag_q``,
``u_ctx.state``, ``u_ctx.inflight``, ``u_ctx.shadow_read_stage``, ``u_ctx.fetch_active``,
``u_ctx.fetch_group``, ``u_ctx.scan_start``, ``u_ctx.request_scan``, ``u_ctx.scan_flight``,
``u_ctx.beat_valid`` and ``u_ctx.scan_done``, and the ``kw_top`` nets ``map_context``,
``lane_context`` and ``tree_slot``. The ``.sby`` files free the ``kw_top`` nets named in the table
above, and the pipeline and link proofs also free ``cam_commit_copies``. A rename of any of them must be followed in ``dv/formal/``.

Every proof property except ``frames_counted``, which checks only the harness's own count, and
every assumption above are also written as a concurrent SVA property (``a_`` and the same name) in
``kw_props``, which ``dv/formal/kw_props.sv`` binds into ``kw_top`` in every top-level test. The
assumption that shadow writes avoid open messages is ``a_shadow_write_idle_copy`` there.

The table below and the table of the arbiter proofs come from one ``make formal FORMAL_JOBS=3`` on
this RTL, on an 8-core machine shared with other jobs. It proved all 190 properties and reached all
40 cover points in 135 s.

.. list-table:: Results of ``make formal`` with three jobs on a shared machine
   :header-rows: 1

   * - Proof
     - Result
     - Time (prove, cover)
   * - ``frontend``
     - 11 properties proved (k-induction, depth 8), 2 cover points reached
     - 16 s, 34 s
   * - ``messages``
     - 20 properties proved (k-induction, depth 8) under the assumptions above, 3 cover points
       reached
     - 17 s, 39 s
   * - ``pipeline``
     - 18 properties proved (k-induction, depth 10) under the assumptions above, 4 cover points
       reached
     - 18 s, 42 s
   * - ``context``
     - 12 properties proved (k-induction, depth 8) under the assumptions above, 3 cover points
       reached
     - 15 s, 25 s
   * - ``link``
     - 29 properties proved (k-induction, depth 12), 3 cover points reached
     - 21 s, 46 s

Line arbiter proofs
~~~~~~~~~~~~~~~~~~~

Three more proofs cover ``kw_arbiter`` at the proof build, where a channel's window has W = 8 marks,
each line buffer has 2 frame places and the filter has one entry, so there is one channel. All three
are k-inductions from reset, not bounded proofs: a property that they prove holds on runs of any
length under their assumptions. Their harnesses instantiate the unit instead of binding into
``kw_top``. As in the other proofs, ``rst_n`` is low in the first cycle and free afterwards, and the
settings from ``kw_csr`` (line enables, sequence field, resync) are free at every edge.

A frame is given a place at its first beat only when a place is free and its buffer has room for a
frame of the longest size, which is 96 beats or the whole buffer if that is smaller. Buffer sizes
are powers of two. With the 32 beats of the proof build, ``arbiter`` therefore holds one frame per
line at a time, and its longest frame has 32 beats. ``arbiter_queue`` runs the same harness and
properties with buffers of 128 beats, the smallest size in which a second frame finds room behind a
waiting one, and there the longest frame has 96 beats as in the shipped build. The second frame is
taken while the frames held before it use at most 32 beats. The harness selects this build with the
define ``KW_FV_QUEUE``, and ``run_proofs.py`` reads a harness's properties and cover points with the
``ifdef`` branches that the ``-D`` defines of the ``.sby`` file select.

``arbiter_window`` keeps ``kw_arbiter_window`` alone, with every input free within the
assumptions below. Its harness chooses one channel and one 32-bit number at the first step and
follows that channel's window by the verdict table of the specification, with each verdict
applied at the edge after its verdict edge and a resync at that edge winning over it. The number
is held from its verdict new until it leaves the window, the copy accepted with it ends with an
FCS error (which clears its mark) or its channel is unseeded. A second verdict new while it is
held fails ``new_at_most_once``. Because the number and the channel are free, this covers every
number of every channel.

``arbiter`` and ``arbiter_queue`` keep ``kw_arbiter`` with both line units, their buffers and their
sequence field readers. Their cut points free the three verdict outputs of the window, the window's
checks of waiting copies, the lead and the play order between the lines. A freed net only adds
behaviour, so the proofs hold for any lead, any choice between waiting frames of the two lines and
any drop of a waiting copy as already received. The one constraint on the freed verdicts, exactly
one verdict for each judged sequence beat, is proved by ``arbiter_window``. The harness numbers the
frames at each port by their first beats and the beats of each frame from 0, and notes which frame
each frame place was allocated to. One buffer address, chosen at the first step, keeps the frame
and beat written to it, so a beat played from that address is named by what was written there. A
beat played from any other address is named by its player's place and count, and is checked in the
runs where its address is the chosen one. Every merged beat thus has a line, a frame of that line
and a beat number. The harness also notes, for each line, which held places arrived before which
(set at each allocation from the places held then) and which frames were preempted (set when the
holder's place is preempted, cleared when the place is allocated again). The properties read these
notes, not the age matrix and the preempted bits of ``kw_arbiter_line``, and invariants tie the two
together. The tables below name ``arbiter`` for the properties, assumptions and invariants of this
harness, and ``arbiter_queue`` proves each of them too, at its own build.

.. list-table::
   :header-rows: 1

   * - Property
     - Proof
     - Statement
   * - ``new_at_most_once``
     - arbiter_window
     - a number inside a channel's window is judged new at most once, unless the copy accepted
       with it ends with an FCS error or the channel is unseeded in between
   * - ``window_one_verdict``
     - arbiter_window
     - each judged sequence beat gets exactly one verdict
   * - ``merged_one_start``
     - arbiter
     - at most one frame enters the merged stream at an edge, by pass-through, preemption or play
   * - ``preempted_once``
     - arbiter
     - a frame is preempted at most once: a holder whose frame was preempted before is never
       preempted
   * - ``runt_never_preempts``
     - arbiter
     - a merged first beat from a port that is also the frame's last beat (a one-beat frame)
       enters only while the stream is free, that is, while no frame holds it or the holder is a
       play dropped at its first beat, so a one-beat frame never takes the stream from a holder
   * - ``preempted_play_checked``
     - arbiter
     - a play of a frame that the harness noted as preempted starts only in a cycle in which its
       line asks the window about the number of that frame's place, and the window finds it
       neither duplicate nor stale
   * - ``line_place_free``
     - arbiter
     - a place is allocated only while it is free, and a first beat taken under the two-line rules
       gets a place when, in the cycle before, a place was free (released two edges or more before
       the first beat) and the used beats, from the first beat of the oldest held frame to the
       latest beat written, left room for a frame of the longest size
   * - ``merged_beat_named``
     - arbiter
     - a merged beat is the beat (data, first and last flags) of the port or player that the
       arbiter selects
   * - ``merged_beat_in_frame``
     - arbiter
     - a merged first beat is beat 0 of its frame, and every later merged beat is the next beat
       of the same frame of the same line
   * - ``merged_tag_steps``
     - arbiter
     - the merged tag steps with every merged first beat, and the frame tag follows it
   * - ``merged_status_in_order``, ``merged_status_once``
     - arbiter
     - the merged frame status gives one start and then one finish per merged frame, and never a
       start while another frame's status is open
   * - ``merged_status_of_latest``, ``merged_status_tag_kept``, ``merged_finish_after_beat``
     - arbiter
     - the status names the latest merged frame, and its finish keeps the tag of its start and
       follows a merged beat
   * - ``merged_cut_at_limit``
     - arbiter
     - a two-line frame is cut only at its merged beat of the longest size, when that beat is not
       its last beat
   * - ``line_arrival_order``
     - arbiter
     - the frames of one line enter the merged stream in the order in which they arrived: a first
       beat at the port enters only while no frame of its line waits, and a play starts from the
       oldest waiting frame of its line that is not dropped at that edge, by the harness's
       arrival notes

Together, ``merged_one_start``, ``merged_beat_named``, ``merged_beat_in_frame`` and the status
properties state that the merged stream never takes beats of two frames in one cycle, and that a
merged frame carries the beats of one frame of one line, in order, each once. Places are given back
in any order, so ``line_arrival_order`` reads the age of a waiting frame from the harness's arrival
notes, and ``line_places`` shows that the line's age matrix agrees with them.
``line_place_free`` states the timing of a free place as far as the registered state shows it: a
place released at edge r is seen by a first beat at r + 2 or later and never at r, and the choice
at r + 1 is left free.

``arbiter_window`` assumes the following of the inputs that ``kw_arbiter`` drives, and
``arbiter`` proves each assumption.

.. list-table::
   :header-rows: 1

   * - Assumption of arbiter_window
     - Property of arbiter
   * - verdicts never fall in two cycles in a row
     - ``window_judge_apart``
   * - a number judged with the window candidates registered in the cycle before (a number
       completed a beat early) was already there in that cycle, and no verdict fell two cycles
       before
     - ``window_early_number``, ``window_early_apart``
   * - a mark clear comes only while the latest verdict is new, and names the latest judged
       number
     - ``window_clear_after_new``, ``window_clear_number``

``arbiter`` assumes of each line what ``kw_ingress`` presents: the first beat flag is high
exactly outside a frame, the payload starts once per frame in beat 2 to 5 (byte 42 to 86), the
verdict and channel are final from the beat after the payload start, the channel is a filter
entry, the payload ends once between its start and the last beat, and the frame status follows the
first and last beats by one cycle with the FCS flag only on the finish. The latest payload start
keeps the sequence beat before beat 23, inside the longest frame of both builds. Without it, a
cover point in a copy of the ``arbiter`` harness reaches at step 36 a frame whose sequence beat
comes after its beat of the longest size and which was preempted in the cycle of that beat. Its
number is never read, so it is never played and stays in its buffer until its line is disabled.
``kw_ingress`` never presents such a frame, and ``a_line_start_early`` checks the bound in
simulation.

The inductions need the invariants below. Each is proved with the properties that it supports.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Proof
     - Statement
   * - ``window_follows_verdicts``, ``window_pending_verdict``
     - arbiter_window
     - the seeded bit and newest number of the window, and its registered verdict, are those of
       the verdict table
   * - ``window_held_marked``
     - arbiter_window
     - a held number inside the window keeps its mark, unless its own verdict is still pending
   * - ``window_latest_inside``
     - arbiter_window
     - the latest number, when judged new, stays inside its window until the next verdict, so a
       clear never reaches the mark of another number
   * - ``line_player_holds``, ``line_player_entry``, ``line_player_count``
     - arbiter
     - a line plays exactly while the merge holder is its play, from a held place in the stream,
       and never past the beats written
   * - ``line_port_count``, ``line_port_entry``, ``line_entry_sizes``
     - arbiter
     - each line counts the beats of the frame at its port as the harness does, writes them into
       its place up to the longest size, and notes a sequence beat at beat 3 or later, a place past
       the longest size has all of it written, and a held place known to have ended errored is in
       the stream
   * - ``line_port_held``, ``line_abort_armed``
     - arbiter
     - the line follows the held frame at its port, the newest held frame, to its last beat, also
       past the longest size, and a play is armed to be dropped only at its first beat, while the
       frame at the port has the longest size written and goes on
   * - ``line_places``
     - arbiter
     - of two held places exactly one arrived first, its first beat lies further behind the write
       pointer, and the age matrix agrees. A held place in the stream is the holder's, unless the
       holder passed through and was judged, or it is the line's only held place after a cut at the
       longest size. The registered room names a free place unless a frame was allocated in the
       cycle before.
   * - ``line_preempted``
     - arbiter
     - the preempted bit of a held place is the harness's note for its frame, and a play keeps the
       bit of the frame it plays
   * - ``line_number_at_port``
     - arbiter
     - a held place without a number holds the frame at its port. After its sequence beat, that
       frame is known to have no channel and passes through, not played.
   * - ``line_sequence_bound``
     - arbiter
     - the harness's note of the beats after beat 5 agrees with the line's beat count, a frame
       whose payload has started has its sequence beat at beat 22 at the latest, and a frame at
       the port is past the longest size only after its beat of that size
   * - ``holder_place_kept``
     - arbiter
     - an unjudged two-line holder has its place held and in the stream. When it passes through,
       that is the place at the port, it was never preempted and no frame of its line waits. The
       line of a single-line holder holds no place.
   * - ``line_buffer_shadow``, ``line_buffer_ranges``
     - arbiter
     - every written beat of a held place is the beat of its frame at its offset, and held places
       lie one after the other behind the write pointer
   * - ``line_buffer_writer``, ``line_buffer_reader``
     - arbiter
     - the write pointer follows the beats written for the frame at the port with room for the
       rest of that frame, and the player reads on from its place's first beat
   * - ``line_sequence_reader``
     - arbiter
     - the sequence field reader keeps its bytes within 8 of the last one, and a complete number
       not yet passed had its last byte in the beat before
   * - ``holder_single_passes``, ``holder_play_first``
     - arbiter
     - a single-line frame is never played or judged, and a play holds the stream from the cycle
       of its first beat
   * - ``holder_frame_open``, ``merged_seen_before``
     - arbiter
     - the open merged frame is the holder's frame up to its latest beat, and nothing holds or
       waits before the first merged beat
   * - ``status_follows_holder``, ``status_done_after_holder``, ``status_cut_after_holder``
     - arbiter
     - the merged frame status is open exactly while a frame that shows it holds the stream or
       waits for its finish, and the finish of a frame cut at the longest size comes when nothing
       holds the stream
   * - ``holder_judged_once``, ``holder_judged_latest``
     - arbiter
     - a frame judged new has its sequence beat behind it and holds the stream with the latest
       verdict

The cover tasks reach, in ``arbiter_window``, a verdict new, a duplicate and a window wrap (another
number judged new at the mark position of the chosen number after that number left the window), and,
in ``arbiter``, each verdict, a preemption, a play, a mark clear, a one-beat frame of the leading
line that meets an unjudged holder of the other line which a longer frame would preempt (at step 3),
a frame preempted before its number was read that rule 8 drops on the check of that number
without a play after the preemption (at step 6), a first beat of the leading line that meets the play of a
frame preempted before and waits (at step 7) and the last beat of a played frame of 32 beats (at
step 35 of 40). ``arbiter_queue`` reaches the same first nine points, two
frames of one line waiting at once (at step 7), a place allocated again while a frame that arrived
before its previous frame is still held (at step 9) and the first beat of the younger waiting frame
played after the older one has played to its last beat (at step 13 of 24). Its cover task does not
reach a played frame of 96 beats, which takes about 100 steps. The harness of ``arbiter`` and
``arbiter_queue`` reaches these signals by name: the merge and frame status registers of
``kw_arbiter`` (the ``holder_`` registers, ``single_pass_q``, ``judged_pass_q``, ``pass_line_q``,
``dual_start_q``, ``play_finish_q``, ``tag_q``, ``frame_tag_q``, ``judged_channel_q``,
``judged_number_q``), its nets ``take``, ``play_start``, ``merged_line``, ``merged_play``,
``play_beat``, ``space_ok``, ``judge``, ``judge_early``, ``judge_number``, ``clear``, ``preempt``,
``dual``, ``port_start``, ``waiting``, ``preemptable``, ``abort``, ``lead_q``, the three verdicts,
``received_check``, ``received_drop``, ``check_duplicate`` and ``check_stale``, and the place, age
matrix, preempted bit, number, release, port, player and buffer signals of each ``kw_arbiter_line``
(among them ``free_entry_q``, ``older_q``, ``preempted_q``, ``numbered_q``, ``unnumbered_q``,
``play_preempted_q``, ``wait_entry`` and ``release_entry``) and of
its ``kw_arbiter_sequence``. The ``arbiter_window`` harness reads the window's verdict and window
registers. A rename of any of them must be followed in ``dv/formal/``.

Every property, invariant and assumption of these proofs is also a concurrent SVA property
(``a_`` and the same name) in ``kw_props_arbiter``, which ``dv/formal/kw_props_arbiter.sv`` binds
into every ``kw_arbiter`` of a testbench that compiles it. There, ``a_new_at_most_once`` holds
every number judged new, by mark position, for every channel at once, and
``a_line_buffer_shadow`` shadows every buffer address. A top-level testbench built at
``KW_CFG_SMALL`` with it ran ``smoke``, ``random`` seed 1 and the 20 two-line tests of
``dv/tests/tests.txt`` at seed 1 with their arguments from that list, and all 22 passed with no
failure of these properties (``scripts/run_tests.py --list`` with those rows). The arbiter unit
testbench does not compile ``kw_props_arbiter``. A copy of the RTL in
which a played beat is marked first at its second beat failed ``a_merged_beat_in_frame`` in an
earlier build. The copy that plays the youngest waiting frame first has not been run in simulation.

The prove tasks of ``arbiter`` and ``arbiter_queue`` run on bitwuzla, which took about half the
time of yices on them, and their cover tasks on yices, which is the faster of the two there.
``run_proofs.py`` checks that the solver of every engine is on ``PATH``. The figures below come
from the ``make formal`` run of the first results table.

.. list-table:: Results of the arbiter proofs with ``make formal``
   :header-rows: 1

   * - Proof
     - Result on this RTL
     - Time (prove, cover)
   * - ``arbiter_window``
     - 6 properties proved (k-induction, depth 4) under the assumptions above, 3 cover points
       reached
     - 1 s, 1 s
   * - ``arbiter``
     - 47 properties proved (k-induction, depth 6), 10 cover points reached
     - 9 s, 46 s
   * - ``arbiter_queue``
     - 47 properties proved (k-induction, depth 6), 12 cover points reached
     - 20 s, 35 s

``line_player_entry`` failed on an earlier RTL, which chose the oldest waiting frame without the
two drops of that edge that come from the line's enable and from the frame at the port reaching
the longest size. A play could then start from a place released at the same edge, and the
line's next frame could be given that place while it played. The search now passes over both.
Because the cut points free the checks of waiting copies, a frame is released as already
received only while it waits or is preempted, so a freed check never releases the holder.

A frame preempted before is not a play candidate until its number is checked, so
``line_arrival_order`` needs two more invariants to go through the induction. A held frame without
a number is the frame at its port (``line_number_at_port``), so no younger frame of its line waits
behind it, and its sequence beat comes while it is still within the longest size
(``line_sequence_bound``).

With buffers of 128 beats the induction needs states that a buffer of one frame never reaches:
the frame at the port is the newest held frame (``line_port_held``), a held place known to have
ended errored is in the stream (``line_entry_sizes``), and a frame passing through has no older
frame of its line waiting (``holder_place_kept``).

Each of the following copies of the RTL failed the property named. Two were run with
``arbiter``: a copy whose merge preempts a play of a frame preempted before failed
``preempted_once`` in the base case at step 5, and a copy that never sets the preempted bit failed
``line_preempted`` in the base case at step 4. Two more ran with both: a copy that lets a one-beat
frame preempt failed ``runt_never_preempts`` in the base case at step 3 (line B's frame passes
through from step 1, and line A's one-beat frame takes the stream at step 2), and a copy in which a
frame preempted before is a play candidate before its number is checked failed
``preempted_play_checked`` in a bounded run of ``arbiter`` from reset at step 5 (A's frame passes
through from step 1, a two-beat frame of B preempts it at step 2, and A's play starts at step 4,
while A's beat 3 is at the port and its sequence beat has not come). Three were run with ``arbiter_queue``, each failing
in the induction and in a bounded run from reset to depth 20: a copy whose play choice takes the
youngest playable frame failed ``line_arrival_order`` (bounded run at step 7), a copy whose room
answer leaves out the free place failed ``line_places`` (at step 8), and a copy that offers a
released place one edge later than the rule failed ``line_place_free`` (at step 8). In
``arbiter`` the order and place faults cannot show, because its buffer holds one frame.

The proofs leave out the following:

* The proof build has one channel, so the choice of a channel's window is not exercised. In
  simulation, ``kw_props_arbiter`` checks every channel.
* ``arbiter`` holds one frame per line at a time. ``arbiter_queue`` reaches two frames waiting in
  one line and a place given again while an older frame is held, but with 2 places per line it
  never holds a third frame, so the age matrix is proved only for pairs. The 4 places of the
  shipped build can hold four, and there the order of three or more held frames is checked in
  simulation only.
* The order between the frames of the two lines is free, because the lead is a cut point. Only
  the order within a line is stated (``line_arrival_order``).
* The cut after the 96th merged beat is proved in ``arbiter_queue`` but reached by no cover task,
  because the frame is too long for it. ``arbiter`` reaches the cut of its 32-beat frames, and
  ``ab_overlong`` reaches the 96-beat cut in simulation.
* Whether a copy that the verdict table calls new is judged new is not covered. The window proof
  shows that no number is judged new twice while held, and that the window update follows the
  table.
* The data of a played beat is not compared with the beat written. A merged beat is named by its
  line, frame and beat number.
* Counters, idle timers, ``LOST``, ``LONGEST_WAIT`` and the lead rule are not covered.
  ``runt_never_preempts`` implies that a one-beat frame never counts a holder in ``LINE_CUT``,
  but the counter itself is not read.
* ``preempted_play_checked`` states that the window is asked, not what it answers, because the
  answers are free. That the channel and number asked are the frame's own, and that a copy whose
  twin was accepted is dropped instead of played, are checked in simulation, where the property
  reads the real window. No proof states that the records of the leading line leave at L with
  identical lines and no loss. ``ab_identical`` measures that.

Mutants
-------

A mutant is a deliberate test bug: one line of a unit's RTL changed by one operator, applied to a
copy of the sources and run against one top-level test. The mutants live in
``dv/mutants/mutants.tsv``, one row each with the file, the line number, the kind of line
(control or datapath), the operator, the test, and the old and new text. The product's sources
and testbench never contain a mutant or the select that chooses one.

Drawing rows
~~~~~~~~~~~~

``scripts/mutants.py draw --count 30 --seed N`` adds rows to the table. It reads the RTL files of
the twelve units from ``rtl/kw_top.f`` (the wrappers, the package and ``kw_top`` are left out) and
keeps the lines above each module's assertions that at least one operator applies to. It skips
comments, declarations, whole reset branches and lines that only load a constant. A line that
names a valid, state, handshake, count or flag signal counts as control, and every other line as
datapath. Half of the new rows come from each kind. The lines are ordered with ``shuf``, fed a
random source made from the seed, so a draw can be repeated, and each line's operator is picked
from the list below with the same seed. A line that the table already holds is never drawn again.
``--files`` limits a draw to the named unit files, for example
``--files kw_state_pending.sv kw_state.sv``.

.. list-table:: Operators
   :header-rows: 1

   * - Operator
     - Change
   * - ``eq-to-ne``, ``ne-to-eq``
     - ``==`` and ``!=`` swapped
   * - ``and-to-or``, ``or-to-and``
     - ``&&`` and ``||`` swapped
   * - ``band-to-bor``, ``bor-to-band``
     - ``&`` and ``|`` swapped
   * - ``ge-to-gt``, ``lt-to-le``, ``gt-to-ge``
     - ``>=`` to ``>``, ``<`` to ``<=``, ``>`` to ``>=``
   * - ``add-to-sub``, ``sub-to-add``
     - ``+`` and ``-`` swapped
   * - ``drop-not``, ``drop-invert``
     - ``!`` or ``~`` removed
   * - ``one-to-zero``, ``zero-to-one``
     - ``1'b1`` and ``1'b0`` swapped
   * - ``fill-zero-to-one``, ``fill-one-to-zero``
     - ``'0`` and ``'1`` swapped

The script gives every row the test of its unit file. You may change a row's test before the
table is committed, when another test plainly exercises the line better. The table is committed
before any run. A row leaves it only if it does not build or its line is gone, and a later draw
only adds rows. Rows 1 to 30 were drawn with seed 1 and rows 31 to 33 with seed 2. Rows 7, 13, 25
and 29 were moved to ``registers`` and ``lane_alignment`` before the commit.
Rows 35 to 38 were drawn from ``kw_state.sv`` and ``kw_state_pending.sv`` alone with
``--count 4 --seed 3``. Rows 35 and 38 were moved from ``same_instrument`` to ``fcs_state``, which
compares the state RAM with the model, before the commit.

Rows 13, 19 and 31 survived their first tests. Each of those tests was then strengthened to reach
its row's fault. Row 19 still names its first test, and rows 13 and 31 name the new tests below.

* Row 13 (a ninth feature granted a lane in ``kw_feature.sv``) survived ``lane_alignment`` when
  the test had at most six features in a beat. The test now puts nine features in one beat, and
  the lane order assertion of ``kw_feature`` stops it.
* Row 19 (unsigned fields sign-extended in ``kw_extract.sv``) survived ``random`` at seed 1,
  because at the reduced build a few long runs took the whole pool, so few features had thresholds
  and the changed values rarely moved a bin. With ``spread_pool`` most features have thresholds,
  and the first record that depends on such a field differs.
* Row 31 (the CAM commit compare of ``kw_state.sv`` inverted) survived ``same_instrument`` when the
  test made no ``INST_CAM`` commit during traffic. The test now commits other entries while its
  messages are in flight, and the stale-flag assertion of ``kw_state`` stops it.

Rows 13 and 31 were then found by the design's assertions alone. With ``+NO_RTL_ASSERT``,
``lane_alignment`` and ``same_instrument`` passed on these mutants, so no record or counter of
these tests showed either fault. ``lane_alignment`` repeats one message, so each tree takes one
path, which row 13 does not change. At ``KW_CFG_SMALL`` the 64 comparators of
``same_instrument`` go to a few features, so its 576 scored messages at seed 1 take two scores and a
lost update almost never moves a bin. The two rows now name ``lane_pressure`` and
``state_forwarding``, which were written for them, and both tests also kill their rows with
``+NO_RTL_ASSERT`` through the first record that differs from the model.

* Row 13 grants a lane to the ninth feature of a half, which the specification leaves missing.
  In ``lane_pressure`` every node tests one of the grouped features, and many go by presence
  alone, so the walk changes.
* Row 31 marks a message stale when another entry is committed while its last slot is in
  ``kw_state``, so its update is lost. In ``state_forwarding`` the next message of the instrument
  then reads the words of the message before, and its features and score differ.

Running
~~~~~~~

.. code-block:: sh

   make mutants BUILD_DIR=build                  # every row in one guarded build
   make mutants MUTANT=12 BUILD_DIR=build        # one row on its own copy
   make mutants MUTANT='13 19' BUILD_DIR=build   # several rows, each on its own copy
   python3 scripts/mutants.py prove --build-dir build/mutants

Both modes build the testbench at ``KW_CFG_SMALL`` (2 trees, 64 comparators) with the evaluation
code at ``-O0``. A row's test runs with the seed and plusargs of its first line in
``dv/tests/tests.txt``. The script finds a row's line by its old text and uses the line number in
the table only as a hint, so a row keeps working when lines above it move. When the old text is
gone, or appears more than once and not at the hinted line, the run fails and names the row.

.. list-table:: Verdicts
   :header-rows: 1

   * - Verdict
     - Meaning
   * - killed
     - the testbench printed ``TEST FAILED`` (the cycle watchdog included) or an assertion of the
       design or the testbench stopped the simulation
   * - survived
     - the test passed
   * - equivalent
     - the test passed and the eqy proof ``dv/mutants/m<id>.eqy`` named in the table's notes passed
   * - no build, line gone
     - the copy did not build, or the row's line is no longer in the file, so the row leaves the
       table
   * - timed out, unparsed, no run
     - the run passed its wall-clock limit, the simulation ended without a verdict (a crash, for
       example), or the generator failed

Only a kill or a proved equivalence passes. A time-out, a crash or an unparsed log fails the run,
as does a survivor unless the table's notes waive it with a reason (at most two).

A survivor that the test does not reach gets a new test or new plusargs. A survivor that is
plausibly equivalent gets an eqy proof in ``dv/mutants/``. An eqy run over a whole unit does not
finish (the ``kw_state`` run at the reduced build was stopped after 15 minutes, among 41,033
partitions), so each proof covers the changed expression at the unit's widths. The elaborated unit
netlists (``scripts/extract_unit.tcl`` at ``KW_CFG_SMALL``) of the original and the mutant were
compared to show that nothing else changes.

Guarded build
~~~~~~~~~~~~~

Without ``MUTANT``, the script copies ``rtl``, ``dv``, ``sw``, ``scripts`` and the Makefile to
``BUILD_DIR/mutants/guarded`` and writes every row into that copy behind a select. The statement
that holds the row's line (an assignment, a ``return`` or an ``if`` condition, joined across its
continuation lines) is rewritten on its first line, for example

.. code-block:: systemverilog

   assign match[i] = (kw_mutant_pkg::active == 9) ? (<new>) : (<old>);

and its other lines are left empty. Every line keeps its number, so an assertion message names the
same line as in the product. Two rows in one statement chain their conditions. The package
``kw_mutant_pkg`` is written into the copy and placed first in its file list. It sets ``active``
from the plusarg ``+MUTANT=<id>``, or to 0 without it.

The copy is built once with ``MUTANT_JOBS`` compile threads. Every test that the table names then
runs with ``+MUTANT=0`` and must pass, or no kill counts, and each row's test runs with the row's
id. ``MUTANT_JOBS`` tests (one per core unless set) run at a time, each limited to 600 s.

A change that is fixed at elaboration cannot be switched while the simulation runs. A row in a
generate condition (an ``if`` outside every ``always``, ``initial``, function and task) or in a
statement of another form therefore gets its own copy as described below, built beside the guarded
copy without a compiler cache and limited to 3,600 s. Row 26 is the only such row in the current
table. If the guarded copy does not build, the run fails, and the build log's error lines point to
the rows whose guard does not elaborate.

The script prints, for each row, whether its verdict matches the one in ``dv/mutants/results.tsv``
from the row's own copy, and writes its verdicts to ``dv/mutants/results_guarded.tsv``.

Own copies
~~~~~~~~~~

With ``MUTANT``, each named row is applied to its own copy of the sources in
``BUILD_DIR/mutants/m<id>``. The unmodified sources are built first in ``BUILD_DIR/mutants/base``,
and every test that the selected rows name must pass there, or the run fails before any mutant.
``MUTANT_JOBS`` copies are built at a time with two compile threads each, and a build and its test
are limited to 1,800 s.

The builds share one ccache (the Debian package ``ccache`` must be installed) through Verilator's
``OBJCACHE``, and the base build fills it. The builds pass ``--output-groups 0``, because
Verilator otherwise concatenates its C++ files into groups whose contents depend on the thread
count, so one changed file would miss the cache for its whole group. A mutant then recompiles the
few files that its line changes and links. The script writes each row's verdict, build time and
test time to ``dv/mutants/results.tsv``.

Cost
~~~~

The guarded run of the first table's 30 rows was measured twice on an 8-core machine shared with
other builds.

.. list-table:: Guarded runs of ``make mutants``
   :header-rows: 1

   * - Jobs
     - Load
     - Guarded copy build
     - Row 26's own copy build
     - Whole run
     - CPU time
   * - ``MUTANT_JOBS=8 NPROC=8``, as CI runs it
     - 16 to 29
     - 299 s (289 s of CPU time)
     - 280 s
     - 524 s
     - 846 s
   * - ``MUTANT_JOBS=2 NPROC=2``
     - 15 to 37
     - 579 s (318 s of CPU time)
     - 567 s
     - 983 s
     - 985 s

Verilator takes 30 s to 46 s of a build's CPU time and gcc the rest. The 38 tests (8 unmutated, 29
guarded rows and row 26) took 6 s to 58 s each at two jobs. On an idle machine the CPU time sets
the figure, so the run should take about 4 minutes on 8 cores (a guarded build of about 1.5
minutes and the tests after it, beside row 26's copy on two compile threads) and about 8 minutes on
2 cores. These two figures are estimates, not runs on idle machines.

Own copies cost far more, because every row pays for a build. The run of rows 13, 19 and 28 to 30
on their own copies (``MUTANT_JOBS=2``, at a load of 14 to 42) took 4,139 s, of which the base
build took 859 s and the mutant builds 71 s to 1,546 s each. An earlier run of 27 rows at a lower
load (11 to 25) took 178 s to 253 s per mutant build.

Results
~~~~~~~

Rows 1 to 31 have run on their own copies, and rows 32 and 33 only in the guarded build. Rows 1 to
27 ran in an earlier ``scripts/mutants.py run --jobs 3``, in which rows 13 and 19 survived, and rows
13, 19 and 28 to 30 ran in ``make mutants MUTANT='13 19 28 29 30' MUTANT_JOBS=2``.

Rows 3, 11 and 30 then left the table, because their lines in ``kw_binner.sv`` are gone. The
comparator pool moved into ``kw_binner_group.sv`` and was rewritten as loops. Rows 31 to 33 were
drawn in their place with ``scripts/mutants.py draw --count 3 --seed 2``. The guarded build then ran
the 30 rows of the current table, row 26 on its own copy, and row 31 survived ``same_instrument``
there. A later guarded run killed row 31 with ``cam_rewrite``.

After ``lane_alignment``, ``random`` and ``same_instrument`` were strengthened, rows 13, 19, 26
and 31 ran on their own copies in ``make mutants MUTANT='13 19 26 31' MUTANT_JOBS=1 NPROC=2``, and
rows 13, 19 and 31 were killed by their first tests. Because ``random`` now draws another model,
every row but 26 also ran again in one guarded build (``scripts/mutants.py guarded --jobs 2`` with
the 29 row numbers).

With the register copies, the line of row 4 in ``rtl/kw_binner.sv`` is gone, because each
comparator group decodes the shadow write from its own copy. Row 4 left the table with its note and
its proof, and row 34 (``rtl/kw_ctx.sv``, the idle test, run with ``swap``) was drawn with
``scripts/mutants.py draw --count 1 --seed 2212``. In the ``make mutants`` step of the CI run of
this RTL and testbench, 29 rows were killed and row 21 was proved equivalent by eqy, with no row
waived, and ``dv/mutants/results_guarded.tsv`` holds that run. The text below describes the run
before these changes.

The results file of that earlier run held the ``make mutants`` step of its CI run, which ran the
29 guarded rows and row 26 on its own copy. Each of the 28 rows that also
has an own-copy result got the same verdict as on its own copy. The failure messages of rows 1, 5,
7, 14, 15, 23, 25 and 29 differ between the two runs, because the RTL and the properties of
``dv/formal/kw_props.sv`` changed in between. The assertion lines moved, row 1 is now stopped by an
assertion of ``kw_ingress.sv`` instead of a record mismatch, row 15 by a property of
``kw_props.sv`` instead of an assertion of ``kw_extract.sv``, and row 7 fails on another expected
``SHADOW`` word. Row 2 fails on another image CRC, because ``random`` draws another model than in
its own-copy run. 28 rows are killed, and rows 4 and 21 survive and are proved equivalent by eqy
(see the notes in the table). No row is waived. Rows 13 and 31 of that file now come from the
guarded run of the two rows described below.

Rows 13 and 31 then moved to ``lane_pressure`` and ``state_forwarding`` and ran on their own copies
in ``make mutants MUTANT='13 31' MUTANT_JOBS=1 NPROC=2`` (base build 383 s, mutant builds 280 s and
44 s with the compiler cache, tests 12 s and 8 s, 758 s in all) and in a guarded build of the two
rows (``scripts/mutants.py guarded --jobs 2 13 31``). Both rows were killed by design assertions.
The same tests with ``+NO_RTL_ASSERT`` failed on the two own copies at the first record that
differs from the model (sequence 6 for row 13 and sequence 19 for row 31) and passed on the
unmodified copy. Seeds 2 to 4 of both tests with ``+NO_RTL_ASSERT`` in the guarded build also
killed both rows and passed with ``+MUTANT=0``. The guarded run of every row has not been repeated
with the two new tests.

Rows 35 to 38 ran on their own copies in
``make mutants MUTANT='35 36 37 38' BUILD_DIR=build NPROC=3 MUTANT_JOBS=1`` (base build 258 s,
mutant builds 40 s to 323 s, tests 11 s each, 1,135 s in all) and in a guarded build of the four
rows (``scripts/mutants.py guarded --jobs 3 35 36 37 38``, built in 183 s). All four were killed in
both. Rows 35, 36 and 38 leave the state of 3 instruments different from the model. Row 37 makes
the forwarding of ``kw_state_pending`` pick two entries, which its ``a_one_forward`` assertion
stops. With ``+NO_RTL_ASSERT`` the guarded ``fcs_state`` passed on row 37, so this test shows the
fault only through that assertion. The ``kw_state`` unit testbench built from row 37's copy with
``a_one_forward`` removed fails in its back-to-back test on the forwarded words.

The table lists the rows of ``dv/mutants/mutants.tsv`` with the line numbers held there, which the
script uses as hints, and each hint is the line of the row's old text on this RTL. Row 4 has left
the table (see above), and its line is the one of its run.

.. list-table:: Results of ``make mutants``, on own copies and in the guarded build
   :header-rows: 1

   * - Row
     - Line
     - Kind
     - Operator
     - Test
     - Own copy
     - Guarded
   * - 1
     - ``kw_ingress.sv:445``
     - control
     - ``and-to-or``
     - ``random``
     - killed
     - killed
   * - 2
     - ``kw_extract_table.sv:123``
     - control
     - ``and-to-or``
     - ``random``
     - killed
     - killed
   * - 4
     - ``kw_binner.sv:106``
     - control
     - ``sub-to-add``
     - ``random``
     - equivalent
     - equivalent
   * - 5
     - ``kw_align.sv:278``
     - control
     - ``eq-to-ne``
     - ``retract``
     - killed
     - killed
   * - 6
     - ``kw_ctx_check.sv:77``
     - control
     - ``ge-to-gt``
     - ``swap``
     - killed
     - killed
   * - 7
     - ``kw_ctx.sv:231``
     - control
     - ``drop-not``
     - ``registers``
     - killed
     - killed
   * - 8
     - ``kw_csr.sv:330``
     - control
     - ``and-to-or``
     - ``registers``
     - killed
     - killed
   * - 9
     - ``kw_instcam.sv:110``
     - control
     - ``eq-to-ne``
     - ``cam_rewrite``
     - killed
     - killed
   * - 10
     - ``kw_align.sv:183``
     - control
     - ``eq-to-ne``
     - ``retract``
     - killed
     - killed
   * - 12
     - ``kw_csr.sv:339``
     - control
     - ``or-to-and``
     - ``registers``
     - killed
     - killed
   * - 13
     - ``kw_feature.sv:268``
     - control
     - ``lt-to-le``
     - ``lane_pressure``
     - killed
     - killed
   * - 14
     - ``kw_msgsplit.sv:108``
     - control
     - ``and-to-or``
     - ``random``
     - killed
     - killed
   * - 15
     - ``kw_extract.sv:148``
     - control
     - ``or-to-and``
     - ``random``
     - killed
     - killed
   * - 16
     - ``kw_tree.sv:322``
     - datapath
     - ``drop-invert``
     - ``random``
     - killed
     - killed
   * - 17
     - ``kw_ingress.sv:225``
     - datapath
     - ``ge-to-gt``
     - ``random``
     - killed
     - killed
   * - 18
     - ``kw_ingress.sv:377``
     - datapath
     - ``or-to-and``
     - ``random``
     - killed
     - killed
   * - 19
     - ``kw_extract.sv:373``
     - datapath
     - ``and-to-or``
     - ``random``
     - killed
     - killed
   * - 20
     - ``kw_ctx_check.sv:143``
     - datapath
     - ``fill-zero-to-one``
     - ``swap``
     - killed
     - killed
   * - 21
     - ``kw_state.sv:129``
     - datapath
     - ``lt-to-le``
     - ``same_instrument``
     - equivalent
     - equivalent
   * - 22
     - ``kw_extract.sv:295``
     - datapath
     - ``and-to-or``
     - ``random``
     - killed
     - killed
   * - 23
     - ``kw_extract.sv:275``
     - datapath
     - ``bor-to-band``
     - ``random``
     - killed
     - killed
   * - 24
     - ``kw_tree.sv:368``
     - datapath
     - ``add-to-sub``
     - ``random``
     - killed
     - killed
   * - 25
     - ``kw_feature.sv:301``
     - datapath
     - ``bor-to-band``
     - ``lane_alignment``
     - killed
     - killed
   * - 26
     - ``kw_tree.sv:268``
     - datapath
     - ``lt-to-le``
     - ``random``
     - killed
     - killed (own copy)
   * - 27
     - ``kw_ctx_check.sv:213``
     - datapath
     - ``or-to-and``
     - ``swap``
     - killed
     - killed
   * - 28
     - ``kw_ingress.sv:364``
     - datapath
     - ``and-to-or``
     - ``random``
     - killed
     - killed
   * - 29
     - ``kw_feature.sv:293``
     - datapath
     - ``eq-to-ne``
     - ``lane_alignment``
     - killed
     - killed
   * - 31
     - ``kw_state.sv:183``
     - control
     - ``eq-to-ne``
     - ``state_forwarding``
     - killed
     - killed
   * - 32
     - ``kw_extract.sv:157``
     - control
     - ``and-to-or``
     - ``random``
     - not run
     - killed
   * - 33
     - ``kw_ingress.sv:335``
     - datapath
     - ``sub-to-add``
     - ``random``
     - not run
     - killed
   * - 35
     - ``kw_state.sv:504``
     - control
     - ``and-to-or``
     - ``fcs_state``
     - killed
     - killed
   * - 36
     - ``kw_state_pending.sv:142``
     - control
     - ``and-to-or``
     - ``fcs_state``
     - killed
     - killed
   * - 37
     - ``kw_state_pending.sv:276``
     - datapath
     - ``or-to-and``
     - ``fcs_state``
     - killed
     - killed
   * - 38
     - ``kw_state.sv:193``
     - datapath
     - ``drop-not``
     - ``fcs_state``
     - killed
     - killed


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
* If ``rst_n`` is first sampled high at edge R, the internal reset is released at edge R + 1 and
  the readies rise at edge R + 2, so ``s_axis_tready`` is first sampled high at edge R + 3, and
  every port is quiet at edges R to R + 2.
