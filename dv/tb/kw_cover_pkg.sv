// Test plan cover points

package kw_cover_pkg;

  // Outcome kinds in order of precedence
  typedef enum int {
    OUTCOME_FCS,
    OUTCOME_NO_MODEL,
    OUTCOME_UNKNOWN_TYPE,
    OUTCOME_NO_KEY,
    OUTCOME_CAM_MISS,
    OUTCOME_FLAGGED,
    OUTCOME_DECISION
  } kw_outcome_e;

  class kw_cover;
    // Sampled values
    int alignment;
    int type_offset;
    int outcome;
    bit shared_beat;
    int spacing;
    bit split_datagram;
    bit context_changed;
    int skipped_frame;
    bit truncated;
    bit triggered;
    int feature_range;
    int score_range;
    bit feature_present;
    bit went_right;
    bit update_discarded;
    bit clear_state;
    int early_records;
    int suppressed;
    bit drops_inside_span;
    int log_dropped;
    int arm_code;
    int record_kind;
    int record_action;
    int record_context;
    int line;
    int verdict;
    bit passed;
    bit played;
    bit cut;
    bit cut_at_verdict;
    bit delayed;
    bit overflow;
    int drop;
    int release_kind;
    bit lead;
    bit twin_errored;
    int held_end;
    bit held_read;
    bit held_late;

    // Run history
    int last_frame;
    int last_trigger_beat;
    int context_frame;
    int context_last;
    int beat_frame;
    int beat_last;
    int beat_context;
    longint update_end[int];

    covergroup cg_start;
      cp_alignment: coverpoint alignment {bins byte_offset[] = {[0 : 15]};}
      cp_type_offset: coverpoint type_offset {
        bins zero = {0};
        bins later = {[1 : 15]};
      }
      x_alignment_type_offset: cross cp_alignment, cp_type_offset;
    endgroup

    covergroup cg_outcome;
      cp_outcome: coverpoint outcome {
        bins fcs_suppressed = {OUTCOME_FCS};
        bins no_model = {OUTCOME_NO_MODEL};
        bins unknown_type = {OUTCOME_UNKNOWN_TYPE};
        bins no_key = {OUTCOME_NO_KEY};
        bins cam_miss = {OUTCOME_CAM_MISS};
        bins flagged_pass = {OUTCOME_FLAGGED};
        bins decision = {OUTCOME_DECISION};
      }
    endgroup

    covergroup cg_shared_beat;
      cp_shared_beat: coverpoint shared_beat {bins trigger_and_next_field = {1};}
    endgroup

    // Cycles from the earlier update's last beat to the later key beat
    covergroup cg_same_instrument;
      cp_spacing: coverpoint spacing {
        bins cycles[] = {[0 : 8]};
        bins longer = {[9 : $]};
      }
    endgroup

    covergroup cg_swap_in_datagram;
      cp_split: coverpoint split_datagram {bins both_contexts = {1};}
    endgroup

    // Two messages in one beat, the second of the same or of the new context
    covergroup cg_swap_in_beat;
      cp_changed: coverpoint context_changed {
        bins same_context = {0};
        bins new_context = {1};
      }
    endgroup

    // What came between the last message of the old context and the first of the new
    covergroup cg_swap_after_reject;
      cp_skipped: coverpoint skipped_frame {
        bins nothing = {0};
        bins filtered = {1};
        bins discarded = {2};
      }
    endgroup

    covergroup cg_truncated;
      cp_truncated: coverpoint truncated {
        bins whole = {0};
        bins cut = {1};
      }
      cp_triggered: coverpoint triggered {
        bins no_trigger = {0};
        bins trigger = {1};
      }
      x_truncated_triggered: cross cp_truncated, cp_triggered;
    endgroup

    covergroup cg_saturation;
      cp_feature: coverpoint feature_range {
        bins low = {-1};
        bins in_range = {0};
        bins high = {1};
      }
    endgroup

    covergroup cg_score;
      cp_score: coverpoint score_range {
        bins low = {-1};
        bins in_range = {0};
        bins high = {1};
      }
    endgroup

    covergroup cg_default_direction;
      cp_present: coverpoint feature_present {
        bins missing = {0};
        bins present = {1};
      }
      cp_right: coverpoint went_right {
        bins left = {0};
        bins right = {1};
      }
      x_present_right: cross cp_present, cp_right;
    endgroup

    covergroup cg_cam_rewrite;
      cp_discarded: coverpoint update_discarded {
        bins kept = {0};
        bins discarded = {1};
      }
    endgroup

    // Held updates of one instrument at their frame's last beat: applied, dropped for an FCS error,
    // or dropped for a CAM commit, and whether a later message of the frame read them
    covergroup cg_held_update;
      cp_end: coverpoint held_end {
        bins committed = {0};
        bins discarded_fcs = {1};
        bins discarded_commit = {2};
      }
      cp_read: coverpoint held_read {
        bins unread = {0};
        bins read_in_frame = {1};
      }
      x_end_read: cross cp_end, cp_read;
      cp_late: coverpoint held_late {bins commit_after_message_end = {1};}
    endgroup

    covergroup cg_commit;
      cp_clear: coverpoint clear_state {
        bins keep_state = {0};
        bins clear_state = {1};
      }
    endgroup

    covergroup cg_retract;
      cp_early: coverpoint early_records {
        bins none = {0};
        bins one = {1};
        bins several = {[2 : $]};
      }
      cp_suppressed: coverpoint suppressed {
        bins none = {0};
        bins some = {[1 : $]};
      }
      cp_drops_inside: coverpoint drops_inside_span {bins drops_inside = {1};}
    endgroup

    covergroup cg_log;
      cp_dropped: coverpoint log_dropped {
        bins none = {0};
        bins some = {[1 : $]};
      }
    endgroup

    covergroup cg_arm;
      cp_code: coverpoint arm_code {
        bins success = {0};
        bins crc = {1};
        bins pool = {2};
        bins type_rule = {3};
      }
    endgroup

    covergroup cg_record;
      cp_kind: coverpoint record_kind {
        bins decision = {0};
        bins flagged = {1};
        bins retract = {2};
      }
      cp_action: coverpoint record_action {
        bins pass = {0};
        bins buy = {1};
        bins sell = {2};
      }
      cp_context: coverpoint record_context {
        bins context0 = {0};
        bins context1 = {1};
      }
    endgroup

    // Frames of a line in dual-line mode, by verdict (0 no channel, 1 new, 2 duplicate, 3 stale,
    // -1 none of these)
    covergroup cg_line_verdict;
      cp_line: coverpoint line {
        bins line_a = {0};
        bins line_b = {1};
      }
      cp_verdict: coverpoint verdict {
        bins no_channel = {0};
        bins new_copy = {1};
        bins duplicate = {2};
        bins stale = {3};
      }
      x_line_verdict: cross cp_line, cp_verdict;
    endgroup

    // How a frame of each line used the merged stream
    covergroup cg_line_merge;
      cp_line: coverpoint line {
        bins line_a = {0};
        bins line_b = {1};
      }
      cp_passed: coverpoint passed {bins pass_through = {1};}
      cp_played: coverpoint played {bins played = {1};}
      cp_cut: coverpoint cut {bins preempted = {1};}
      cp_cut_at_verdict: coverpoint cut_at_verdict {bins cut_at_verdict = {1};}
      cp_delayed: coverpoint delayed {bins delayed = {1};}
      cp_overflow: coverpoint overflow {bins overflow = {1};}
      x_line_passed: cross cp_line, cp_passed;
      x_line_played: cross cp_line, cp_played;
      x_line_cut: cross cp_line, cp_cut;
      x_line_cut_at_verdict: cross cp_line, cp_cut_at_verdict;
      x_line_delayed: cross cp_line, cp_delayed;
      x_line_overflow: cross cp_line, cp_overflow;
    endgroup

    // How a dual-line frame of each line left without being accepted, other than at its verdict
    covergroup cg_line_drop;
      cp_line: coverpoint line {
        bins line_a = {0};
        bins line_b = {1};
      }
      cp_drop: coverpoint drop {
        bins buffer_full = {1};
        bins beat_97 = {2};
        bins already_received = {3};
        bins errored_waiting = {4};
      }
      x_line_drop: cross cp_line, cp_drop;
    endgroup

    // A dual-line frame counted in LINE_OVERFLOW at a 97th beat after its release, by how it was
    // released (1 judged new while passing through, 2 cut at its verdict, 3 dropped waiting as
    // already received)
    covergroup cg_line_released_overflow;
      cp_line: coverpoint line {
        bins line_a = {0};
        bins line_b = {1};
      }
      cp_release: coverpoint release_kind {
        bins judged_new = {1};
        bins cut_at_verdict = {2};
        bins already_received = {3};
      }
      x_line_release: cross cp_line, cp_release;
    endgroup

    covergroup cg_lead_change;
      cp_lead: coverpoint lead {
        bins to_a = {0};
        bins to_b = {1};
      }
    endgroup

    // A twin held while its first copy ended errored, then played
    covergroup cg_held_twin;
      cp_errored: coverpoint twin_errored {
        bins ends_good = {0};
        bins ends_errored = {1};
      }
    endgroup

    covergroup cg_line_down;
      cp_line: coverpoint line {
        bins line_a = {0};
        bins line_b = {1};
      }
    endgroup

    function new();
      cg_line_verdict = new();
      cg_line_merge = new();
      cg_line_drop = new();
      cg_line_released_overflow = new();
      cg_lead_change = new();
      cg_held_twin = new();
      cg_line_down = new();
      cg_start = new();
      cg_outcome = new();
      cg_shared_beat = new();
      cg_same_instrument = new();
      cg_swap_in_datagram = new();
      cg_swap_in_beat = new();
      cg_swap_after_reject = new();
      cg_truncated = new();
      cg_saturation = new();
      cg_score = new();
      cg_default_direction = new();
      cg_cam_rewrite = new();
      cg_commit = new();
      cg_held_update = new();
      cg_retract = new();
      cg_log = new();
      cg_arm = new();
      cg_record = new();
      last_frame = -1;
      context_frame = -1;
      beat_frame = -1;
    endfunction
  endclass

  kw_cover cover_handle;

  // Samples are skipped while set, for model runs that only plan stimulus
  bit cover_muted;

  function automatic kw_cover cov();
    if (cover_handle == null) cover_handle = new();
    return cover_handle;
  endfunction

  // Model events

  function automatic void cover_start(int unsigned start, int unsigned type_offset);
    kw_cover c = cov();
    if (cover_muted) return;
    c.alignment = int'(start % 16);
    c.type_offset = int'(type_offset);
    c.cg_start.sample();
  endfunction

  function automatic void cover_outcome(kw_outcome_e outcome);
    kw_cover c = cov();
    if (cover_muted) return;
    c.outcome = outcome;
    c.cg_outcome.sample();
  endfunction

  // Context of each accepted message, -1 without a model
  function automatic void cover_context(int frame, int context_id);
    kw_cover c = cov();
    if (cover_muted) return;
    if (c.context_frame == frame && c.context_last != context_id) begin
      c.split_datagram = 1;
      c.cg_swap_in_datagram.sample();
    end
    c.context_frame = frame;
    c.context_last = context_id;
  endfunction

  // First and last beat of each accepted message with its context, -1 without a model
  function automatic void cover_message_beats(int frame, int first_beat, int last_beat, int context_id);
    kw_cover c = cov();
    if (cover_muted) return;
    if (c.beat_frame == frame && c.beat_last == first_beat && c.beat_context >= 0 && context_id >= 0) begin
      c.context_changed = c.beat_context != context_id;
      c.cg_swap_in_beat.sample();
    end
    c.beat_frame = frame;
    c.beat_last = last_beat;
    c.beat_context = context_id;
  endfunction

  // First message of a new context, with the kind of frame (0 none, 1 filtered, 2 discarded) that
  // came last since the message before it
  function automatic void cover_swap_message(int skipped);
    kw_cover c = cov();
    if (cover_muted) return;
    c.skipped_frame = skipped;
    c.cg_swap_after_reject.sample();
  endfunction

  // Beats are counted from the start of the frame, -1 when absent
  function automatic void cover_beats(int frame, int first_field_beat, int trigger_beat);
    kw_cover c = cov();
    if (cover_muted) return;
    if (c.last_frame == frame && c.last_trigger_beat >= 0 && first_field_beat == c.last_trigger_beat) begin
      c.shared_beat = 1;
      c.cg_shared_beat.sample();
    end
    c.last_frame = frame;
    c.last_trigger_beat = trigger_beat;
  endfunction

  function automatic void cover_truncation(bit truncated, bit triggered);
    kw_cover c = cov();
    if (cover_muted) return;
    c.truncated = truncated;
    c.triggered = triggered;
    c.cg_truncated.sample();
  endfunction

  function automatic void cover_feature(int range);
    kw_cover c = cov();
    if (cover_muted) return;
    c.feature_range = range;
    c.cg_saturation.sample();
  endfunction

  function automatic void cover_score(int range);
    kw_cover c = cov();
    if (cover_muted) return;
    c.score_range = range;
    c.cg_score.sample();
  endfunction

  function automatic void cover_node(bit present, bit right);
    kw_cover c = cov();
    if (cover_muted) return;
    c.feature_present = present;
    c.went_right = right;
    c.cg_default_direction.sample();
  endfunction

  // A state update of an instrument, with the edges of its key and last beats
  function automatic void cover_update(int instrument, longint key_edge, longint end_edge, bit discarded);
    kw_cover c = cov();
    if (cover_muted) return;
    c.update_discarded = discarded;
    c.cg_cam_rewrite.sample();
    if (c.update_end.exists(instrument) && key_edge >= c.update_end[instrument]) begin
      c.spacing = int'(key_edge - c.update_end[instrument]);
      c.cg_same_instrument.sample();
    end
    if (!discarded) c.update_end[instrument] = end_edge;
  endfunction

  // Held updates of one instrument when their frame ends, good or errored
  function automatic void cover_held_update(bit good, bit discarded, bit read, bit late);
    kw_cover c = cov();
    if (cover_muted) return;
    c.held_end = discarded ? 2 : good ? 0 : 1;
    c.held_read = read;
    c.held_late = late;
    c.cg_held_update.sample();
  endfunction

  function automatic void cover_commit(bit clear);
    kw_cover c = cov();
    if (cover_muted) return;
    c.clear_state = clear;
    c.cg_commit.sample();
  endfunction

  function automatic void cover_errored_frame(int early, int suppressed, int span);
    kw_cover c = cov();
    if (cover_muted) return;
    c.early_records = early;
    c.suppressed = suppressed;
    c.drops_inside_span = early > 0 && span > early;
    c.cg_retract.sample();
  endfunction

  // Testbench events

  function automatic void cover_log(int dropped);
    kw_cover c = cov();
    if (cover_muted) return;
    c.log_dropped = dropped;
    c.cg_log.sample();
  endfunction

  function automatic void cover_arm(int code);
    kw_cover c = cov();
    if (cover_muted) return;
    c.arm_code = code;
    c.cg_arm.sample();
  endfunction

  // Record fields on m_dec
  function automatic void cover_record(bit [127:0] record);
    kw_cover c = cov();
    if (cover_muted) return;
    c.record_kind = int'(record[1:0]);
    c.record_action = int'(record[4:3]);
    c.record_context = int'(record[2]);
    c.cg_record.sample();
  endfunction

  // Merge events

  // Drop is 0 for none, 1 buffer full at the first beat, 2 the 97th beat, 3 number already
  // received while waiting, 4 errored while waiting
  function automatic void cover_line_frame(int line, int verdict, bit passed, bit played, bit cut, bit cut_at_verdict,
                                           bit delayed, bit overflow, int drop);
    kw_cover c = cov();
    if (cover_muted) return;
    c.line = line;
    c.verdict = verdict;
    c.passed = passed;
    c.played = played;
    c.cut = cut;
    c.cut_at_verdict = cut_at_verdict;
    c.delayed = delayed;
    c.overflow = overflow;
    c.drop = drop;
    c.cg_line_verdict.sample();
    c.cg_line_merge.sample();
    if (drop != 0) c.cg_line_drop.sample();
  endfunction

  function automatic void cover_released_overflow(int line, int kind);
    kw_cover c = cov();
    if (cover_muted) return;
    c.line = line;
    c.release_kind = kind;
    c.cg_line_released_overflow.sample();
  endfunction

  function automatic void cover_lead_change(bit lead);
    kw_cover c = cov();
    if (cover_muted) return;
    c.lead = lead;
    c.cg_lead_change.sample();
  endfunction

  function automatic void cover_twin(bit errored);
    kw_cover c = cov();
    if (cover_muted) return;
    c.twin_errored = errored;
    c.cg_held_twin.sample();
  endfunction

  function automatic void cover_line_down(int line);
    kw_cover c = cov();
    if (cover_muted) return;
    c.line = line;
    c.cg_line_down.sample();
  endfunction

endpackage
