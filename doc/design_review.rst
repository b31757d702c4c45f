Design review
=============

The architecture was reviewed against the requirements before design work. Concrete cases were
worked through it and its budgets were recomputed. Rows 12 to 16 were found later in the
architecture, rows 17 and 18 during timing and proof work, row 19 in the netlists of the
shipped and layout builds, and rows A1 to A5 in the review of the second line before its design
work. Each row gives the failing case,
its severity, the fix now in the design and the test or run named for it. Test names are those of
``dv/tests/tests.txt`` and the unit testbenches in ``dv/unit``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A 16-byte message starting at byte 0 of a beat, or one whose type byte lands in its trigger
       beat, has its trigger in a beat whose type was not known a beat ahead. With a one-beat
       lookahead its record would leave a cycle late or its state-based features would be missing.
     - high
     - No lookahead. A message's first slot is the beat that holds its byte 15, its start is
       registered before that slot, the type is decoded at E1, lane selects at E2, fields and the
       CAM at E3, and "minus state, shift, saturate" is one stage. L stays 10.
     - ``latency_sweep``, ``msgsplit_extract`` unit test
   * - 2
     - Two messages share a beat and need the same comparators or node slots (two types mapping one
       descriptor to one feature, or a swap whose old and new pool maps overlap). One message gets a
       wrong bin and contexts mix.
     - high
     - Slots: from extraction on, each cycle serves exactly one message. A message that starts at
       byte 1 or later is handled from the next beat, with its first partial beat taken from the
       32-byte window.
     - ``shared_beat``, ``swap_rejected`` (bin ``new_context`` of ``cg_swap_in_beat``)
   * - 3
     - A field that ends after the trigger but inside the trigger beat steers the trees at one
       alignment and not at another.
     - high
     - Only fields ending at or before the trigger's end feed features. Later fields feed state
       updates only.
     - ``field_after_trigger``
   * - 4
     - A state-based feature whose field lands in the beat before the key is missing at one alignment
       and present at another.
     - medium
     - A state-based feature whose field ends before the key's end is always missing.
     - ``state_before_key``
   * - 5
     - A message without feature lanes resolves a bank that still holds the directions of message
       m-2.
     - medium
     - Every message's first slot carries a start marker that loads its bank with the defaults.
     - ``no_feature_lanes``
   * - 6
     - ARM on an idle line waits for a message that never comes, and the swap token can land on a
       message of a datagram the filter rejects a cycle later.
     - medium
     - ``kw_ctx`` counts the messages in flight of each context and shows ``SWAPPED`` as soon as
       the old count is zero. The token goes on an accepted message only, and a second ARM while
       pending gets SLVERR.
     - ``swap``, ``swap_rejected`` (bins ``filtered`` and ``discarded`` of
       ``cg_swap_after_reject``), ``ctx`` unit test
   * - 7
     - CAM slot 5 is rewritten from key A to key B while a message for A is in flight. Its update
       lands in B's state and is forwarded to the next B message.
     - high
     - Any commit to a matched index marks the message and its pending write stale, and a stale
       write is discarded and never forwarded (see row 13).
     - ``cam_rewrite``, ``state`` unit test
   * - 8
     - Decision 100, CAM miss 101, decision 102, then an FCS error. A retract of "first 100, count 2"
       leaves 102 standing.
     - medium
     - The retract carries the first sequence number and the span, last minus first plus one.
     - ``retract``
   * - 9
     - A message starting at byte 1 or later is cut by the datagram end in its first beat while the
       previous message triggers in that beat, so two records are due in one cycle.
     - high
     - A message is accepted only with at least 16 present bytes, so at most one outcome arises per
       slot.
     - ``remnant_cut``, ``msgsplit_extract`` unit test
   * - 10
     - At 8 trees and 256 comparators the design is still several hundred thousand cells, and config
       stores written as arrays exceed the flow's 4,096-bit memory limit.
     - high
     - ``make pnr`` lays out unit by unit at reduced sizes from the one configuration struct. Stores
       are per-entry registers, and the large RAMs go through ``kw_ram_1r1w``.
     - ``make pnr``, ``make synth``
   * - 11
     - 1,000 swaps with a fresh model load each are about 18 million cycles, and 30 mutants that each
       rebuild the full design take two hours.
     - medium
     - The swap test alternates two models by rollback and reloads every fiftieth swap. Mutant runs
       may use a reduced build of the same struct and say so.
     - ``swap_under_load``, CI wall time
   * - 12
     - A 31-byte message has two-byte fields ending at offsets 12, 14, 26, 28 and 30, each feeding two
       features. Starting at byte 1 of a shared beat, all ten features fall in one slot and two lose
       their lanes, so the score depends on the alignment.
     - high
     - A slot carries sixteen feature lanes, eight for each wire beat it gathers, and the limit of
       eight features applies per wire beat.
     - ``lane_alignment``
   * - 13
     - Two commits to one CAM entry during one long message (invalidate, then commit a new key with a
       clear) restore a one-bit generation, so the stale update is written and read by the new
       instrument.
     - high
     - No generation bit. A stale flag per in-flight message and pending write is set by any commit
       to its index and never cleared.
     - ``cam_rewrite``, ``state`` unit test
   * - 14
     - A message that has started but is not yet accepted when the context flips keeps the old
       context, while the old context's count is zero, so firmware can overwrite the model it uses.
     - high
     - The context id, sequence number and in-flight count are all taken at acceptance, in the
       message's first slot. A message not yet accepted at the flip takes the new context.
     - ``accept_boundary``
   * - 15
     - A long message matches instrument A, then firmware rewrites ``INST_ACT[5]`` and commits key B to
       entry 5 before the trigger. The decision used B's thresholds.
     - medium
     - ``INST_ACT`` is read with the state words at the key match and held with the message.
     - ``act_in_flight``, ``state`` unit test
   * - 16
     - The architecture did not say whether a message whose record is suppressed by an FCS error updates
       state.
     - medium
     - The updates of a frame take effect only when its last beat arrives without the FCS-error flag,
       so a message of an errored frame never changes state, whether its record left or was
       suppressed (row A2). The no model, unknown type, no key and CAM miss drops update nothing in
       any frame.
     - ``retract``, ``fcs_state``
   * - 17
     - The front end decodes ``beat_t`` in ``kw_ingress`` and the E0 fields of ``split_t`` in
       ``kw_msgsplit`` without a register, but the constraints timed both as registered outputs, so
       a path of about 2.5 ns through ``kw_ingress`` and ``kw_msgsplit`` was timed as two short
       ones.
     - high
     - ``kw_ingress`` decides the payload start, its position and the verdict a beat ahead, and
       ``kw_msgsplit`` sends only registers and the captured beat, so ``beat_t`` and ``split_t``
       keep the registered boundary. The payload end (``beat_end_t``) is still decoded in the capture cycle and is a
       combinational crossing with its own share of the period in ``syn/kw.sdc`` (1,400 ps to
       ``kw_ingress``, 1,380 ps to ``kw_msgsplit``). The three units are also synthesized together
       as ``kw_front``.
     - ``make synth-unit`` of ``kw_ingress``, ``kw_msgsplit``, ``kw_extract`` and ``kw_front``
   * - 18
     - A record and a retract due on the same edge. ``kw_align`` sends the retract and the record is
       lost while it is still counted as a decision.
     - high
     - None needed. A record due at E + 4 has its beat at E - 6. If that beat is in the errored
       frame, the record is suppressed. Otherwise the frame started after E - 6, none of its
       records has left and no retract is due. The proof ``link`` shows this for runs of any
       length.
     - ``retract``, ``random``, proof ``link`` of ``make formal`` (k-induction, depth 12)
   * - 19
     - At the shipped size a few registers drive every tree, comparator or CAM entry: the E6 bins
       and slot of ``kw_binner`` reach all 2,016 node slots and 32 leaf selects, the E4 map and E5
       lanes of ``kw_feature`` reach all 1,024 comparators, the key reaches all 256 CAM entries,
       and the shadow write and readback buses reach every node, pool and leaf entry. Each unit is
       laid out at a build with one tree, 32 comparators and 64 instruments, and the constraints
       drove every port ideally, so neither the layouts nor the synthesis table timed these nets.
     - high
     - One register copy per tree, per group of 32 comparators and per group of 64 CAM entries,
       registered at the same edge, kept through synthesis and asserted equal. The configuration
       paths read back through per-copy answers in three cycles, and writes land within two edges.
       ``syn/kw.sdc`` gives every input a driving cell and every output the load of its far port.
     - ``config_ordering``, unit tests ``binner`` and ``state``, ``make fanout``,
       ``make synth-unit`` of the changed units
   * - A1
     - Identical lines with no skew transfer the sequence beats of datagram N on both ports at one
       edge. Both copies are judged against one window, both are new, and every message of N is
       scored and updates state twice. With a lead change (line B starts N three cycles before
       line A), line A's copy passes through while line B's is judged new in its buffer, so the
       stream carries a copy that is then dropped as a duplicate, and N is lost if line B's copy
       ends with an FCS error.
     - high
     - Only the merged stream is judged. A copy is judged when its sequence beat enters the merged
       stream, so there is at most one verdict per cycle, and arrival order on the ports only moves
       the lead.
     - ``ab_identical``, ``ab_lead_change``, ``ab_edges``, unit test ``arbiter`` (zero skew with
       either line leading, lead changes), proof ``arbiter_window`` of ``make formal`` (a number
       inside the window is judged new at most once)
   * - A2
     - Line A's copy of N passes through, adds 100 to word 3 of instrument 17 and ends with an FCS
       error. Line B's copy is then played and adds 100 again, and the word stays 100 off.
     - high
     - ``kw_state`` holds the updates of a frame as pending writes and writes them to the RAM only
       when the frame's last beat shows a good FCS. Reads forward from pending writes of frames not
       known to be errored. An errored frame never changes state, with one line or two.
     - ``ab_fcs_twin`` (two seeds, state compared word for word), ``ab_fcs_single`` (line B alone),
       ``fcs_state`` (one line)
   * - A3
     - Every line A frame ends with an FCS error while line A keeps the lead, so every datagram
       crosses the merged stream twice, 192 beat cycles for every 177.6 of line time, and line B's
       buffer overflows after a few datagrams and drops good copies.
     - high
     - A waiting copy that has ended with an FCS error is never played, a waiting copy whose number
       is already received is dropped without being played, and the lead moves only to a line whose
       copy of a new number arrived first and ended good. The lead also moves to a line whose copy
       of a number ended good while the leading line's copy of it ended errored, and away from a
       line whose latest errored copy has a twin held in the other line's buffer, which cannot get
       the lead back while the twin is held. Waiting copies of the leading line are played before
       those of the other line, so the good line's copies go ahead and the corrupting line's copies
       are dropped as already received.
     - ``ab_error_burst``, ``ab_fcs_twin``, ``ab_waiting``, unit test ``arbiter`` (errors on the
       leading line at line rate, FCS error on the first copy, a played twin preempted at its
       errored last beat, random seeds)
   * - A4
     - Line A loses N and line B's copy waits in its buffer because line B is not leading, so the
       records of N leave 15 cycles after their trigger beat and the retract 9 cycles after the last
       beat, and a redefinition of E0 would hide it.
     - high
     - E0 stays at the port. A frame of either line that starts while the merged stream is free
       passes through, a duplicate or stale copy is cut at its verdict, and a frame of the leading
       line preempts the other line's frame before its verdict. A waiting copy whose twin was
       accepted is dropped without being played. Only a copy that the other line lost or corrupted,
       or one that meets the other line's frame while the lead moves, is played late, because one
       scoring pipeline cannot take two new frames at once. Such frames are counted in
       ``LINE_DELAYED``, the longest wait is kept in ``LONGEST_WAIT``, and the limit is stated in the
       specification and the known issues.
     - ``ab_loss`` (two seeds), ``ab_identical`` (every record at exactly L), ``ab_lead_change``,
       ``ab_edges``, ``ab_waiting``, ``ab_rate`` (delayed frames and longest wait), unit test
       ``arbiter`` (loss on one line and on both lines)
   * - A5
     - Two multicast channels on filter entries 0 and 1 are numbered near 1,000,000 and near 2,000.
       With one window, channel 1 is always stale, or channel 0 is once channel 1 jumps ahead.
     - medium
     - One window per filter entry, 64 marks behind its newest number, chosen by the filter match.
     - ``ab_channels``, unit test ``arbiter`` (far-apart channels, wrap at 2^32, stale copies,
       resync)

The review estimated the stages E4 to E5, E5 to E6 and E6 to E7 at 2.2 to 2.4 ns of the 2.78 ns
period. These stages are synthesized and timed per unit (``make synth-unit``).
