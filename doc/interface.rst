Kawau-GBDT interface specification
==================================

Kawau-GBDT receives Ethernet frames from a 25GbE MAC, splits the UDP datagrams they carry into
messages, scores each message with a gradient-boosted ensemble of 32 trees and issues one record per
message to the order-entry logic, exactly L = 10 cycles after the beat that completes the message's
trigger field. This page specifies everything you can observe at the ports and registers. It is
the reference for the transaction-level model and the tests. Sizes are those of the shipped build
(``KW_CFG`` in ``kw_pkg``).

Clock and reset
---------------

The block has one clock, ``clk`` (360 MHz), and one reset, ``rst_n``, which is asynchronous and
active low. The internal reset is asserted as soon as ``rst_n`` falls and is released at the second
rising edge of ``clk`` at which ``rst_n`` is high. There is no other clock domain, so a reset always
resets the whole block.

While the internal reset is asserted, no port accepts or presents a transfer: ``s_axis_tready``,
``s_axis_b_tready``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``,
``s_axil_rvalid``, ``m_dec_valid``, ``m_log_tvalid`` and ``irq`` are all low. ``s_axis_tready``,
``s_axis_b_tready``, ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` rise together at
the next edge, the third at which ``rst_n`` is high, so the earliest transfer on these channels is
at the fourth such edge. A valid signal that is already high then is transferred at that edge.

A reset discards every frame, message and record in flight, every log entry and every frame held
in the line buffers. The first beat transferred on ``s_axis`` or ``s_axis_b`` after reset is taken
as the first beat of a frame on its line, so the rest of a frame cut by the reset is parsed as a
frame of its own. An AXI4-Lite access that is open when the reset begins gets no response. If it
is a write to ``SHADOW`` or ``INST_ACT``, which the reset keeps, it may or may not have taken
effect. The table lists what the reset does to the visible state.

.. list-table:: State after reset
   :header-rows: 1

   * - State
     - After reset
   * - Message sequence number
     - 0
   * - Counters, ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 0
   * - Global configuration registers
     - their reset values (see the register map)
   * - ``INST_CAM`` entries
     - all invalid; keys undefined
   * - Per-instrument state
     - reads as zero for every instrument
   * - ``INST_ACT`` entries
     - kept, undefined after power-up
   * - Context image, both copies
     - kept, undefined after power-up
   * - Context control
     - ``ACTIVE`` = 0, no valid model, state ``IDLE``, ``CTX_CRC_EXPECT`` = 0, ``CTX_SWAP_SEQ`` = 0,
       ``CTX_CRC_SEEN`` = 0, whether the reset came during a scan, while draining or in ``IDLE``
   * - ``INST_CAM`` staging key, ``INST_ACT`` staging ``BUY``
     - 0
   * - Sequence windows
     - every channel unseeded, ``NEWEST[k]`` = 0
   * - Lines
     - lead on line A, ``DOWN`` bits clear, idle timers restarted, buffers empty,
       ``LONGEST_WAIT`` = 0

After a reset no model is valid, so every accepted message is dropped as "no model" until the first
successful swap. Because both image copies survive the reset, you can arm the copy you loaded
before (copy 1, the shadow after reset) without writing it again.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1, 1
     - frames from the MAC; ``tready`` is low only in reset
   * - ``s_axis_tdata``
     - in
     - 128
     - frame byte ``16*b + i`` of beat ``b`` is in ``tdata[8*i+7:8*i]``
   * - ``s_axis_tkeep``
     - in
     - 16
     - all ones, except on the last beat, where it is a contiguous run from bit 0
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a frame
   * - ``s_axis_tuser``
     - in
     - 64
     - on the first beat, the arrival timestamp; on the last beat, bit 0 is the FCS-error flag
   * - ``s_axis_b_tvalid``, ``s_axis_b_tready``, ``s_axis_b_tdata``, ``s_axis_b_tkeep``,
       ``s_axis_b_tlast``, ``s_axis_b_tuser``
     - in, out, in, in, in, in
     - 1, 1, 128, 16, 1, 64
     - line B, with the same meaning as the ``s_axis`` signals above (see `Second line`_)
   * - ``m_dec_valid``, ``m_dec_data``
     - out
     - 1, 128
     - records, valid only; the receiver cannot stall them
   * - ``m_log_tvalid``, ``m_log_tready``, ``m_log_tdata``, ``m_log_tlast``
     - out, in, out, out
     - 1, 1, 128, 1
     - a copy of every record, one record per transfer, ``tlast`` always 1
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 18-bit byte address, 32-bit data, ``awprot`` and ``arprot`` ignored
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

A transfer "at edge n" means that the valid and ready signals of the port are both sampled high at
rising edge n of ``clk``. ``m_dec`` has no ready, so a record is transferred at every edge at which
``m_dec_valid`` is sampled high.

Records
-------

Every record on ``m_dec_data`` and ``m_log_tdata`` has this layout.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 127:64
     - timestamp
     - ``s_axis_tuser`` of the first beat of the frame that carried the message
   * - 63:35
     - sequence
     - message sequence number (29 bits, wraps); the first retracted number for a retract
   * - 34:13
     - score
     - 22-bit signed score; 0 for a flagged pass and a retract
   * - 12:5
     - instrument
     - ``INST_CAM`` index of the message; for a retract, the span of retracted sequence numbers
   * - 4:3
     - action
     - 0 pass, 1 buy, 2 sell; 0 for a flagged pass and a retract
   * - 2
     - context
     - context id used by the message; 0 for a retract
   * - 1:0
     - kind
     - 0 decision, 1 flagged pass, 2 retract

Latency
~~~~~~~

The record of a message whose outcome arises in the beat transferred at edge n is transferred on
``m_dec`` at edge n + 10. The outcome arises in the beat that holds the last byte of the trigger
field or, for a message that ends without its trigger, in the beat that holds the last present byte
of the message. The delay is the same for every type, instrument, model, context and alignment, and
it does not depend on ``m_log_tready``. With both lines enabled, n is the edge at which the beat
enters the merged stream, which is later than its transfer only for a frame that waited (see
`Latency with two lines`_).

Frame parsing
-------------

Frame byte offsets below count from the first byte of the destination MAC address. Multi-byte
header fields are big-endian. A frame is parsed as follows.

1. Bytes 12 and 13 are the EtherType. If it is 0x8100, bytes 14 to 17 are one 802.1Q tag, the tag
   control information is ignored and the EtherType is taken again from bytes 16 and 17. The IPv4
   header starts at H = 14, or H = 18 with a tag.
2. The EtherType must be 0x0800. A second 0x8100 tag is not parsed and discards the frame.
3. Byte H holds the version, which must be 4, and the header length IHL in 32-bit words, which must
   be 5 or more. Options are skipped.
4. The 16-bit ones' complement sum of the IHL*2 header words, including the checksum field, must be
   0xFFFF.
5. The more-fragments flag and the fragment offset (bytes H+6 and H+7, mask 0x3FFF) must be zero.
6. The protocol at byte H+9 must be 17. The destination address is bytes H+16 to H+19. The IPv4
   total length is not checked.
7. The UDP header starts at U = H + 4*IHL. The destination port is bytes U+2 and U+3 and the UDP
   length is bytes U+4 and U+5. The UDP length must be 8 or more. The UDP checksum is not checked.
8. The payload is frame bytes U+8 to U+len-1, where len is the UDP length. Bytes of the frame after
   the payload (Ethernet padding) are ignored.

A frame is discarded, and counted in ``RX_DISCARDED``, if it has one beat (a runt), if it fails any
rule above, or if it ends before byte U+7. A frame that passes the rules is a datagram. It is
filtered (next section) and, if rejected, counted in ``RX_FILTERED``. A datagram whose frame ends
before byte U+len-1 is truncated and is counted in ``RX_TRUNCATED``. Its present payload is
processed as far as it goes. Every frame is counted in ``RX_FRAMES``, and every frame whose last
beat carries the FCS-error flag in ``RX_FCS_ERRORS``, whatever the parse result.

The FCS-error flag is only known at the last beat, so messages of an errored frame are processed as
usual, and their records are suppressed or retracted as described in `Errored frames`_.

Filter
~~~~~~

Sixteen filter entries decide which datagrams are processed. Entry k matches a datagram when
``FILTER[k].ENABLE`` is set, and ``PORT_ENABLE`` is clear or the UDP destination port equals
``PORT``, and ``GROUP_ENABLE`` is clear or the IPv4 destination address equals ``GROUP``. An enabled
entry with both match enables clear matches every datagram. A datagram is processed when at least
one entry matches. A rejected datagram yields no message, consumes no sequence number and changes
no state.

Global configuration (filters, framing and the type byte offset) is sampled when the first beat of
a frame is transferred. A write whose response is transferred at edge b applies to a frame whose
first beat is transferred at edge f if b + 2 <= f, and not if the write's data was transferred at an
edge at or after f. In between the order is free.

Messages
--------

Delineation
~~~~~~~~~~~

Payload offsets count from the first payload byte. Let P be the declared payload length (UDP length
minus 8) and Q <= P the number of payload bytes present in the frame. The first ``HDR_LEN`` bytes
of the payload are a datagram header and are skipped. Messages then follow back to back. Starting
with the cursor c = ``HDR_LEN`` and no accepted messages, delineation repeats these steps.

1. If c >= P or c >= Q, delineation ends.
2. If 8 messages have been accepted, one rejection is counted and delineation ends.
3. If fewer than 16 bytes are present (c + 16 > Q), one rejection is counted and delineation ends.
4. The length field is read at message offset ``LEN_OFFSET`` (0 to 15), one byte or, with
   ``LEN_WIDE``, two bytes in the order given by ``LEN_BIG_ENDIAN``. With ``LEN_WIDE`` set and
   ``LEN_OFFSET`` = 15, the byte at message offset 16 is not read and counts as 0, so the field is
   always complete within the message's first 16 bytes. The message length is
   m = field + ``LEN_ADJUST`` (signed 16-bit), computed exactly. If m < 16, one rejection is counted
   and delineation ends.
5. The message is accepted. It occupies payload bytes c to c + m - 1, and its present bytes are
   those below min(c + m, P, Q). Then c = c + m.

Rejections are counted in ``MSG_REJECTED`` and accepted messages in ``MSG_ACCEPTED``. Every accepted
message receives the next sequence number, starting from 0 after reset and wrapping at 2^29. An
accepted message always has at least 16 present bytes. The end of one message and the start of the
next may fall in the same beat.

A message's beats are the beats of ``s_axis`` that hold at least one of its present bytes. Message
offset o of a message that starts at payload offset c is frame byte U + 8 + c + o.

Types
~~~~~

The type byte is at message offset ``TYPE_OFFSET`` (0 to 15). The message's context (see
`Contexts`_) holds a table of 16 types. Type t matches when ``TYPE[t].ENABLE`` is set and
``TYPE[t].CODE`` equals the type byte. The lowest matching t is the message's type. A message that
matches no type has an unknown type.

Each type has 16 field descriptors. Descriptor d of type t, when ``DESC.ENABLE`` is set, names the
``LENGTH`` (1 to 8) bytes at message offsets ``OFFSET`` to ``OFFSET + LENGTH - 1``. The field's end is
its last offset. The bytes are taken little-endian (the byte at ``OFFSET`` is least significant) or,
with ``BIG_ENDIAN``, big-endian, and the value is zero-extended or, with ``SIGNED``, sign-extended.
A field is present when all its bytes are present bytes of the message.

``TYPE[t].KEY`` and ``TYPE[t].TRIGGER`` name two of the type's descriptors. The key field's bytes,
assembled in the same way and zero-extended to 64 bits whatever ``SIGNED`` says, are the instrument
key. The beat that holds the trigger field's last byte is the trigger beat. The ARM checks ensure
that the key ends at or before the trigger and that the trigger ends at message offset 15 or later.

Field lanes
~~~~~~~~~~~

Each beat of a message can carry at most 4 of the message's fields. A field belongs to the beat that
holds its last byte. The enabled, present descriptors of the beat (key and trigger included) are
ordered by their end offset and then by descriptor index, and the first 4 are delivered. The others
are missing for that message and each is counted in ``FIELD_OVERFLOW``. Delivery never depends on
which beats other messages occupy.

Only fields that end at or before the trigger's end feed features. Fields that end later feed state
updates only.

Instruments
~~~~~~~~~~~

The key is looked up in the 256-entry ``INST_CAM``. A key matches entry i when ``INST_CAM[i]`` is
valid and its key equals the message key. The lowest matching index is the message's instrument.
No match is a CAM miss. The action thresholds of the instrument (``INST_ACT[i]``) and its state
words are read when the key is looked up, and the message keeps them until its outcome, whatever
happens to the tables afterwards.

Per-instrument state
~~~~~~~~~~~~~~~~~~~~

Each instrument has 8 state words of 64 bits, zero after reset and after a commit that clears them.
A message that hits in the CAM reads the words of its instrument as they stand after the updates of
the earlier accepted messages of its own frame and of every earlier frame that ended good. At the end of a message that hit, each word w is updated by the
rule ``TYPE[t].UPDATE[w]`` of the message's type and context, using the value v of the rule's
descriptor, modulo 2^64.

.. list-table::
   :header-rows: 1

   * - Op
     - Name
     - New word
   * - 0
     - keep
     - unchanged
   * - 1
     - load
     - v
   * - 2
     - add
     - word + v
   * - 3
     - subtract
     - word - v
   * - 4
     - increment
     - word + 1
   * - 5
     - clear
     - 0
   * - 6, 7
     - reserved
     - unchanged

A rule whose descriptor is missing for the message (not present, or without a lane) leaves the word
unchanged. Ops 4 and 5 need no descriptor and always apply. Decisions and flagged passes update
state. A message dropped as no model, unknown type, no key or CAM miss updates nothing.

The updates of a frame take effect only when its last beat arrives without the FCS-error flag. If
that beat carries the flag, every update of the frame is discarded, including those of messages
whose records had already left, so an errored frame never changes state. Later messages of the same
frame still see the frame's earlier updates, because their records are suppressed or retracted with
the frame.

If ``INST_CAM[i]`` is committed (see `Live tables`_) after a message looked up entry i and before
its frame's last beat has made the update take effect, the update is discarded and never reaches
the state words. A later message of the same frame that hits entry i in a lookup before the commit
still reads the discarded update, as it reads every earlier update of its frame. One that hits
entry i in a lookup after the commit reads the words without it, starting from zero if the commit
cleared them. With w, b and k as in the timing of live writes, where k is now the edge of the later
message's key beat, its lookup comes after the commit if b + 8 <= k and before it if w >= k + 8.
In between the order is free.

Features
~~~~~~~~

The message's context holds 32 features. Feature f is enabled by ``FEAT[f].ENABLE`` and takes its
field from descriptor ``FEAT[f].DESC`` of the message's type. Its value is

``sat16(((x - s) - OFFSET) >>> SHIFT)``

computed exactly in 67-bit signed arithmetic, where x is the field value (65-bit signed after its
extension), s is state word ``FEAT[f].WORD`` as a signed 64-bit number when ``FEAT[f].STATE`` is set
and 0 otherwise, ``OFFSET`` is a signed 32-bit number, ``SHIFT`` is 0 to 15 and ``>>>`` is an
arithmetic shift. ``sat16`` clamps to -32768 to 32767.

Feature f is present for the message when all of these hold:

* it is enabled and its descriptor's field was delivered in a lane;
* the field ends at or before the trigger's end;
* if it uses a state word, the field ends at or after the key's end, whatever the beat alignment;
* it finds a feature lane.

A beat can carry at most 8 features. A feature belongs to the beat of its field. Among the features
of one beat that meet the first three conditions, the 8 with the lowest indices get lanes. The rest
are missing and each is counted in ``FEATURE_OVERFLOW``. A message that starts inside a beat shared
with the previous message has its first beat's features and its second beat's features counted
separately, so the same message gives the same features at every byte alignment where no single
beat exceeds 4 fields or 8 features.

Bins
~~~~

The comparator pool holds 1,024 entries. Entry c with ``POOL[c].VALID`` set belongs to feature
``POOL[c].FEATURE`` at rank ``POOL[c].RANK`` and holds the signed threshold ``POOL[c].THRESHOLD``.
The entries of one feature form one run of consecutive indices with ranks 0, 1, 2 and so on,
at most 31 entries, with thresholds in non-decreasing order. The bin of a present feature with value
v is the number of its thresholds that are less than or equal to v, 0 to 31. A feature without
entries has bin 0.

Trees
~~~~~

Tree t has 63 nodes. Node n holds ``FEATURE``, ``RANK`` and ``DEFAULT_RIGHT``. If its feature is
present, the node goes right when the feature's bin is greater than ``RANK`` and left otherwise. If
its feature is missing, the node goes right when ``DEFAULT_RIGHT`` is set. Starting at node 0, the
left child of node i is 2i+1 and the right child is 2i+2. After six steps the walk reaches i = 63
+ l, and l (0 to 63) is the leaf, so the first direction is the leaf index's most significant bit.

The score is ``sat22(BIAS + sum over t of LEAF[t][l_t])``, where the leaves are signed 16-bit
values, ``BIAS`` is a signed 22-bit value and ``sat22`` clamps to -2^21 to 2^21 - 1. The action
compares the score with the instrument's signed 22-bit thresholds: buy when score >= ``BUY``,
otherwise sell when score <= ``SELL``, otherwise pass.

Outcomes
--------

Every accepted message has exactly one outcome, which is either one record on ``m_dec`` or one
counted drop. Records and drops leave in sequence order. The outcome is the first that applies in
this list.

.. list-table::
   :header-rows: 1

   * - Priority
     - Outcome
     - Condition
     - Counter
   * - 1
     - suppressed
     - the frame's FCS-error flag arrived at least 4 cycles before the record was due
     - ``DROP_FCS``
   * - 2
     - no model
     - no context was valid when the message was accepted
     - ``DROP_NO_MODEL``
   * - 3
     - unknown type
     - the type byte matched no type
     - ``DROP_UNKNOWN_TYPE``
   * - 4
     - no key
     - the message ended before its key field was present
     - ``DROP_NO_KEY``
   * - 5
     - CAM miss
     - the key matched no valid entry
     - ``DROP_CAM_MISS``
   * - 6
     - flagged pass
     - the message ended without its trigger field present
     - ``FLAGGED_PASS``
   * - 7
     - decision
     - the trigger field was present
     - ``DEC_PASS``, ``DEC_BUY`` or ``DEC_SELL``

A flagged pass is a record of kind 1 with action pass and score 0. A decision is a record of kind 0.
Drops produce no record. The outcome of every accepted message is due at edge n + 10 as given in
`Latency`_, whether it is a record or a drop.

Errored frames
~~~~~~~~~~~~~~

Let the last beat of frame F, carrying the FCS-error flag, be transferred at edge E. Every outcome
of F due at edge E + 4 or later is suppressed and counted in ``DROP_FCS``. If at least one record of
F was transferred at edge E + 3 or earlier, a retract record is transferred at exactly edge E + 4.
Its sequence field is the first such record's sequence number and its instrument field is the span,
the last such record's sequence number minus the first plus one (1 to 8). Drops of F that lie
between them have no record of their own. The retract's timestamp is F's, and its score, action and
context are 0. Retracts are counted in ``RETRACTS``. No update of an errored frame changes state
(see `Per-instrument state`_).

Second line
-----------

The feed can arrive on two lines from two MACs, line A on ``s_axis`` and line B on ``s_axis_b``.
Both lines carry the same datagrams with the same sequence numbers, skewed by a delay that can
change at any time, and either line can lose or corrupt a datagram that the other delivers. The
block merges the two lines into one merged stream, takes the first good copy of every datagram that
is not dropped for a full buffer (see `Buffers`_) and drops the other copy. Everything that this
page says about beats transferred on ``s_axis`` (delineation, latency, errored frames, swaps)
applies to the merged stream, with the edge at which a beat enters the merged stream in place of
the edge at which it is transferred.

In this section the capture edge of a beat is the edge at which it is transferred at its own port,
and its merged edge is the edge at which it enters the merged stream. At most one beat enters the
merged stream at each edge. The wait of a beat is its merged edge minus its capture edge.

Lines and modes
~~~~~~~~~~~~~~~

``LINE_CTRL.ENABLE_A`` and ``LINE_CTRL.ENABLE_B`` enable the lines. After reset only line A is
enabled. Both ports keep ``tready`` high outside reset whatever the enables hold, so neither MAC is
ever stalled. ``LINE_CTRL`` and ``SEQUENCE_FIELD`` are sampled by each line at the first beat of
each of its frames. A write takes effect at edge v - 1, where v is the edge before the first edge
at which its ``s_axil_bvalid`` is sampled high, so it applies to a frame whose first beat is
captured at v - 1 or later and not to one captured at v - 2 or before. The sample decides how the
frame is handled, to its end.

* A frame of a line that is disabled in its sample is ignored. It is counted nowhere, never enters
  the merged stream and does not restart the line's idle timer.
* A frame is in dual-line mode when, at its first beat, both lines are enabled in its sample, a
  dual-line frame holds the merged stream or waits in either buffer, or a frame of the other line
  holds the merged stream. It follows every rule of this section.
* Any other frame that is taken is in single-line mode. It is never judged, never waits, is never
  preempted and touches no window and no arbiter counter.

With only line A enabled, every frame passes straight through, and the block behaves exactly as the
single-line engine, cycle for cycle, at every port and register except the new registers. The same
holds for line B alone on ``s_axis_b``. With both lines disabled, nothing enters the merged stream.

When a write clears the enable of a line, the frames of that line that wait in its buffer at edge
v are dropped there without a count, and no play of that line starts at v or later. A frame that
rule 8 of `Merged stream`_ drops at v is still counted by that rule. A frame of that line that
holds the merged stream at v - 1, passing through or playing, continues and is counted as usual, to
its last beat or until it is cut, preempted or found to have no channel. If it is preempted at an
edge t >= v - 1, it never waits again. It is dropped at t + 1 where rules 6 and 7 drop a preempted
holder, and otherwise at t + 2 without a count, unless rule 8 drops and counts it there. The frames
of that line that were taken before v - 1 keep their sample, so the rest of their beats is still
written into the buffer, counted in ``RX_*`` and noted for the lead, and a frame among them that
reaches its 97th beat is counted in ``LINE_OVERFLOW`` even when it was already dropped. A write
of ``LINE_CTRL`` that leaves both lines enabled when one or none was before resyncs every channel,
in the same way as a ``RESYNC`` write of 0xFFFF (see `Windows and verdicts`_).

A frame keeps the global configuration (filters, framing, type offset and sequence field) that its
line sampled at its first beat, even when it enters the merged stream later. The ``RX_*`` counters
count every frame of a line that is enabled in its sample, whatever the merge does with it, so a
datagram that arrives on both lines is counted twice there.

Sequence numbers and channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every filter entry is one channel with its own sequence space. The channel of a datagram is the
lowest filter entry that matches it. A frame that is discarded by parsing or rejected by the filter
has no channel.

The sequence number of a datagram is read from its datagram header at payload offsets
``SEQUENCE_FIELD.OFFSET`` to ``OFFSET`` + 3, or to ``OFFSET`` + 7 with ``WIDE`` set, little-endian or,
with ``BIG_ENDIAN`` set, big-endian. Only its low 32 bits are used, which are the first four bytes
of a little-endian field and the last four of a big-endian one. You must place the field inside the
datagram header (``OFFSET`` + 4, or + 8 with ``WIDE``, at most ``HDR_LEN``), so that the verdict is
known before any message of the datagram is accepted. With a field outside the header the outcomes
of dual-line mode are not specified.

The sequence beat of a frame is the later of two beats: the beat that holds the last byte of the
sequence field, and the beat after the one that holds the first payload byte (frame byte U + 8). A
frame has a sequence beat only when it passes the header checks whose bytes lie in beats before the
one that holds byte U + 8. These are rules 1, 2, 3, 5 and 6 of `Frame parsing`_, whose bytes always
lie in beats 0 and 1, and the UDP length check of rule 7 when byte U + 8 is byte 2 of its beat, so
that the UDP length lies in the beat before. The IPv4 header checksum (rule 4), and the UDP length
check when the length lies in the beat of byte U + 8, do not take the sequence beat away. A frame
that fails only those has a sequence beat, and it is known there to have no channel.

A frame without a sequence beat has no number. This includes every frame that is not IPv4, is a
fragment or does not carry UDP, and every frame whose last beat comes before its sequence beat. It
is handled as a frame with no channel, and it is known to have none at its last beat (rule 6 of
`Merged stream`_).

Windows and verdicts
~~~~~~~~~~~~~~~~~~~~

Each channel has a window: a seeded bit, the newest accepted number and a received mark for each
of the W = 64 numbers from newest - 63 to newest. Numbers are compared in serial arithmetic on 32
bits. For a copy with number n, the distance d is (n - newest) mod 2^32 read as a signed 32-bit
number.

A dual-line frame with a channel is judged when its sequence beat enters the merged stream. The
verdict is registered at the next edge, the verdict edge, and sees the window as left by every
earlier verdict and mark clearing. Because only the merged stream is judged, there is at most one
verdict per edge, and arrival order on the lines has no effect on a verdict.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Condition
     - Window update
   * - new (seeding)
     - the channel is not seeded
     - newest = n, all 64 marks set, channel seeded, nothing lost
   * - new
     - d > 0
     - newest = n, the marks move by d and the mark of n is set. ``LOST`` of the channel counts the
       marks that leave the window unset, plus max(0, d - 64) numbers that never entered it.
   * - new
     - -64 < d <= 0 and the mark of n is clear
     - the mark of n is set
   * - duplicate
     - -64 < d <= 0 and the mark of n is set
     - none
   * - stale
     - d <= -64, including d = -2^31
     - none

Each verdict is counted in ``LINE_ACCEPTED``, ``LINE_DUPLICATE`` or ``LINE_STALE`` of the copy's
line. A datagram judged new is processed as on a single line. A datagram judged duplicate or stale
is dropped. It consumes no message sequence number, updates no state and produces no outcome.

When the last beat of a frame judged new enters the merged stream with the FCS-error flag, the mark
of its number is cleared, if the number is still inside the window. The newest number never moves
back. The clearing takes effect before the verdict of any frame that enters the merged stream after
that beat, so the other copy of the datagram is new when it is judged.

A channel is not seeded after reset, after a ``RESYNC`` write with its bit set, and after the write
of ``LINE_CTRL`` that enables the second line. The next copy judged on the channel, from either
line, is new whatever its number and seeds the window. You can use this when a source restarts its
numbering at a session start. ``LINE_STATUS.SEEDED`` and ``NEWEST[k]`` show each window.

Merged stream
~~~~~~~~~~~~~

A frame holds the merged stream from its first merged beat to its last merged beat, and the stream
is free at edge t when no frame holds it at t. A frame leaves the stream early only when it is cut
at its verdict, preempted or found to have no channel. Two delays of the merge logic appear in the
rules, P = 2 and G = 2. At each edge t the drops of waiting frames that rules 7 and 8 make at t
come first, and then the rules are applied in this order.

1. Play. A play can start at edge e when the stream is free at e and the last merged beat of the
   frame that held the stream before is at or before e - G. The candidates are the waiting frames
   whose first beat was captured at e - P or before. A frame that has been preempted before
   (rule 3) is a candidate only from edge k + 2, where k is the capture edge of its sequence beat
   at its port, and never when it has no sequence beat. Rule 8 comes first at every edge, so such a
   copy is dropped instead of played when its twin has been accepted. The frames of the line that
   leads at edge e - 1 go before those of the other line, and the frames of one line go in the
   order in which they arrived. The first candidate in this order starts playing at e. Beat i of a played frame
   enters at the later of the edge after its beat i - 1 entered and the capture edge of beat i
   plus P. A played frame is judged like any other.
2. Pass-through. A frame whose first beat is captured at t while the stream is free at t, after
   rule 1, and while no earlier frame of its own line waits, enters at once, and every later beat
   of it enters at its capture edge. When frames of both lines can pass at t, the frame of the
   leading line passes and the other waits.
3. Preemption. A dual-line frame of the leading line whose first beat is captured at t, while no
   earlier frame of its own line waits, takes the stream at t when a dual-line frame of the other
   line holds it, has not been judged yet and has not been preempted before. The holder is not
   judged yet when t is at or before the merged edge of its sequence beat or, for a holder with no
   channel, at or before the merged edge of its last beat. The holder's last merged beat is then at
   t - 1. Nothing of it has been accepted. It waits in its buffer again and is played later from
   its first beat, unless it is known to have no channel (rule 6), in which case it is dropped. The
   holder is counted in ``LINE_CUT`` of its line if at least one of its beats entered, so a play
   that was due to start at t is not counted. A frame to which this rule has applied once, counted
   or not, is never preempted again, and a first beat of the leading line that meets its play waits
   (rule 5). A single-line frame is never preempted.
4. Cut at the verdict. A frame judged duplicate or stale leaves the stream after its sequence beat,
   which is its last merged beat, and is dropped from its buffer. A frame judged new holds the
   stream to its last beat.
5. Waiting. A frame that neither passes through nor preempts waits in its buffer.
6. No channel. A frame is known to have no channel at the capture edge k of its sequence beat at
   its port, or of its last beat when it has no sequence beat or ends before it. If it still waits
   at k, it is not a candidate of rule 1 after k, a first beat of its line at k waits behind it,
   and it is released at k + 1. If it is playing at k, it leaves the stream, and its last merged
   beat is its latest beat that entered at or before k. A play that starts at k is playing at k, so
   its first beat enters at k and is its last merged beat, and a first beat of the leading line at
   k that preempts it does not count it in ``LINE_CUT``. The stream is then free from k + 1, and
   the next play can start at k + 2 (rule 1). If it holds the stream after passing through, it
   keeps it to its last beat unless it is preempted. Apart from ``LINE_CUT`` and ``LINE_OVERFLOW``,
   a frame without a channel is not counted in the arbiter counters.
7. Errored waiting frame. A waiting frame whose last beat arrived with the FCS-error flag is never
   played and is dropped without a count. Let the last beat be captured at edge x. The frame is
   dropped at edge x + 2 and still waits at x + 1, so a first beat of its line at x + 1 waits
   behind it. A holder preempted at edge t whose errored last beat was captured at t - 1 or before
   is dropped at t + 1. If a play of the frame is due to start at edge e with x >= e, the frame is
   playing when the flag arrives and is played to its end, unless its 97th beat is captured at e
   (see `Buffers`_). For x = e - 1 the order is free.
8. Already received. A waiting frame with a channel whose sequence beat was captured at its port
   at edge k is dropped at the first edge e, from k + 2 on, at which three things hold: its channel
   is seeded, its number is marked received or older than the window (d <= -64), in the window as
   left by the verdicts at edges up to e - 1 and by the mark clearings of last beats that entered
   at e - 2 or before, and no frame judged new with the same channel and number has its last
   merged beat at e - 1 or later. The frame is counted in ``LINE_DUPLICATE`` (marked) or
   ``LINE_STALE`` (older) of its line, never enters the merged stream again and is not played at
   e. It still waits at e - 1, so a first beat of its line at e - 1 waits behind it. A frame whose
   errored last beat was captured at e - 2 or before is dropped by rule 7 instead and not counted.
   This drop reads the window and never changes it, so the window still takes at most one verdict
   per edge. Several frames of one line dropped at one edge are counted together, with the same
   delay as a single drop.

A frame dropped at its first beat for a full buffer (see `Buffers`_) takes no part in these rules,
but it still counts for the lead like any other dual-line frame (see `The lead`_).
A one-beat frame (a runt) is never written into a buffer and never preempts. In dual-line mode it
passes through when the stream is free and no frame of its line waits, and it is dropped otherwise.
The frames of one line enter the merged stream in the order in which they arrived, apart from those
that are dropped. Rule 8 keeps the copy of the line that does not lead out of the stream when its
twin has already been accepted. With one line enabled, nothing waits and the stream is free at every
first beat, so every frame passes through.

The lead
~~~~~~~~

The lead names the leading line and is A after reset. It moves only on dual-line frames. Each line
keeps the channel and number of the latest sequence beat of a dual-line frame with a channel
captured at its port, and the outcome at its port of the frame that carried it. The outcome is open
until that frame's last beat is captured, and then good or errored by the FCS-error flag of that
beat. A frame dropped at its first beat for a full buffer still has its sequence beat and its
outcome noted here, and can move the lead, although it never enters the merged stream. Each line
also keeps its latest errored copy, the channel and number of the latest of these frames whose
outcome is errored. Three rules move the lead.

1. First good copy. For a frame with a channel, the block notes at its sequence beat at the port
   whether the channel was unseeded or the number was newer (d > 0) than the newest number as left
   by the verdicts up to and including that edge. When the frame's last beat is captured at its
   port at edge f without the FCS-error flag, the lead moves to the frame's line if the note says
   newer and the other line's latest sequence beat captured at or before edge f + 1 did not carry
   the same channel and number, and rule 3 does not hold against the frame's line at edge f + 1.
   The new lead holds from edge f + 2. If both lines meet this condition at one edge, the lead
   stays where it is.
2. Errored leading copy. At every edge t, take each line's latest sequence beat captured at or
   before t - 1 and its outcome as known from the last beats captured at or before t - 1. If the
   two carry the same channel and number, the outcome on the leading line is errored, the
   outcome on the other line is good and rule 3 does not hold against the other line at t, the
   lead moves to the other line and holds from edge t + 1. When the later of the two last beats is
   captured at edge f, the new lead holds from f + 2.
3. Errored copy with a held twin. Rule 3 holds against a line at edge t when that line's latest
   errored copy, as known from the last beats captured at or before t - 1, has the same channel
   and number as a dual-line frame of the other line, its twin, whose sequence beat was captured at
   its port at or before t - 1, whose last beat was not captured with the FCS-error flag at or
   before t - 1, and which is still held in that line's buffer after edge t, that is, not released
   at or before t (see `Buffers`_). For a twin longer than 96 beats the flag of its last beat is
   not looked at. When rule 3 holds against the leading line at edge t
   and not against the other line, the lead moves to the other line and holds from edge t + 1. With the errored last beat captured
   at edge x and the twin's sequence beat at edge k, the new lead holds from max(x, k) + 2 if the
   twin is still held after edge max(x, k) + 1 and has not ended errored by then.

A first beat captured at an edge is decided with the lead that holds at that edge, and a play that
starts at edge e is ordered with the lead that holds at e - 1 (see `Merged stream`_).
``LINE_STATUS.LEAD`` shows the lead.

As a result, a line that keeps losing or corrupting datagrams does not keep the lead, a line whose
copy of a number ended good while the leading line's copy of it ended errored takes the lead, and a
line that only repeats what the other line already delivered never takes it. A line whose latest
errored copy has a twin held in the other line's buffer gives the lead up, and cannot take it back
while the twin is held unless a later errored copy of that line takes the place of the latest. The
twin is therefore preempted by that line only before the lead moves, and at most once (rule 3 of
`Merged stream`_). The rules never disagree at one edge. Rules 2 and 3 only move the lead away from
the leading line, no rule moves it to a line against which rule 3 holds, and rule 2 needs an errored
outcome on the leading line where rule 1 needs a good one on the line that claims. When rule 3 holds
against both lines, the lead stays where it is.

Latency with two lines
~~~~~~~~~~~~~~~~~~~~~~

A frame that passes through has wait 0, and its records leave exactly L = 10 cycles after the
capture edge of their trigger beat at their own port. A frame that is played from its buffer has a
wait of at least P. Its records leave L plus the wait of the trigger beat after that capture edge,
and its retract leaves 4 plus the wait of its last beat after its errored last beat at the port.
The record's timestamp is the ``tuser`` of the first beat of the accepted copy at its own port.

A frame waits only when it meets the other line's frame in the merged stream. With identical lines,
whatever their skew, no loss or corruption and no frame longer than 96 beats, every record leaves
exactly L after its trigger beat on the port that delivered the accepted copy, once every channel
has been seeded and as long as the lead stays on the line whose copies arrive first. A copy of the other line that the leading line preempts is then dropped by rule 8 of
`Merged stream`_ before it can be played. A record can be delayed when one line delivers a datagram
that the other lost or corrupted, and while the lead moves to the other line, because one scoring
pipeline cannot take two new frames at once. ``LINE_DELAYED`` counts, per line, the frames judged
new after being played. ``LONGEST_WAIT`` holds the largest wait, in cycles, of the sequence beat of
such a frame. The wait never grows along a played frame, because it catches up with its port
whenever the port pauses, down to a wait of P. The wait of the sequence beat therefore bounds the
wait of every trigger beat of the frame. This limit of the dual-line mode is listed among the known
issues.

The copy that follows an errored copy of the leading line is delayed in this way. Until rule 3 of
`The lead`_ moves the lead, that is, up to two edges after the later of the errored last beat and
the copy's own sequence beat at its port, a frame of the leading line can still preempt it if it has
not been preempted before, and it is then played again from its first beat, no earlier than two
edges after its sequence beat at its port. After that it is not preempted, but it still waits for
the stream to be free for G edges, so a frame that starts less than G edges after the previous
holder's last merged beat passes through ahead of it. A frame is taken out of the stream by the
other line at most once, so its wait is bounded by its own sequence beat and the frames ahead of it
in the order of rule 1 of `Merged stream`_.

Buffers
~~~~~~~

Each line has a buffer of 256 beats and 4 frame places. Every dual-line frame that is taken is
written into its line's buffer as it arrives, from its first beat until it is released. A
single-line frame is never written into a buffer, takes no space and never overflows. A frame is
released at these edges:

* a frame that passes through and is judged, at its verdict edge, whatever the verdict;
* a frame that passes through and is never judged (no channel or no number), at the edge after its
  last beat is captured;
* a played frame, at the edge after its last merged beat, whatever the verdict, because its beats
  are read from the buffer until then;
* a holder preempted at edge t when it is already known to have no channel, at t + 1;
* a holder preempted at edge t whose errored last beat was captured at t - 1 or before (rule 7), at
  t + 1;
* a waiting frame known to have no channel at edge k (rule 6), at k + 1;
* a waiting frame whose errored last beat is captured at edge x (rule 7), at x + 2;
* a waiting frame dropped at edge e by rule 8, at e;
* a waiting frame that reaches its 97th beat at edge c, at c + 1;
* a waiting frame of a line whose enable is cleared, at the edge after the write takes effect.

A preempted frame is not released. A frame place is free again after its frame is released, whatever
the order of release. The beats of a buffer are used as a ring: the used part runs from the first
beat of the oldest frame that is still held to the latest beat written, and it includes any released
frame in between. For a first beat captured at edge f, the latest beat written is the latest beat of
its line that was captured before f and written, so a last beat captured at f - 1 is already
counted. At its first beat a frame needs 96 free beats (1,536 bytes) and a free frame place. If it
finds fewer, it is dropped whole and counted in ``LINE_OVERFLOW`` of its line, and it neither passes
through nor waits. A first beat captured two edges or more after a release sees the place of the
released frame free, and its beats too when no older frame is still held. One captured at the
release edge or before does not. In between the order is free.

A dual-line frame longer than 96 beats is counted in ``LINE_OVERFLOW`` at the capture edge c of its
97th beat, once, and nothing more of it is written. A frame whose sequence beat, which always comes
before its 97th beat, showed that it has no channel is not counted. A frame without a sequence beat
is known to have no channel only at its last beat, so it is counted. A frame dropped at its first
beat for a full buffer is counted there and not again. If it waits then, it is dropped and never played.
When it is the first candidate of rule 1 of `Merged stream`_ at that edge, no play starts at that
edge, so the stream is still free there for rule 2, and the next play can start at c + 1. If it
passes through or is played, it leaves the merged stream after its 96th merged beat. When it was
judged new, that beat ends it with the FCS-error flag, so its mark is cleared, its state updates
are discarded, and its records due after that beat are suppressed or retracted as for any errored
frame. A single-line frame is not limited.

Whether a line's buffer has room follows from the release edges listed above, so you can check a
traffic pattern against them. A copy whose twin has already been accepted holds its place only up to
its verdict edge, or until rule 8 of `Merged stream`_ drops it, at the later of the edges two after
its own sequence beat at its port and two after its twin's last merged beat. A waiting copy that
ended with an FCS error is dropped two edges after its last beat. Only a copy that must be played,
because its twin has not been accepted (the other line lost or corrupted it, or delivers it later),
keeps its place and beats until its play ends, and the frames that its line receives in the meantime
are held behind it. It is preempted at most once, and after that its play starts no earlier than
two edges after its sequence beat at its port, so it is released after the frames ahead of it in the
order of rule 1 of `Merged stream`_ and its own play.

With identical lines at the 25 Gb/s line rate, no loss or FCS error and no frame longer than 96
beats, whatever their skew, no frame is dropped for a full buffer as long as the lead stays on the
line whose copies arrive first, because every copy of the other line is then cut or dropped once
its twin is accepted. When the
leading line corrupts its copies, the lead moves to the other line (rules 2 and 3 of `The lead`_),
whose waiting copies are then played ahead of those of the corrupting line, so a burst of errors
cannot make every datagram cross the stream twice. No buffer size holds for every pattern of loss.
During a long burst of losses on one line, the late copies of the other line and the current frames
of the first line must both cross the one merged stream, which with frames of 96 beats (one per
177.6 cycles of line time on each line) is more than the stream can carry, so the buffers then fill
and frames are counted in ``LINE_OVERFLOW``. This limit is listed among the known issues.

Line health
~~~~~~~~~~~

Each enabled line has an idle count, the number of edges since the line last showed activity. The
count restarts from 0 at one of these edges and then grows by one at every edge, up to 2^32 - 1,
where it stays:

* the edge after the capture of a first beat on the line (f + 1 for a first beat captured at edge
  f);
* the edge at which the internal reset is released;
* for a line that a ``LINE_CTRL`` write enables, the edge v - 1, where v is the edge before the
  first edge at which the write's ``s_axil_bvalid`` is sampled high.

The count runs whatever ``IDLE_LIMIT`` holds, 0 included, and a write of ``IDLE_LIMIT`` leaves it
as it is. A written limit is in effect from edge v, defined as above for the ``IDLE_LIMIT`` write.
The line's ``DOWN`` bit in ``LINE_STATUS`` is set at the first edge t at which the limit in effect is
not 0 and the count at t is at least the limit. With a count that restarted at edge z and a limit
in effect since edge v, ``DOWN`` is set at edge max(z + ``IDLE_LIMIT``, v). A limit written at or
below the count of a line that is not down therefore sets ``DOWN`` at edge v, one edge before the
write's response can be transferred. A read of ``LINE_STATUS`` whose address is transferred at or
after the edge at which ``DOWN`` changes shows the new value, and one whose response is transferred
at or before that edge shows the old value.

``DOWN`` stays set until the next first beat captured on the line, which clears it at f + 1, or
until a ``LINE_CTRL`` write disables the line, which clears it at edge v, whatever ``IDLE_LIMIT`` is
written to meanwhile. Its rising edge raises the ``LINE_DOWN_A`` or ``LINE_DOWN_B`` interrupt. A
disabled line is not timed. Its count is held at 0 and its ``DOWN`` bit reads 0. A down line still
takes part in the merge as usual.

Swaps with two lines
~~~~~~~~~~~~~~~~~~~~

Contexts and swaps work as in `Contexts`_. The first message accepted in the merged stream after
the flip carries the new context, so a datagram judged duplicate or stale never takes it.

Contexts
--------

The model lives in two complete copies, contexts 0 and 1. One is active, and the other is the shadow
that firmware writes through the ``SHADOW`` window. The context image is the list of 32-bit words
below, in address order. Bits not listed read as 0 and ignore writes, and words not listed read as
0.

.. list-table:: Context image (word addresses)
   :header-rows: 1

   * - Word
     - Name
     - Fields
   * - 0x0000 + 32t
     - ``TYPE[t].CFG``
     - ``ENABLE`` [31], ``TRIGGER`` [15:12], ``KEY`` [11:8], ``CODE`` [7:0]
   * - 0x0001 + 32t + d
     - ``TYPE[t].DESC[d]``
     - ``ENABLE`` [31], ``SIGNED`` [30], ``BIG_ENDIAN`` [29], ``LENGTH-1`` [26:24], ``OFFSET`` [7:0]
   * - 0x0011 + 32t + w
     - ``TYPE[t].UPDATE[w]``
     - ``OP`` [18:16], ``DESC`` [3:0]
   * - 0x0200 + 2f
     - ``FEAT[f].CFG``
     - ``ENABLE`` [31], ``STATE`` [30], ``WORD`` [26:24], ``DESC`` [19:16], ``SHIFT`` [3:0]
   * - 0x0201 + 2f
     - ``FEAT[f].OFFSET``
     - signed offset [31:0]
   * - 0x0240
     - ``BIAS``
     - signed bias [21:0]
   * - 0x0400 + c
     - ``POOL[c]``
     - ``VALID`` [31], ``FEATURE`` [28:24], ``RANK`` [20:16], ``THRESHOLD`` [15:0]
   * - 0x0800 + 64t + n
     - ``NODE[t][n]``
     - ``DEFAULT_RIGHT`` [16], ``RANK`` [12:8], ``FEATURE`` [4:0]; n = 63 is reserved,
       reads as 0 and ignores writes
   * - 0x1000 + 64t + l
     - ``LEAF[t][l]``
     - signed leaf [15:0]

The image is words 0 to 6143 (0x17FF). In a build with fewer trees or comparators the missing
entries read as 0 and ignore writes, and the image keeps its size. In a build with fewer types,
descriptors, features or state words, the words of the missing entries are not specified. In
firmware notation the threshold of rank k of feature f, ``THR[f][k]``, is ``POOL[b + k]``, where b
is the first entry of the feature's run.

Loading and swapping
~~~~~~~~~~~~~~~~~~~~

1. Write every word of the shadow copy through ``SHADOW`` (word w at byte address 0x20000 + 4w).
2. Write ``CTX_CRC_EXPECT`` with the CRC-32 of the image.
3. Write ``CTX_ARM`` with 1. ``CTX_STATUS.STATE`` becomes ``SCANNING``, and ``SWAPPED``, ``FAILED``
   and ``FAIL_CODE`` are cleared.
4. The block reads the shadow image in address order, four words per cycle, computes its CRC-32 and
   runs the ARM checks. The CRC is zlib's ``crc32`` over the 24,576 image bytes, each word
   little-endian (bits 7:0 first), with the implemented bits only. ``CTX_CRC_SEEN`` shows the result.
5. On a failure, ``STATE`` returns to ``IDLE``, ``FAILED`` is set with its ``FAIL_CODE``, the
   ``ARM_FAILED`` interrupt is raised and nothing else changes.
6. On success, ``ACTIVE`` flips at once, the model becomes valid, ``SWAPS`` counts one and ``STATE``
   becomes ``DRAINING``. ``CTX_SWAP_SEQ`` is set to the sequence number the next accepted message
   will get. That message, and every later one, uses the new context. Every earlier message keeps
   the context it was accepted with.
7. When no message of the old context remains in flight, ``STATE`` returns to ``IDLE``, ``SWAPPED``
   is set and the ``SWAPPED`` interrupt is raised. The old copy is now the shadow.

A message is in flight from its acceptance until its outcome has been resolved and its state
update written or discarded, which happens no earlier than the last beat of its frame. ``SWAPPED``
is set no later than 16 cycles after the later of the flip and the last beat of the last frame that
holds a message of the old context.

To roll back, write ``CTX_CRC_EXPECT`` with the old image's CRC and ``CTX_ARM`` with 1 without
writing the shadow. The old copy is scanned and swapped in the same way.

While ``STATE`` is not ``IDLE``, the block refuses shadow reads and writes, ``CTX_CRC_EXPECT``
writes and ``CTX_ARM`` writes, as listed in `Responses`_.

ARM checks
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Check
   * - 1 (CRC)
     - the computed CRC equals ``CTX_CRC_EXPECT``
   * - 2 (pool)
     - the pool rule below holds
   * - 3 (type)
     - in every enabled type, the key and trigger descriptors are enabled, every enabled descriptor
       ends at or after ``TYPE_OFFSET``, the key ends at or before the trigger, and the trigger ends
       at offset 15 or later

The checks are evaluated in the order CRC, pool, type, and the first failure is reported.
``TYPE_OFFSET`` is the value the register holds at the ARM write.

The pool rule looks at the entries c = 0 to 1023 in index order. Entries without ``VALID`` are
ignored, whatever their other fields hold. Every valid entry c, of feature f, must meet all of
these:

* its ``RANK`` is 30 or less;
* if entry c - 1 is valid and of feature f, ``RANK`` is one more than the ``RANK`` of entry c - 1,
  and ``THRESHOLD`` is greater than or equal to the ``THRESHOLD`` of entry c - 1, both as signed
  16-bit numbers;
* otherwise ``RANK`` is 0 and no entry below c is of feature f with ``VALID`` set.

The valid entries of each feature therefore form one run of consecutive indices, with ranks 0, 1, 2
and so on, at most 31 entries and non-decreasing thresholds. The rule refuses, for example, a second
run of a feature (after a gap or after another feature's entries), a run that restarts at rank 0,
a rank that skips or does not start at 0, a 32nd entry, two runs whose entries interleave, and a
threshold lower than the one before it. A feature with no valid entry has no run, and equal
thresholds are allowed.

Live tables
-----------

``INST_CAM`` and ``INST_ACT`` have one copy each and can be written while traffic runs.

A key is committed to ``INST_CAM[i]`` in two steps. Writes to ``KEY_LO`` and ``KEY_HI`` of any entry
go to one shared staging key. A write of ``CTRL`` with ``COMMIT`` set then copies the staging key and
the written ``VALID`` bit into entry i at once, so a lookup never sees half a key. With
``CLEAR_STATE`` set, the commit also clears the instrument's state words to zero. Reading
``KEY_LO``, ``KEY_HI`` and ``CTRL`` returns the entry's committed key and valid bit.

A write of ``INST_ACT[i].BUY`` goes to one staging register shared by all entries, and a write of
``INST_ACT[i].SELL`` writes both thresholds of entry i at once. Reading ``BUY`` and ``SELL`` returns
the entry's thresholds.

Timing of live writes. Let a write's data be transferred at edge w and its response at edge b, and
let the message's key field end in the beat transferred at edge k and its frame's last beat be
transferred at edge f.

* A commit or ``INST_ACT`` write with b + 8 <= k is seen by the message's lookup. One with w >= k + 8
  is not. In between the order is free.
* A commit to the message's instrument with w >= k + 8 and b + 8 <= f discards the message's state
  update. One with w >= f + 8 does not. Otherwise the order is free.

Register map
------------

All registers are 32 bits wide at 4-byte aligned byte addresses. Address bits 1:0 are ignored. A
write needs ``wstrb`` = 0xF. The table lists every implemented address, and an access to any other
address gets SLVERR. Bits that a register's row does not list read as 0 and ignore writes. A read
of ``CTX_ARM`` or ``RESYNC`` returns 0. `Responses`_ lists every SLVERR case.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00000
     - ``ID``
     - RO
     - 0x4B570001
     - block identifier and version
   * - 0x00004
     - ``BUILD0``
     - RO
     - 
     - trees [7:0], depth [11:8], features [23:16], latency [31:24]
   * - 0x00008
     - ``BUILD1``
     - RO
     - 
     - comparators [15:0], instruments [31:16]
   * - 0x00010
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - ``SWAPPED`` [0], ``ARM_FAILED`` [1], ``RETRACT`` [2], ``LOG_DROP`` [3], ``LINE_DOWN_A`` [4],
       ``LINE_DOWN_B`` [5]
   * - 0x00014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x00020
     - ``FRAME_HDR``
     - RW
     - 0
     - ``HDR_LEN`` [7:0]
   * - 0x00024
     - ``FRAME_LEN``
     - RW
     - 0x00000300
     - ``LEN_ADJUST`` [31:16], ``LEN_BIG_ENDIAN`` [9], ``LEN_WIDE`` [8], ``LEN_OFFSET`` [3:0]
   * - 0x00028
     - ``TYPE_OFFSET``
     - RW
     - 0x2
     - ``TYPE_OFFSET`` [3:0]
   * - 0x00030
     - ``LINE_CTRL``
     - RW
     - 0x1
     - ``ENABLE_A`` [0], ``ENABLE_B`` [1]
   * - 0x00034
     - ``SEQUENCE_FIELD``
     - RW
     - 0
     - ``OFFSET`` [7:0], ``WIDE`` [8] (0 four bytes, 1 eight bytes), ``BIG_ENDIAN`` [9]
   * - 0x00038
     - ``IDLE_LIMIT``
     - RW
     - 0
     - idle limit in cycles [31:0]; 0 never sets ``DOWN``, and the idle counts run on
   * - 0x0003C
     - ``RESYNC``
     - WO
     - 
     - one bit per channel [15:0]; a set bit unseeds the channel's window
   * - 0x00040
     - ``LINE_STATUS``
     - RO
     - 0
     - ``DOWN_A`` [0], ``DOWN_B`` [1], ``LEAD`` [4] (0 line A, 1 line B), ``SEEDED`` [31:16] (one
       bit per channel)
   * - 0x00044
     - ``LONGEST_WAIT``
     - RW
     - 0
     - largest wait of a delayed frame in cycles [31:0]; a write of any value clears it
   * - 0x00080 + 4k
     - ``NEWEST[k]``
     - RO
     - 0
     - low 32 bits of the newest accepted number of channel k, k = 0 to 15
   * - 0x00100 + 8k
     - ``FILTER[k].CFG``
     - RW
     - 0
     - ``ENABLE`` [31], ``PORT_ENABLE`` [17], ``GROUP_ENABLE`` [16], ``PORT`` [15:0]
   * - 0x00104 + 8k
     - ``FILTER[k].GROUP``
     - RW
     - 0
     - IPv4 address [31:0]
   * - 0x00200
     - ``CTX_STATUS``
     - RO
     - 0
     - ``STATE`` [1:0] (0 ``IDLE``, 1 ``SCANNING``, 2 ``DRAINING``), ``ACTIVE`` [2], ``MODEL_VALID``
       [3], ``SWAPPED`` [4], ``FAILED`` [5], ``FAIL_CODE`` [11:8]
   * - 0x00204
     - ``CTX_CRC_EXPECT``
     - RW
     - 0
     - expected CRC-32
   * - 0x00208
     - ``CTX_ARM``
     - WO
     - 
     - ``ARM`` [0]
   * - 0x0020C
     - ``CTX_SWAP_SEQ``
     - RO
     - 0
     - sequence number of the first message of the newest context [28:0]
   * - 0x00210
     - ``CTX_CRC_SEEN``
     - RO
     - 0
     - CRC-32 computed by the last scan
   * - 0x00400 + 8n
     - ``COUNTER[n].LO``
     - RO
     - 0
     - counter bits 31:0; the read also copies bits 63:32 to the snapshot
   * - 0x00404 + 8n
     - ``COUNTER[n].HI``
     - RO
     - 0
     - the snapshot taken by the latest ``LO`` read of any counter
   * - 0x01000 + 16i
     - ``INST_CAM[i].KEY_LO``
     - RW
     - 
     - write: staging key [31:0]; read: entry key [31:0]
   * - 0x01004 + 16i
     - ``INST_CAM[i].KEY_HI``
     - RW
     - 
     - write: staging key [63:32]; read: entry key [63:32]
   * - 0x01008 + 16i
     - ``INST_CAM[i].CTRL``
     - RW
     - 0
     - ``COMMIT`` [0] (write only), ``VALID`` [1], ``CLEAR_STATE`` [2] (write only)
   * - 0x03000 + 8i
     - ``INST_ACT[i].BUY``
     - RW
     - 
     - signed buy threshold [21:0], read sign-extended to 32 bits
   * - 0x03004 + 8i
     - ``INST_ACT[i].SELL``
     - RW
     - 
     - signed sell threshold [21:0], read sign-extended to 32 bits
   * - 0x20000 + 4w
     - ``SHADOW[w]``
     - RW
     - 
     - word w of the shadow image, w = 0 to 6143

Counters are 64 bits and never wrap in practice. Reading ``LO`` and then ``HI`` of one counter gives
a consistent 64-bit value.

.. list-table:: Counters
   :header-rows: 1

   * - n
     - Name
     - Counts
   * - 0
     - ``RX_FRAMES``
     - frames (last beats) received
   * - 1
     - ``RX_DISCARDED``
     - frames discarded by parsing
   * - 2
     - ``RX_FILTERED``
     - datagrams rejected by the filter
   * - 3
     - ``RX_TRUNCATED``
     - datagrams that pass the filter and whose frame ended before the UDP length, on either line
       whatever their verdict
   * - 4
     - ``RX_FCS_ERRORS``
     - frames whose last beat had the FCS-error flag
   * - 5
     - ``MSG_ACCEPTED``
     - accepted messages
   * - 6
     - ``MSG_REJECTED``
     - rejections in delineation (short remnant, short length, ninth message)
   * - 7, 8, 9
     - ``DEC_PASS``, ``DEC_BUY``, ``DEC_SELL``
     - decision records by action
   * - 10
     - ``FLAGGED_PASS``
     - flagged-pass records
   * - 11
     - ``DROP_NO_MODEL``
     - drops, no model
   * - 12
     - ``DROP_UNKNOWN_TYPE``
     - drops, unknown type
   * - 13
     - ``DROP_NO_KEY``
     - drops, no key
   * - 14
     - ``DROP_CAM_MISS``
     - drops, CAM miss
   * - 15
     - ``DROP_FCS``
     - outcomes suppressed by an FCS error
   * - 16
     - ``RETRACTS``
     - retract records
   * - 17
     - ``SWAPS``
     - successful ARMs
   * - 18
     - ``FIELD_OVERFLOW``
     - fields without a lane, in messages with a valid model and a known type
   * - 19
     - ``FEATURE_OVERFLOW``
     - features without a lane, in messages with a valid model and a known type
   * - 20
     - ``LOG_DROPS``
     - records not copied to the log because its FIFO was full
   * - 21 + 6x
     - ``LINE_ACCEPTED``
     - copies of line x judged new (x = 0 for line A, 1 for line B)
   * - 22 + 6x
     - ``LINE_DUPLICATE``
     - copies of line x judged duplicate, and waiting copies of line x dropped because their number
       was already received
   * - 23 + 6x
     - ``LINE_STALE``
     - copies of line x judged stale, and waiting copies of line x dropped because their number was
       older than the window
   * - 24 + 6x
     - ``LINE_OVERFLOW``
     - dual-line frames of line x dropped because its buffer was full, and those that reached their
       97th beat
   * - 25 + 6x
     - ``LINE_CUT``
     - frames of line x preempted by the leading line after at least one of their beats entered the
       merged stream
   * - 26 + 6x
     - ``LINE_DELAYED``
     - frames of line x judged new after being played from the buffer
   * - 33 + k
     - ``LOST[k]``
     - numbers of channel k that left its window without a copy accepted on either line

The counters from 21 on count only dual-line frames (see `Second line`_). In single-line mode they
stay unchanged.

AXI4-Lite access
~~~~~~~~~~~~~~~~

The slave holds one write address, one write data and one read address. ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are high whenever the matching holding register is empty,
so an address and its data can arrive in either order and any time apart. The registers serve one
access at a time, in this order:

* A write is executed once its address and data are both held and the response of the previous
  write has been transferred.
* A read is executed once its address is held and the response of the previous read has been
  transferred.
* When a write and a read can both be executed in the same cycle, the write goes first.

A write that waits behind a held response keeps its address and data, so ``s_axil_awready`` and
``s_axil_wready`` stay low until ``s_axil_bready`` takes the earlier response. A read can be
executed while a write waits in this way and then returns the value from before that write. A held
read response never blocks a write, and a held write response never blocks a read. Every response
stays on the bus, unchanged, until it is taken.

For a read and a write of one address, the read returns the written value when its address is
transferred at or after the edge at which the write's address and data have both been transferred,
and the responses of all earlier writes have been transferred by that edge. It returns the old value
when its response is transferred before the write's address or data. Otherwise the order is free.

Responses
~~~~~~~~~

Every access gets OKAY except those in the table, which get SLVERR. A refused write changes nothing,
and a refused read returns 0.

.. list-table::
   :header-rows: 1

   * - Access
     - Response
   * - a read or write of an address that the map does not list, including the fourth word of
       each ``INST_CAM`` entry (0x0100C + 16i)
     - SLVERR
   * - a write with ``wstrb`` other than 0xF, to any address
     - SLVERR
   * - a write of a read-only register (``ID``, ``BUILD0``, ``BUILD1``, ``LINE_STATUS``,
       ``NEWEST[k]``, ``CTX_STATUS``, ``CTX_SWAP_SEQ``, ``CTX_CRC_SEEN``, ``COUNTER[n]``)
     - SLVERR
   * - while ``CTX_STATUS.STATE`` is not ``IDLE``: a read or write of ``SHADOW``, a write of
       ``CTX_CRC_EXPECT``, a write of ``CTX_ARM`` (a second ARM) whatever bit 0 holds
     - SLVERR
   * - in ``IDLE``: a write of ``CTX_ARM`` with bit 0 clear
     - OKAY, no effect

The state that counts is the one when the access is executed. An ARM write moves ``STATE`` to
``SCANNING`` before its own response, so every access executed after that response sees it.

Log stream
----------

Every record transferred on ``m_dec``, retracts included, is written at the same edge into a
16-entry FIFO that drains to ``m_log``. If the FIFO is full at that edge, the copy is dropped,
``LOG_DROPS`` counts one and the ``LOG_DROP`` interrupt is raised. The FIFO is full when it holds
16 records before that edge, and a record leaving on ``m_log`` at the same edge does not make room.
The log keeps record order.

Interrupt
---------

``IRQ_STATUS`` bits are set by their events (a swap completing, an ARM failing, a retract record,
a dropped log copy, a line going down) and cleared by writing 1. ``LINE_DOWN_A`` and
``LINE_DOWN_B`` are set when the ``DOWN`` bit of their line rises. Clearing the interrupt bit leaves
``DOWN`` as it is, and the bit is set again only after the line has come back and gone down once
more. An event in the same cycle as the clearing write
leaves the bit set. ``irq`` is high while any enabled status bit is set.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - AXI4-Lite read and write of one address
     - as given in `AXI4-Lite access`_; a write and a read that could both be executed in one
       cycle go write first
   * - ``INST_CAM`` commit and a lookup of that entry, ``INST_ACT`` write and a lookup of that entry
     - as given in `Live tables`_; inside the stated windows the order is free, but a lookup
       always sees one whole entry, old or new
   * - two commits to one entry during one message
     - the message's state update is discarded
   * - counter read and an increment in the same cycle
     - the read returns the value before the increment
   * - shadow write and ``CTX_ARM``
     - a shadow write executed before the ARM write is scanned; once ``STATE`` leaves ``IDLE``,
       shadow writes get SLVERR
   * - second ``CTX_ARM`` before ``SWAPPED`` or failure
     - SLVERR, no effect
   * - ``IRQ_STATUS`` clear and a new event in the same cycle
     - the bit stays set
   * - record due and log FIFO full
     - the record still leaves on ``m_dec``; only the copy is dropped
   * - first beats of both lines at one edge, stream free
     - the leading line's frame passes through and the other waits. When a frame of the leading
       line waits, the leading line's new frame waits behind it, and the other line's frame passes
       through unless a frame of its own line waits.
   * - waiting frames on both lines when a play can start
     - the leading line's frames go first, as given in rule 1 of `Merged stream`_
   * - a first beat at the edge at which a waiting frame starts playing
     - the play goes first and the new frame finds the stream held. It waits or, as a dual-line
       frame of the leading line meeting a played frame of the other line, preempts the play, which
       then had no beat in the stream and is not counted in ``LINE_CUT``.
   * - a first beat in the edge after the stream became free, while an earlier frame of its own
       line waits
     - the new frame waits behind the earlier one
   * - a first beat of the leading line at the sequence-beat edge of the other line's holder
     - preemption, because the holder is not judged yet
   * - a first beat of the leading line at the holder's verdict edge or later
     - no preemption. A holder judged new keeps the stream and the new frame waits. A holder judged
       duplicate or stale has already left, and the new frame meets a free stream.
   * - a last beat that moves the lead, captured at edge f, and a first beat of either line at edge
       f + 1 or earlier, or a play that starts at edge f + 2 or earlier
     - the first beat is decided, and the play ordered, with the old lead
   * - ``RESYNC`` of channel k and a verdict of channel k at about the same time
     - a write whose response is transferred at edge b unseeds the channel for every verdict at
       edge b + 4 or later, and not for a verdict at or before the edge at which its data was
       transferred. In between the order is free, and the verdict sees either the whole old window
       or the unseeded channel.
   * - ``RESYNC`` of channel k and the sequence beat at the port of a frame of channel k
     - the lead note of that frame may see either window state
   * - ``LINE_CTRL`` write during a frame on a line
     - the frame is finished under the setting its line sampled at its first beat, and the new
       setting applies from the line's next first beat, with the timing of `Lines and modes`_
   * - ``LINE_CTRL`` write that clears the enable of a line with waiting frames
     - as given in `Lines and modes`_, from the edge v - 1 at which the write takes effect
   * - ``LINE_CTRL`` write that enables the second line and a verdict at about the same time
     - as for ``RESYNC`` of every channel
   * - errored last beat of a copy judged new and the verdict of its twin
     - never at one edge. The twin enters the stream only after the copy has left it, and is judged
       with the mark already cleared, so it is new.
   * - errored last beat of a waiting frame and the start of its play
     - as given in rule 7 of `Merged stream`_
   * - a waiting frame whose number is already received and the start of its play at one edge
     - the drop of rule 8 of `Merged stream`_ goes first, and the frame is not played
   * - the end of an accepted copy and the drop of its waiting twin
     - the twin is dropped two edges after the last merged beat of the accepted copy at the
       earliest, which is also the first edge at which it could be played. A copy that ended with
       an FCS error has its mark cleared by then, so its twin is played and judged new.
   * - last beats of both lines at one edge that would each move the lead by rule 1 of `The lead`_
     - the lead does not move
   * - an errored last beat of the leading line's copy and a good last beat of the other line's
       copy of the same number, in either order
     - the lead moves two edges after the later of the two, by rule 2 of `The lead`_
   * - an errored last beat of the leading line's copy and the sequence beat or the release of the
       other line's copy of the same number held in its buffer
     - the lead moves as given in rule 3 of `The lead`_, from two edges after the later of the
       errored last beat and the sequence beat, if the copy is still held after the edge before
   * - a first beat while the other line's frame holds the stream in single-line mode
     - the new frame is in dual-line mode and waits, because a single-line frame is never
       preempted
   * - a played frame found to have no channel
     - it leaves the stream as given in rule 6 of `Merged stream`_
   * - buffer release and a first beat of that line
     - as given in `Buffers`_
   * - idle limit reached and a first beat of that line at about the same edge
     - as given in `Line health`_. For a first beat captured at edge f, ``DOWN`` is set at f if the
       count reaches the limit at f, and is then cleared at f + 1. It is not set at f + 1, because
       the count restarts there.
   * - ``LONGEST_WAIT`` write and a new largest wait at the same edge
     - the order is free. The register holds 0 or the new wait afterwards.
   * - read of ``NEWEST[k]`` or ``LINE_STATUS`` and a change of the same edge
     - the read returns the value before or after the change
