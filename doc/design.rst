Kawau-GBDT design
=================

Kawau-GBDT is one synchronous pipeline on ``clk``. A 128-bit beat can enter on every cycle and every
unit takes one beat per cycle, so nothing stalls the market-data stream. Only ``m_log`` and the
AXI4-Lite slave are flow-controlled. ``kw_reset_sync`` releases the internal reset synchronously.
The ports and registers are specified in ``interface.rst``.

Units
-----

.. code-block:: text

   s_axis   -> kw_ingress (A) -+
                               +-> kw_arbiter -> kw_msgsplit -> kw_extract -+-> kw_feature -> kw_binner -> kw_node -> kw_tree -> kw_align -> m_dec, m_log
   s_axis_b -> kw_ingress (B) -+    |  ^ buffers                            |      ^ words                               ^
                                    |  kw_ram_1r1w x 2                      +-> kw_instcam -> kw_state ------------------+ (slot: thresholds)
                                    +-- merged frame status --> kw_state, kw_align
   s_axil -> kw_csr <-> kw_ctx -- shadow writes, scan and readback --> extract, state, feature, binner, node, tree
   kw_csr <-> kw_arbiter -- line settings, status and counters

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
     - Storage
   * - ``kw_ingress``
     - one per line: captures beats, parses Ethernet, 802.1Q, IPv4 and UDP, filters, tags frames,
       samples the global configuration at frame start
     - flops
   * - ``kw_arbiter``
     - merges the two lines, sequence windows and verdicts, line buffers, lead, idle timers, merged
       frame tags
     - ``kw_ram_1r1w``: one buffer per line; windows and frame places in flops
   * - ``kw_msgsplit``
     - delineates messages, accepts them, assigns sequence number, parity and context, forms slots
     - flops
   * - ``kw_extract``
     - type lookup, field lanes, key request, outcome events, start markers
     - type tables, two copies
   * - ``kw_instcam``
     - 256 x 64-bit CAM, match, encode, per-message instrument and stale flag
     - 256 x 65 flops
   * - ``kw_state``
     - state words and action thresholds read at key match, update at message end, pending writes
       until the frame ends good, forwarding, state retirement
     - ``kw_ram_1r1w``: state 256 x 512, ``INST_ACT`` 256 x 44 twice; 16 pending rows in flops
   * - ``kw_feature``
     - feature lanes, offset, state word, shift and saturation
     - features, two copies
   * - ``kw_binner``
     - 1,024 comparators and the bin of each present feature
     - pool, two copies
   * - ``kw_node``
     - 2,016 node slots, two banks by message parity
     - nodes, two copies
   * - ``kw_tree``
     - path, leaves, sum, saturation, thresholds
     - leaves and bias, two copies
   * - ``kw_align``
     - records, drops, FCS suppression, retracts, log FIFO
     - 16-entry FIFO
   * - ``kw_ctx``
     - active context, shadow writes, scan, CRC, ARM checks, in-flight counts
     - control only
   * - ``kw_csr``
     - AXI4-Lite slave, global registers, live-table access, counters, interrupt
     - flops

Slots
-----

From ``kw_extract`` on, the datapath works in slots. Each beat produces one slot, and a slot belongs
to at most one message: the message that holds byte 0 of the beat. A message that starts at byte 1
or later of a beat therefore gets its first slot in the next beat, and in that slot its fields from
the first partial beat are gathered together with those of the current beat from a 32-byte window
(previous beat in window bytes 0 to 15, current beat in bytes 16 to 31). An accepted message has at
least 16 bytes, so it always reaches the next beat, and its first slot is the beat that holds its
message byte 15. Acceptance, the sequence number, the parity and the context id are all decided in
that first slot, which is why a message that is not yet accepted cannot hold an old context.

A slot carries up to eight field lanes, four for the deferred partial beat (lanes 0 to 3) and four
for the current beat (lanes 4 to 7), and up to sixteen feature lanes, eight for each. The lane
limits therefore apply per wire beat, and a message scores the same at every alignment.

Stage budget
------------

E0 is the edge at which the beat that holds the trigger's last byte is transferred on ``s_axis``.
The record is loaded into the port register at E9 and transferred at E10. The table gives, for each
edge, what is registered for that beat's slot and which struct carries it.

.. list-table::
   :header-rows: 1

   * - Edge
     - Registered
     - Struct
   * - E0
     - the beat, with no logic in front of the capture flops (``kw_ingress``)
     - ``beat_t``, ``beat_end_t`` (from the capture flops)
   * - E1
     - frame status and the parse results of the next beat (``kw_ingress``); message map and
       acceptance (``kw_msgsplit``); type entry in the slot's context (``kw_extract``)
     - ``frame_t``, ``split_t``
   * - E2
     - slot, lane selects, gathered key, outcome event (``kw_extract``)
     - ``slot_t``, ``lsel_bus_t``, ``keyq_t``
   * - E3
     - field lanes (``kw_extract``); instrument index and stale flag (``kw_instcam``); the state RAM
       samples the index; feature lane allocation (``kw_feature``)
     - ``field_bus_t``, ``slot_t``
   * - E4
     - state words and thresholds with bypass (``kw_state``); field minus offset and feature map
       (``kw_feature``)
     - ``words_t``, ``slot_t``, ``fmap_t``
   * - E5
     - feature values (``kw_feature``); comparator lane selects (``kw_binner``)
     - ``flane_bus_t``, ``slot_t``
   * - E6
     - bins per feature (``kw_binner``)
     - ``fbin_bus_t``, ``slot_t``
   * - E7
     - node bank of the slot's parity (``kw_node``); 32 leaves (``kw_tree``)
     - 
   * - E8
     - carry-save sum and thresholds (``kw_tree``)
     - ``slot_t``
   * - E9
     - record in the port register (``kw_align``)
     - ``kw_record_t``

``kw_extract`` gathers the key from the window in the cycle before E2 and registers it zero-filled
above its length in ``keyq_t``. ``kw_instcam`` then has the whole cycle from E2 for the compare with
256 entries, the lowest-index encoder and the state RAM address. This is the bitmapped CAM of
section 3.3 (Main contributions) of chapter 3 (Case study 2, reconfigurable computing in data
mining) in the reading report High-Performance Processor Architecture, Reconfigurable Computing
Topic, whose titles are translated here from the Chinese. Every entry compares the key at once, and
the match vector is encoded into the instrument index.

Four paths cross a unit boundary without a register, and each is deliberate. ``kw_instcam``'s
encoder drives the state RAM read address (``camrd_t``). ``kw_node``'s bank next state drives
``kw_tree``'s path logic (``dirs_t``). ``kw_tree``'s final add and threshold compare drive
``kw_align``'s port register (``score_t``). In the front end, ``kw_ingress`` decodes the payload end
of a beat (``beat_end_t``) from its capture flops for ``kw_msgsplit``. ``syn/kw.sdc`` gives each of
them a share of the period. Every other unit output is registered. The fields of ``beat_t`` leave
registers through at most the gate with the beat's valid, and the current beat in ``split_t`` is
the capture flops of ``kw_ingress`` passed through ``kw_msgsplit`` without logic.

``kw_ingress``, ``kw_msgsplit`` and ``kw_extract`` share the cycles from E0 to E3 and agree among
themselves on ``beat_t``, ``beat_end_t`` and ``split_t``. Their outputs from E2 on are the contract
for the rest. Inside the front end, ``beat_t`` describes a beat in its capture cycle. ``kw_ingress``
decides the payload start, its position and the verdict of a beat one beat ahead and registers
them, so only the payload end is decoded from the capture flops in the beat's own cycle. In the
beat that holds the UDP length, the end is found from the length's low five bits and a zero test
of the others, because only an end below 32 can fall in that beat. ``kw_msgsplit`` delineates the
beat and registers the message map at E1. ``split_t`` carries the window and the first-slot start
of the same beat in its capture cycle, for the type lookup in ``kw_extract``, and the message map
one cycle later.

The type lookup reads the copy of the slot's context. That is the active context (``ctxs_t``) at a
message's first slot, where ``kw_msgsplit`` samples it in the same cycle, and the message's own
context (``split_t.context_id``) in its later slots. ``kw_extract_table`` matches the type byte in
both copies, takes the lowest match of that copy, selects the copy of every type early in the
cycle and the type last, and registers one entry at E1. The lane selects from E1 to E2 therefore
start from registers with no context multiplexer in front of them.

The front end is timed both unit by unit and as one block. ``make synth-unit UNIT=kw_front``
synthesizes its units together (both ``kw_ingress``, ``kw_arbiter``, ``kw_msgsplit`` and
``kw_extract``), as ``kw_top`` connects them, so the paths through
``beat_t``, ``beat_end_t`` and ``split_t`` are timed whole. The table gives the worst setup slack
of each front-end stage (slow corner, 2.78 ns, before placement).

.. list-table::
   :header-rows: 1

   * - Unit
     - Stage
     - Worst slack
   * - ``kw_ingress``
     - capture flops to the ``beat_end_o`` budget (1,400 ps)
     - 510.2 ps
   * - ``kw_arbiter``
     - ``beat_end_a_i`` and ``beat_end_b_i`` (arriving at 1,400 ps) to the ``beat_end_o`` budget
       (980 ps left)
     - 129.2 ps
   * - ``kw_msgsplit``
     - ``beat_end_i`` (arriving at 1,800 ps) to the E1 message map
     - 209.4 ps
   * - ``kw_extract``
     - E0 window to the E1 type entry
     - 775.8 ps
   * - ``kw_extract``
     - E1 to the E2 slot, key, lane selects and field overflow count
     - 682.7 ps
   * - ``kw_front``
     - every path of the front-end units
     - 306.0 ps

In ``kw_front`` the worst path runs from the line settings of ``kw_csr`` (``arbiter_config``, an
input of ``kw_front``) into the line logic of ``kw_arbiter``. The E1 registers of ``kw_msgsplit``, at
the end of the chain from the capture flops through the line select and the payload end, have
311.1 ps, and the ``kw_extract`` type entry has 308.3 ps.

Slot fields
-----------

``slot_t`` enters at E2 and is registered once by every unit on its way to ``kw_align``:
``kw_extract`` (E2), ``kw_instcam`` (E3), ``kw_state`` (E4), ``kw_feature`` (E5), ``kw_binner`` (E6),
``kw_tree`` (E7 and E8). A unit reads the fields it needs and fills its own.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - Set by
   * - ``valid``
     - the slot belongs to an accepted message
     - ``kw_extract``
   * - ``first``
     - start marker: the message's first slot
     - ``kw_extract``
   * - ``last``
     - the message's last present byte is in this slot's beat
     - ``kw_extract``
   * - ``outcome``, ``trigger``
     - the message's outcome event is in this slot; it is the trigger (1) or the end without one (0)
     - ``kw_extract``
   * - ``message_sequence``, ``context_id``, ``parity``, ``tag``, ``swap``, ``no_model``
     - assigned at acceptance; ``parity`` is the sequence number's bit 0
     - ``kw_msgsplit``
   * - ``unknown_type``, ``type_index``
     - type lookup result
     - ``kw_extract``
   * - ``key_seen``, ``hit``, ``instrument``, ``stale``
     - the message's CAM result so far, held across its slots; ``stale`` is set by any commit to
       ``instrument`` after the match
     - ``kw_instcam``, ``kw_state`` keeps ``stale`` current
   * - ``buy_threshold``, ``sell_threshold``
     - ``INST_ACT`` of the instrument, read with the state words at the match and held
     - ``kw_state``

A message has exactly one slot with ``outcome`` set and exactly one with ``last`` set, and the
outcome slot is never after the last slot. Slots of one message are consecutive, but a message can
have slots without a valid bit between them when no byte of it reaches byte 0 of a beat, which never
happens for an accepted message after its first slot.

``frame_t`` carries the frame status of the merged stream from ``kw_arbiter`` to ``kw_state`` and
``kw_align``, and its ``tag`` is valid on every beat with ``start`` or ``finish`` set.

Lanes
-----

``lsel_bus_t`` at E2 names, for each field lane, the descriptor it carries, whether it feeds
features (ends at or before the trigger's end) and whether it ends at or after the key's end. The
field values follow in ``field_bus_t`` at E3 as 65-bit signed numbers. ``kw_feature`` allocates
feature lanes from the E2 selects, so the allocation is registered at E3 together with the values.
``fmap_t`` at E4 tells, for each feature, whether it is present in the slot and in which of the
sixteen feature lanes. ``kw_binner`` uses it to register each comparator's lane select at E5. Bins
leave ``kw_binner`` per feature (``fbin_bus_t``), so ``kw_node`` selects with a static feature index.

Comparator pool
---------------

Each comparator of ``kw_binner`` holds its pool entry in both copies. At E4 it takes the map entry
of its own feature from the copy named by the slot and registers at E5 whether the feature is
present and which lane carries it. From E5 to E6 it selects that lane's value and compares it with
its threshold. A comparator at or below the value ends its run when the next comparator is above
the value or reads another lane, and it then offers its rank plus one as the bin of its lane. A
lane carries one feature, and the ARM checks allow one ascending run per feature, so a lane has at
most one such boundary. The bins of the sixteen lanes are therefore gathered by a balanced OR tree
over the pool, and each feature takes the bin of its lane at E6, or 0 when no threshold is at or
below its value.

Each comparator group of 32 entries (`Register copies`_) registers its own copy of the shadow write
and of the readback request. A write reaches its pool entry two edges after ``shw_t``. A request
selects the addressed group of four words inside each group's rows, and every group registers an
answer that is zero unless the request is its own. The answers are ORed into ``readback_o`` three
cycles after the request.

Register copies
---------------

A few signals reach every tree, every comparator or every CAM entry. Each unit is laid out at a
layout build with one tree, 32 comparators and 64 instruments, so such a signal is sent as one
register copy per tree, per group of ``comparator_group`` comparators or per group of
``instrument_group`` CAM entries. Each copy then drives the loads of one tree or group, which is
what the single register drives in the layout. The copies are registered at the same edge as the
single register was, so the stage budget is unchanged. Every register copy is marked
``(* keep *)``, because synthesis would otherwise merge the copies back into one register.

.. list-table::
   :header-rows: 1

   * - Signal
     - Copies
     - Registered in
     - Read by
   * - feature map and its slot's context, E4 (``fmap_copies_t``, ``context_copies_t``)
     - one per comparator group
     - ``kw_feature``
     - the lane selects of the group's comparators in ``kw_binner``
   * - feature lanes and their slot's context, E5 (``flane_copies_t``, ``context_copies_t``)
     - one per comparator group
     - ``kw_feature``
     - the comparators of the group
   * - bins of every feature, E6 (``fbin_copies_t``)
     - one per tree
     - ``kw_binner``
     - the node slots of the tree in ``kw_node``
   * - valid, first, parity and context of the slot, E6 (``tslot_bus_t``)
     - one per tree
     - ``kw_binner``
     - the banks and node copies of the tree in ``kw_node``, and its leaf copies in ``kw_tree``
   * - key request, E2 (``keyq_copies_t``)
     - one per CAM entry group
     - ``kw_extract``
     - the compares of the group in ``kw_instcam``
   * - CAM commit (``commit_copies_t``)
     - one per CAM entry group
     - ``kw_csr``
     - the entries of the group; copy 0 also feeds the stale check
   * - shadow write and readback request
     - one per tree or comparator group
     - ``kw_binner``, ``kw_node``, ``kw_tree``
     - the configuration registers and the readback selects of the tree or group
   * - ``INST_CAM`` readback query
     - one per CAM entry group
     - ``kw_instcam``
     - the key readback of the group

The receiving unit asserts that the copies agree. The register that feeds the copies drives one
flop per copy, 32 at the shipped size, and the loads that grow with the number of features, types,
descriptors or lanes, which the reduced layout build also shrinks, are not copied. The fan-out
report (see the implementation guide) lists both.

Contexts
--------

Every model store has two copies indexed by context id, and each stage reads the copy named by the
slot it is working on. The two copies are the multi-context reconfiguration of section 1.2.3
(Classification by reconfiguration method) of chapter 1 (Overview of reconfigurable computing) in
the same reading report. The context id that travels with every slot, and the swap token on the
first message of the new context, follow the pipeline reconfiguration of that section, in which the
configuration moves down the pipeline stage by stage ahead of the data that uses it. Both copies
are already loaded here, so only the context select travels, and each stage switches when the first
slot of the new context reaches it.

The shadow write bus (``shw_t``) carries an image word address, the copy and the data. The readback
bus (``rbq_t``) asks for four aligned words of one copy, and every contexted unit answers on its own
``rbd_t`` three cycles later (``ReadbackLatency``) with its words, or zero for addresses it does
not own. ``kw_binner``, ``kw_node`` and ``kw_tree`` read through their register copies and take the
request as it leaves ``kw_ctx``. ``kw_extract``, ``kw_state`` and ``kw_feature`` answer in one cycle
and get the request two cycles later (``readback_late_o``), so the six answers arrive together. Word address + j
of the request is returned in bits 32j+31:32j of ``rbd_t``, and address bits 1 and 0 of ``rbq_t``
are ignored. ``kw_ctx`` ORs the answers. Model flops are not reset. Control state is.

``kw_msgsplit`` samples ``ctxs_t`` when it accepts a message and reports every acceptance to
``kw_ctx`` (``acc_t``). ``acc_t.next_sequence`` is valid in every cycle and holds the sequence number
the next accepted message will get, counting an acceptance reported in the same cycle. ``kw_ctx``
samples it one cycle after the flip.

A message retires twice, once for its outcome and once for its state. ``kw_align`` reports every
slot with ``last`` set (``ret_t`` on ``retire_i``) when the outcome has been resolved. ``kw_state``
reports every message when it leaves the pending buffer (``ret_t`` on ``state_retire_i``), which is
when its update is written or discarded. A message without an update (a drop, a CAM miss or a stale
message) also takes an entry and leaves with it, so it retires once its frame has ended and
the entries ahead of it have left. Either report can come first. ``kw_ctx`` keeps two counts per
context, acceptances minus outcome retirements and acceptances minus state retirements, and reports
``SWAPPED`` when both counts of the old context are zero after the flip, allowing for the
acceptances still in its input register.

The state retirement bounds the drain. Let the last beat of the last frame that holds an old message
be transferred at edge f. ``kw_state`` takes the frame end at f + 2, and the frame's entries leave
one per edge from f + 3, the last of at most eight at f + 10, because the entries of earlier frames
have left by then. Each report is registered at the edge its entry leaves, so the count reaches zero
at f + 11 and ``SWAPPED`` is set at f + 12, inside the 16 cycles that the specification allows. The
outcome count gives no later figure.

The scan and the swap
~~~~~~~~~~~~~~~~~~~~~

An ARM moves ``kw_ctx`` from ``IDLE`` to ``SCANNING``. It requests the shadow copy on the readback
bus, four words per cycle in address order, 1,536 requests in all, and the answers return as scan
beats four cycles later. ``kw_ctx_crc`` folds each 128-bit beat into the remainder in one cycle. The
fold is linear, so it is written as a constant 32 x 160 matrix that a function derives at
elaboration from the bit-serial definition. Every remainder bit is then one balanced XOR tree, and an
assertion compares the matrix with the serial fold on every beat. ``kw_ctx_check`` walks the same
beats. For the pool it carries the previous entry (valid, feature, rank, threshold) and one seen bit
per feature across beats and checks the four entries of a beat as a chain. For the types it keeps
the current type's key and trigger ends and judges the type after its last descriptor word. The
verdict is ready in the cycle after the last beat, and a pass flips ``ACTIVE`` at the next edge.

Register access
---------------

``kw_axil_slave`` holds one write address, one write data and one read address, each with its own
ready, and hands one access at a time to ``kw_csr`` as ``regq_t``. It starts a write only when the
previous write response has been taken, a read only when the previous read response has been taken,
and a write first when both could start. A write with a partial ``wstrb`` is answered with SLVERR in
the slave and never reaches the registers. ``kw_csr`` answers local registers in the next cycle and
forwards the context registers and the shadow window to ``kw_ctx``, ``INST_CAM`` reads to
``kw_instcam`` and ``INST_ACT`` reads to ``kw_state``, waiting for their ``regd_t``, ``camd_t`` or
``actd_t``. Only one access is open at a time, so there is no ordering to keep between the units.
``kw_ctx`` answers a shadow read five cycles after its request, and ``kw_instcam`` an ``INST_CAM``
read three cycles after its query, through a registered copy of the query and an answer register in
each group of 64 entries. A shadow write reaches every unit's register within two edges of
``shw_t``. ``kw_ctx`` answers a shadow write in the cycle in which it drives ``shw_t`` and takes its
next request no earlier than the following cycle, so no readback request comes within two cycles of
a shadow write, and ``kw_ctx`` asserts this. Through ``kw_csr`` and ``kw_axil_slave`` the gap is at
least five cycles. ``kw_csr`` waits for the answer of ``kw_ctx`` without a time limit.

The 49 counters are 64-bit registers that add the event counts of their cycle. A ``LO`` read
returns the low half as it stood before that cycle's increment and copies the high half into the one
shared snapshot that every ``HI`` read returns.

Reset
-----

``kw_reset_sync`` asserts the internal reset asynchronously and releases it after two flops. Every
unit resets its control state with it. Configuration, the model copies, ``INST_ACT``, the CAM keys
and the datapath registers that only carry values are not reset, and every valid bit that guards
them is. The write ports of the stores that a reset keeps follow the same rule: the ``INST_ACT``
write of ``kw_csr`` and the shadow write bus of ``kw_ctx`` reset only their valid bits. A reset
that also cleared the index, copy, address or data could reach a RAM tile or a configuration
register within the setup window of a write edge and store a partly cleared write into another
entry. Assertions at the end of both units check that a reset leaves these fields as they were.
The port readies are registers that reset low and go high at the first edge after the
release, so no port can take a transfer while the reset is asserted or in the edge that releases
it. ``kw_top`` asserts this for every port.

Live tables
-----------

A commit (``commit_t``) goes to ``kw_instcam``, which holds the keys, as one register copy per group
of 64 entries written at the same edge, and to ``kw_state``, which holds
the per-instrument valid bits that make a cleared instrument read as zero. A lookup at an edge sees neither that edge's commit nor that edge's
``INST_ACT`` write. ``kw_instcam`` sets ``stale`` when a commit to the matched index arrives at the
edge of the match or later, and ``kw_state`` adds the commit of the cycle in which the slot sits in
its input register, so ``slot_t.stale`` at E4 covers every commit up to that edge. A message's update
is decided at E4 of its last slot and is discarded when ``stale`` is set there. A stale flag cannot
be cleared by a second commit, so two commits during one message still discard its update.

Pending writes
--------------

``kw_state`` computes the new words in the cycle after E4 of the message's last slot and, at the
next edge, puts them into ``kw_state_pending``, a ring of 16 entries in flops. Every message takes
an entry at its end, with or without an update, carrying its frame tag, context id, instrument and
the new row. The state RAM is written only from the oldest entry, once that entry's frame has ended.

``frame_t`` is the same frame status stream that ``kw_align`` receives. The buffer keeps an end
status per tag (open, ended good, ended errored), cleared by ``start`` and set by ``finish``. An
entry copies the status of its tag when it enters, including a ``finish`` of the same cycle, because
the frame's last beat often arrives before its last update is formed. A later ``finish`` of its tag
sets the entry's own flags. The oldest entry leaves as soon as its flags show an end. It writes its
row into the RAM when it has an update, its frame ended good and it is not stale, and it is dropped
otherwise. Either way it is reported to ``kw_ctx`` as a state retirement. At most one entry leaves
per cycle, so the RAM gets at most one write per cycle, in message order.

A frame holds at most eight messages, and the entries of a frame can only wait together with those
of the next frame, so 16 entries never fill in traffic from ``kw_ingress``. The unit testbench holds a
frame's end back on purpose to fill the buffer and to push into it in the cycle in which the oldest
entry leaves, which is allowed. A push into a full buffer without a leaving entry is an assertion
failure.

.. list-table:: Events at one edge of ``kw_state``, in the order they take effect
   :header-rows: 1

   * - Order
     - Event
     - Effect
   * - 1
     - ``finish`` of a frame
     - its waiting updates take effect, or are dropped when ``fcs_error`` is set
   * - 2
     - commit to instrument i
     - a message looked up but not yet at the edge after its last slot loses its update
   * - 3
     - end of a message's last slot
     - its update is formed. It takes effect at once if its frame ended good, is dropped if the
       frame ended errored, and waits otherwise
   * - 4
     - lookup of instrument i
     - reads the newest waiting update of i, or the words in effect
   * - 5
     - commit to instrument i
     - every waiting update of i is discarded. A commit with ``CLEAR_STATE`` also zeroes i and
       discards the updates of i that have taken effect but not yet reached the RAM

A commit without ``CLEAR_STATE`` never touches an update whose frame has ended good, so the
update stands as the specification requires once the frame's last beat has made it take effect.
The buffer takes each commit one cycle after ``kw_state`` does (``commit_q``). A read sampled at an
edge therefore still forwards the entries that the commit of that edge discards, just as it still
reads the row and valid bit that a clear of that edge changes, which gives step 5 after step 4. A
clear of instrument i also blocks a write of i in the cycle in which the buffer takes it, because
the valid bit of i is already cleared and the write would bring the old words back.

Forwarding
~~~~~~~~~~

A read takes the first of these that matches its index:

#. the update being formed (the message whose last slot was in the previous cycle), unless its
   frame is known to have ended errored;
#. the newest entry of the buffer with an update that is neither stale nor of an errored frame;
#. the row written at the read's own edge, which the RAM returns old;
#. the RAM row when the instrument's valid bit is set, zero otherwise.

Entries that have ended good stay forwardable until they leave, and the written row covers the one
cycle after that. A key can therefore be matched in the cycle right after the previous message's
last slot, and messages of a frame that is still open see the frame's earlier updates.

The compare and select fit the E3 to E4 cycle beside the existing update adder. ``read_index_q``,
the entry indices and every entry flag are registers, so each entry's match is an 8-bit compare
and four flags. The entries below the tail pointer are younger than those at or above it, because
the ring wraps there. The match vector is split in these two halves, the highest set bit of each is
found by a 16-bit prefix OR, and the younger half wins when it has a match. The one-hot pick then
selects the 512-bit row with an AND-OR tree of four levels. None of this waits for the adder of the
update being formed, which stays the longest path into the E4 words register, as before.

The testbench reads ``u_state_ram.memory`` and ``entry_valid_q`` at the end of a test. Word w of
instrument i is bits 64w + 63 to 64w of ``memory[i]``, and the row counts only while
``entry_valid_q[i]`` is set. Updates that are still waiting are not in the RAM, so the testbench
lets the buffer drain first, which takes at most 20 cycles after the last frame end.

Scoring
-------

``kw_node`` keeps each node's feature, rank and default direction as registers, two copies. In the
cycle before E7 every node takes its copy by the slot's context id, selects the bin and presence
bit of its feature with one 32:1 mux and compares the bin with its rank. The result, the default
direction or the held direction goes to the bank of the slot's parity and, without a register, to
``kw_tree``. Each tree takes the slot fields and bins from its own register copy. A shadow write
is decoded into one enable per tree and copy, and each tree registers its enables, the node index
and the entry, then writes the entry at the next edge. A readback request is decoded into one hit
per tree, and each tree registers its hit, the copy and the group, selects the group of four entries
and registers an answer that is zero unless it was hit. The tree answers are ORed into
``readback_o``. ``kw_tree`` keeps its leaves the same way, with one register copy per tree of the
shadow write and the readback request, and the context select of each tree's leaves comes from the
tree's copy of the slot.

``kw_tree`` walks each tree as a mux tree of 63 2:1 muxes. The 64 leaves of the slot's context sit
at the bottom and each node's direction selects between its two children, so the directions reach
the E7 leaf registers through six mux levels. From E7 to E8 a carry-save tree of eight full-adder
levels reduces the 32 leaves and the bias to two rows, and the two action thresholds are folded in
with one more level each, giving three carry-save pairs at E8: the score, the score minus buy and
the score minus sell minus one. From E8 the three pairs are added side by side. The score saturates
to 22 bits, and the two signs give the buy and sell flags. Saturation never changes a compare with a
threshold, except when buy is the minimum score or sell is the maximum score, and both cases are
registered at E8. ``kw_align`` has 900 ps of the cycle for the action, the record mux and the port
register.

The table gives the worst setup slack of each stage from ``make synth-unit`` (slow corner, 2.78 ns,
before placement) on this RTL.

.. list-table::
   :header-rows: 1

   * - Unit and build
     - Stage
     - Worst slack
   * - ``kw_node``, shipped
     - E6 to the ``dirs_o`` budget (1,780 ps)
     - 538.5 ps
   * - ``kw_tree``, shipped
     - ``dirs_i`` (1,000 ps) to the E7 leaf registers
     - 468.0 ps
   * - ``kw_tree``, shipped
     - E7 to E8 carry-save pairs
     - 1,768.5 ps
   * - ``kw_tree``, shipped
     - E8 to the ``score_o`` budget (900 ps left)
     - 983.5 ps
   * - ``kw_align``, shipped
     - ``score_i`` to the E9 port register
     - 719.8 ps

``syn/kw.sdc`` gives the producer of ``dirs_t`` 1,780 ps from the clock edge, which includes the
registered port delay of ``slot_i``, and the consumer 1,000 ps. An even split of the period was
missed by 36.9 ps in the layout of ``kw_node`` at the reduced layout build after clock tree
synthesis, on the path from the context id of ``slot_i`` through its fanout, the configuration
select and the bin select to ``dirs_o``. The routed ``kw_tree`` needed about 650 ps of its 1,340 ps
at that split. The figures in the table come from synthesis with the current split. The
context id now comes from one register copy per tree, which drives the three selects of that tree's
node copies, banks and leaves.

Line arbiter
------------

``kw_arbiter`` merges the two lines into the one stream that ``kw_msgsplit``, ``kw_extract``,
``kw_state`` and ``kw_align`` see, and it is the only unit that knows there are two lines. Each
line has its own ``kw_ingress`` (``u_ingress_a``, ``u_ingress_b``), which captures, parses and
filters as before and also reports the first beat of every frame (``beat_t.first``) and the filter
entry that matched (``beat_t.channel``). Both instances read the one filter table. ``kw_arbiter``
takes each line's ``beat_t``, ``beat_end_t``, ``frame_t`` and sampled global configuration and
gives one merged set of the same structs to the units behind it, so those units work as on one
line. With one line enabled from reset, the merged structs equal that line's structs bit for bit.

Merge
~~~~~

The merged beat in its E0 cycle comes from a select between the capture outputs of the two lines
and the read registers of the two line buffers. The select is decoded from arbiter registers (the
frame that holds the stream, the lead, the frame being played) and the capture flags of both lines,
so it adds one multiplexer level inside E0 to E1 and no stage. The payload end (``beat_end_t``)
passes through the same select within its share of the period.

A beat captured at edge t is written into its line's buffer at t + 1 and can be read in the cycle
after, so a played beat enters the merged stream at t + 2 at the earliest, which is P. A play that
starts at edge e is decided in the cycle before e from a registered flag that says the stream is
free, so the previous frame's last merged beat is at e - 2 or earlier, which is G. Because the play
is decided a cycle ahead, it takes the stream before a port frame that starts at the same edge. A
first beat of the leading line at that edge can still preempt the play, unless it is the play of a
frame preempted before. The preempted play had no merged beat, so it is not counted as cut and
keeps waiting. Each line offers its oldest frame that can still be played, and the line that leads
in the deciding cycle goes first, so the choice needs no search across lines.

Each frame place keeps a preempted bit, set when its frame leaves the stream by preemption, whether
or not a beat of it had entered. The player registers the bit of the frame that it starts, so the
merge reads it from a register beside the holder flags, and a play of a frame that was preempted
before cannot be preempted again. The first beat of the leading line then waits.

The leading line should wait only behind a copy whose twin has not been accepted. A place with the
preempted bit is therefore offered for a play only once its number bit is set, at the capture of
its sequence beat at the port. The place is checked against the window from the same cycle, and
the check takes a copy whose twin was accepted out of the choice and drops it, so such a copy is
dropped instead of played. A preempted frame that never gets a number is never offered
and is released when its port shows that it has none. Passing over such a place never plays a
later frame of its line first, because the next frame of a line starts only after the last beat of
the one before it, and by then the earlier frame has its number or is being released. The
condition is one more input, from two place flops, to the playable test in front of the
oldest-frame choice.

A one-beat frame (a runt) is never written into a buffer and never preempts, so the preempt term
takes only a first beat that is not also a last beat. A runt passes through when the stream is
free and no frame of its line waits, and it is dropped otherwise, so a holder that it meets keeps
the stream.

A frame takes the two-line rules when both lines are enabled at its first beat, when a frame under
the two-line rules holds the stream or waits in either buffer, or when a frame of the other line
holds the stream. Any other frame passes straight through as on one line and is never preempted,
so a frame that may already have accepted messages is never cut in half.

A frame that leaves the stream early simply stops. ``kw_msgsplit`` starts a new frame at every
merged ``first``, whether or not the previous frame ended with ``last``. A cut or preempted frame
has accepted nothing, because no message can be accepted before its verdict. The merged ``frame_t``
shows a frame under the single-line rules as ``kw_ingress`` shows it, with the merged tag. Under the
two-line rules it shows only frames judged new: ``start`` at the verdict edge and ``finish`` one edge
after the last merged beat, with the FCS flag. A frame that is cut, preempted or never judged never
appears in it, so ``kw_state`` and ``kw_align`` see one start and one finish per accepted frame and
never two frames in one cycle. The merged frame tag is a counter that steps at every merged first
beat, cut frames included, and is encoded as ``kw_ingress`` encodes its own tag, so ``kw_align``
retracts and ``kw_state`` commits by merged frame.

A frame under the two-line rules ends in the stream after its 96th merged beat. The arbiter knows
this at that beat, because a 96th beat without ``last`` means that the frame goes on. It marks the
beat ``last`` and, while the payload is still open, ``finish`` at the full beat, so ``kw_msgsplit``
closes the frame as it closes a frame that ends at its port. If it was judged new, its finish
carries the FCS flag, so its state updates are discarded and its mark is cleared. The line keeps
following the frame at its port to its last beat, which releases a frame that passed through
without a verdict.

A play is chosen one cycle before its first beat enters, because the buffer read is registered.
When the frame's 97th beat arrives at its port in the cycle of that first beat, the play is dropped
in that cycle and the first beat does not enter. The stream is then free for a first beat at
either port, and the next play is chosen in that cycle, so it starts one edge later, as the
specification gives for a first candidate that reaches its 97th beat.

Sequence numbers and windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each line extracts the sequence field from its beats at the port, with the setting sampled at the
frame's first beat, and keeps the number, the channel and the lead note of the frame. A played frame
takes them from its frame place, so the number is ready when the sequence beat enters the merged
stream. The window of the frame's channel is compared in the cycle after, and the verdict and the
window update are registered at the verdict edge. ``beat_t.verdict`` of the merged stream is the
line's filter verdict with the window verdict folded in, so ``kw_msgsplit`` sees a duplicate or
stale datagram as a rejected one. When the number ends in the payload's first beat, the sequence
beat already carries the verdict, and otherwise the beat after it does, which is in time for the
first message. The early verdict comes from compares registered in the cycle before, and the
merged beat takes a duplicate or stale verdict from those registers through a separate net, so
that its timing path does not run from the beat at the port through the compares.

The 16 windows are flops: a seeded bit, a 32-bit newest number and 64 marks each. The marks form a
circular bitmap indexed by the number modulo 64. A new number clears the marks it passes over, and
the lost count is the number of clear marks among them, from a balanced adder tree, plus the
distance beyond 64. An FCS error on a frame judged new clears the mark of its number, which the
frame place keeps until its last beat.

A waiting copy whose twin has already been accepted must not be played, or the line that does not
lead would replay every datagram up to its verdict and fill its buffer at the line rate. Each line
therefore compares the number of its waiting copies with the window of their channel once their
sequence beat has arrived, and drops a copy that is marked received or older than the window,
counted as a duplicate or stale copy. The check only reads the window. It waits until no copy judged
new with the same number holds the stream, so that the mark clearing of an errored twin is seen
first, and its drop goes ahead of a play decided in the same cycle. A holder that is preempted
waits from that edge, so it is checked in the cycle of its preemption too. Its errored last beat
at the port in that cycle shows only at the next edge, so that drop is counted. A frame that is
dropped at the next edge still counts as waiting for the pass-through of a first beat of its
line, so the line's frames keep their order. The drops of one line in one cycle are added up and
``cnt_arbiter_t`` carries the count, so each is counted in its own cycle.

The lead register of each line holds the channel and number of its latest sequence beat at the
port, and two flags for how that frame ended at the port. A good last beat at edge f moves the lead
at f + 2 when the frame's number was newer at its sequence beat and the other line's register at
f + 1 holds a different channel or number. Claims of both lines at one edge leave the lead where it
is. The lead also moves when both registers hold one channel and number, the leading line's frame
ended errored and the other line's ended good. Without this, a line that corrupts every copy keeps
the lead, its copies are played before the good ones, and every datagram crosses the stream twice.

That second move comes too late when the leading line starts its next frame before the good twin has
ended. The twin is then played in the gap and preempted by that frame, and the corrupting line keeps
the lead for the frames after it. Each line therefore also keeps the channel and number of its
latest errored copy, loaded from the lead register when a numbered frame ends errored at the port.
The errored copy is compared with every frame place of the other line that is held, has its number
and is not known to have ended errored, with the frame end of the current cycle folded in. A hit
takes the lead from that line, and it blocks both earlier moves towards it, so the lead cannot come
back while the twin is held. When both lines hit, the lead stays. The compare is four 36-bit
equalities per line on registers, ahead of the lead flop.

Buffers
~~~~~~~

Each line writes every frame that it takes under the two-line rules into its buffer as it arrives.
A frame under the single-line rules is not written and takes no space. The buffer is a
``kw_ram_1r1w`` of ``line_buffer_beats`` entries, each holding one beat with the fields of
``beat_t`` and ``beat_end_t`` that a played beat needs. The ``line_buffer_frames`` frame places are
flops that hold each frame's first address, beat count, timestamp, sampled framing, number, channel
and status. A place is given back when its frame is released, in any order, while the beats stay a
ring that runs from the first beat of the oldest held frame to the write pointer.

An age matrix orders the places by arrival. Each place has one bit per other place that says
whether that place was allocated before it, and an allocation sets the row of the new place and
clears its column. The oldest held place, whose first address starts the used beats, and the oldest
frame that can be played are both found with one AND-OR level per place over the matrix, so the
order needs neither pointers nor a search from a head.

A frame is admitted at its first beat only if 96 beats and a place are free, so a frame of up to
1,536 bytes always fits. The admission flag and the place that the next first beat takes are
registered at the previous edge from the places as they stood then, with the beat written and the
place taken in that cycle counted in. Without them, a first beat that follows another frame's last
beat at the next edge would see one beat too many free, and the 96th beat of a long frame could
overwrite the first beat of the oldest held frame. The write and the allocation only select between
two compares made on registered state, so they add one multiplexer in front of the flag. Because
the room is computed from the registered places, a release reaches only the held bit of its place
in its cycle, and a place released at an edge is offered to a first beat two edges later.
Assertions check that a place is allocated only when free, that the age order of the held places is
strict and agrees with their first addresses, that a released place is free for the room answer at
the next edge and that no write lands on a beat of the oldest held frame.

A waiting frame that is released at the next edge is passed over when a play is chosen: a frame
that is known to be errored, already received or without a channel, one of a disabled line, and
one whose 97th beat arrives in the cycle. A play started from it would read its place after the
place was given back, and a later frame could then be written into the beats that the play reads.

A frame that passes through is never read from the buffer, so its space is released at its verdict.
A played frame is released at the edge after its last merged beat, because its beats are read from
the RAM until then. The release edges of dropped frames are listed in the interface specification
(Second line, Buffers).

Line health and registers
~~~~~~~~~~~~~~~~~~~~~~~~~

Each enabled line has an idle counter of the cycles since its latest first beat. It counts whatever
``IDLE_LIMIT`` holds and stops at its largest value instead of wrapping, so a limit written after a
long quiet time is compared with the true idle time and sets the down bit at the next edge. When the
counter reaches a limit other than zero the line's down bit is set, and its rising edge is the
interrupt event that ``kw_csr`` latches in ``IRQ_STATUS``. Only a first beat or a disabled line
clears the bit. A disabled line's counter is held at zero and its down bit is clear.

``kw_csr`` drives the enables, the sequence field, the idle limit, a one-cycle resync pulse per
channel and a clear pulse for ``LONGEST_WAIT`` in ``acfg_t``. ``kw_arbiter`` reports counter events
per line and per cycle in ``cnt_arbiter_t``, with counts of the duplicate and stale copies of each
line, and the lost numbers of the one verdict of a cycle with its channel. ``arb_status_t`` carries
the down bits, the lead, the seeded bits, the newest numbers and the longest wait. ``kw_arbiter``
also tells ``kw_csr`` which lines' frame ends belong to frames it took, so the ``RX_*`` counters
leave out the frames of a disabled line.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Implementation
   * - State
     - 256 x 512 bits
     - ``kw_ram_1r1w``, 16 tiles of fakeregfile 128 x 64
   * - ``INST_ACT``
     - 256 x 44 bits
     - ``kw_ram_1r1w``, 2 tiles for lookups and 2 tiles that serve register reads
   * - Line buffers
     - 2 x 256 beats
     - ``kw_ram_1r1w``, one per line
   * - Sequence windows
     - 16 x 97 bits
     - flops
   * - Everything else
     - 
     - flops, written as per-entry registers

Front-end stores are decoded with ``kw_decode``, a one-hot decoder that resolves one index bit per
level, and read with ``kw_mux``, a balanced tree of 2:1 multiplexers. Counts of set bits use
``kw_count_ones``, a balanced adder tree. Per-entry logic sits in generate scopes, so the stores
grow linearly with their entries. Two parts grow faster by design: ``kw_extract`` compares the end
offsets of every pair of descriptors to order the lanes, and ``kw_feature`` ranks features with a
parallel prefix of log2(features) levels.

``kw_ram_1r1w`` has parameters ``DEPTH`` and ``WIDTH``, a read port (``read_enable_i``,
``read_address_i``, and ``read_data_o`` one cycle later, held while the enable is low) and a write
port (``write_enable_i``, ``write_address_i``, ``write_data_i``). With ``KW_RAM_MACRO`` defined it is
built from fakeregfile_128x64 tiles. Synthesis reads the macro as a black box and leaves out
``rtl/kw_fakeregfile_128x64_model.sv``, the simulation model of the tile.
