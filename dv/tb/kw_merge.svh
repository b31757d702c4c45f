// A/B merge reference model

typedef enum int {
  MERGE_UNJUDGED,
  MERGE_NEW,
  MERGE_DUPLICATE,
  MERGE_STALE
} kw_merge_verdict_e;

// Outcome at its port of the frame that carried a line's latest sequence beat
typedef enum int {
  MERGE_OPEN,
  MERGE_GOOD,
  MERGE_ERRORED
} kw_merge_outcome_e;

typedef enum int {
  MERGE_ARRIVING,
  MERGE_IGNORED,
  MERGE_PASSING,
  MERGE_WAITING,
  MERGE_PLAYING,
  MERGE_DONE,
  MERGE_DROPPED
} kw_merge_state_e;

// Where a dual-line frame stands when its 97th beat is captured
typedef enum int {
  MERGE_LIMIT_NONE,
  MERGE_LIMIT_WAITING,
  MERGE_LIMIT_HELD,
  MERGE_LIMIT_RELEASED
} kw_merge_limit_e;

// Per-line counters, indexed as the CNT_LINE_* counters
typedef enum int {
  MERGE_ACCEPTED,
  MERGE_DUPLICATES,
  MERGE_STALES,
  MERGE_OVERFLOWS,
  MERGE_CUTS,
  MERGE_DELAYED,
  MERGE_COUNTERS
} kw_merge_counter_e;

// One frame of one line: the stimulus, then the model's prediction
class kw_merge_frame;
  int unsigned       line;
  int unsigned       id;
  longint            capture[$];
  int                channel;
  int unsigned       sequence_beat;
  bit         [31:0] number;
  bit                fcs_error;
  // Free field for the testbench
  int unsigned       user;

  kw_merge_state_e   state;
  bit                dual;
  kw_merge_verdict_e verdict;
  longint            verdict_edge;
  bit                overflow;
  kw_merge_limit_e   limit_status;
  bit                played;
  bit                buffered;
  longint            pass_start;
  bit                delayed;
  int unsigned       cuts;
  // Preempted once, counted or not, so never preempted again
  bit                preempted;
  int unsigned       passes;
  // Merged edge of every beat of the latest pass, -1 for a beat that has not entered
  longint            merged[$];
  longint            release_low;
  longint            release_high;
  bit                newer_note;
  // Latest pass entered at its first beat (pass-through), and the edge of its last merged beat
  bit                passed;
  longint            end_merged;
  // Dropped while waiting because its number was already received
  bit                received_drop;
  longint            drop_due;

  function new();
    channel = -1;
    state = MERGE_ARRIVING;
    verdict = MERGE_UNJUDGED;
    verdict_edge = -1;
    end_merged = -1;
    drop_due = -1;
    release_low = -1;
    release_high = -1;
    limit_status = MERGE_LIMIT_NONE;
  endfunction

  function int unsigned beats();
    return capture.size();
  endfunction

  function longint first_edge();
    return capture[0];
  endfunction

  function longint last_edge();
    return capture[capture.size()-1];
  endfunction

  // Number known: a channel, and the frame reaches its sequence beat
  function bit numbered();
    return channel >= 0 && sequence_beat < capture.size();
  endfunction

  // Edge at which a frame without a number is known to have none
  function longint unnumbered_edge();
    return capture[sequence_beat < capture.size() ? sequence_beat : capture.size() - 1];
  endfunction

  // Beats of a dual-line frame written into the buffer: those captured before the release, at most
  // limit. A beat captured at the release edge itself counts only in the late view.
  function int unsigned written_beats(int unsigned limit, bit late);
    int unsigned count;

    count = 0;
    foreach (capture[i]) begin
      if (release_low >= 0 && (late ? capture[i] > release_high : capture[i] >= release_low)) break;
      count++;
    end
    return count > limit ? limit : count;
  endfunction

  // Messages of this copy are processed: judged new, or a complete single-line pass
  function bit accepted();
    if (state != MERGE_DONE) return 0;
    return verdict == MERGE_NEW || (!dual && verdict == MERGE_UNJUDGED);
  endfunction

  function longint wait_of(int unsigned beat);
    if (beat >= merged.size() || merged[beat] < 0) return -1;
    return merged[beat] - capture[beat];
  endfunction

  function string describe();
    string error;

    error = "";
    if (fcs_error) error = ", FCS error";
    return $sformatf("line %s frame %0d (channel %0d, number %0d, beats %0d, edges %0d..%0d%s)",
                     line == 0 ? "A" : "B", id, channel, number, capture.size(), first_edge(),
                     last_edge(), error);
  endfunction
endclass

// One beat in the merged stream
class kw_merge_beat;
  kw_merge_frame frame;
  int unsigned   index;
  longint        at;
  bit            first;
  bit            last;
  int unsigned   pass;
endclass

// A waiting frame whose 97th beat arrives at an edge at which a play can start
class kw_merge_limit_play;
  longint        at;
  kw_merge_frame frame;
  // Frame that started playing at this edge, null when the waiting frame was the first candidate
  kw_merge_frame played;
  bit            other_waits;
  bit            own_waits;
  // Lines with a first beat captured at this edge, and those of them that passed through
  bit            [1:0] first_beat;
  bit            [1:0] passed;
endclass

// An ambiguity of the specification that the stimulus reached
class kw_merge_free_order;
  longint at;
  string  what;
endclass

// Cycle-level model of the merge of lines A and B.
// Add every frame with add_frame() before the model reaches its first capture edge, and give
// LINE_CTRL, IDLE_LIMIT, RESYNC and LONGEST_WAIT writes with the edge from which the arbiter acts on them
// (for LINE_CTRL, optionally also the edge v of the idle timers). Then
// call run_until(at). Each frame then holds its verdict, the merged edge of each beat (wait_of)
// and accepted(); beats[] lists the merged stream in order; counters, lost[], newest[], seeded,
// lead, down, longest_wait and down_events[] give the status. Edges are capture edges at the ports.
// free_orders[] lists points where the specification leaves the order free and the model chose.
// limit_plays[] lists the waiting frames whose 97th beat arrived at an edge at which a play could
// start, and a frame's limit_status tells where it stood at its 97th beat.
// A waiting copy dropped because its number was already received has received_drop set, its
// verdict and verdict_edge the edge of the drop, and no merged beat of its own after that.
class kw_merge;
  int unsigned           window;
  int unsigned           channels;
  int unsigned           buffer_beats;
  int unsigned           buffer_frames;
  int unsigned           frame_beats;
  longint                play_delay;
  longint                play_gap;

  // Stimulus
  kw_merge_frame         frames                [$];
  kw_merge_frame         pending               [2]   [$];
  longint                enable_edge           [$];
  bit            [ 1:0]  enable_value          [$];
  longint                timer_edge            [$];
  bit            [ 1:0]  timer_value           [$];
  longint                limit_edge            [$];
  int unsigned           limit_value           [$];
  longint                resync_edge           [$];
  bit            [31:0]  resync_mask           [$];
  longint                wait_clear_edge       [$];

  // Prediction
  kw_merge_beat          beats                 [$];
  kw_merge_free_order    free_orders           [$];
  kw_merge_limit_play    limit_plays           [$];
  longint                down_events           [2]   [$];
  longint                counters              [2]   [MERGE_COUNTERS];
  longint                lost                  [];
  bit            [31:0]  newest                [];
  bit                    seeded                [];
  bit                    marks                 [][];
  bit                    lead;
  bit            [ 1:0]  enable;
  int unsigned           idle_limit;
  bit            [ 1:0]  down;
  longint                down_edge             [2];
  longint                longest_wait;
  int unsigned           lead_moves;
  // Leading first beats that met an unjudged holder preempted before, and first beats that found a
  // frame place only because places are given back out of arrival order
  int unsigned           preemptions_refused;
  int unsigned           places_out_of_order;

  // State of the merge
  longint                now;
  kw_merge_frame         holder;
  longint                holder_last;
  kw_merge_frame         line_frame            [2];
  kw_merge_frame         held                  [2]   [$];
  kw_merge_frame         waiting               [$];
  // Buffered frames of each line from the oldest that may still count, and copies judged new
  // that have not left the stream
  kw_merge_frame         ring                  [2]   [$];
  kw_merge_frame         open_new              [$];
  int unsigned           ring_frames;
  int                    note_channel          [2];
  bit            [31:0]  note_number           [2];
  kw_merge_outcome_e     note_outcome          [2];
  int                    errored_channel       [2];
  bit            [31:0]  errored_number        [2];
  bit                    lead_before;
  longint                idle_start            [2];
  longint                idle_restart          [2];
  bit            [ 1:0]  timed;
  bit                    timer_separate;
  bit                    lead_next;
  bit                    claimed               [2];
  int                    claim_channel         [2];
  bit            [31:0]  claim_number          [2];
  int unsigned           next_id;

  function new(int unsigned window_size = 64, int unsigned channel_count = 16,
               int unsigned beats_per_line = 256, int unsigned frames_per_line = 4);
    window = window_size;
    channels = channel_count;
    buffer_beats = beats_per_line;
    buffer_frames = frames_per_line;
    frame_beats = 96;
    play_delay = 2;
    play_gap = 2;
    lost = new[channel_count];
    newest = new[channel_count];
    seeded = new[channel_count];
    marks = new[channel_count];
    foreach (marks[c]) marks[c] = new[window];
    enable = 2'b01;
    idle_limit = 0;
    next_id = 0;
    reset(0);
  endfunction

  // Reset at an edge: windows, lead, timers and buffers; frames in flight are forgotten
  function void reset(longint at);
    now = at;
    holder = null;
    holder_last = at - 64;
    waiting.delete();
    open_new.delete();
    for (int l = 0; l < 2; l++) begin
      line_frame[l] = null;
      ring[l].delete();
      held[l].delete();
      pending[l].delete();
      note_channel[l] = -1;
      note_number[l] = 0;
      note_outcome[l] = MERGE_OPEN;
      errored_channel[l] = -1;
      errored_number[l] = 0;
      claimed[l] = 0;
      idle_start[l] = at;
      idle_restart[l] = -1;
      down_edge[l] = -1;
      down_events[l].delete();
      for (int k = 0; k < MERGE_COUNTERS; k++) counters[l][k] = 0;
    end
    foreach (lost[c]) begin
      lost[c] = 0;
      newest[c] = 0;
      seeded[c] = 0;
      foreach (marks[c][k]) marks[c][k] = 0;
    end
    lead = 0;
    lead_next = 0;
    lead_before = 0;
    lead_moves = 0;
    preemptions_refused = 0;
    places_out_of_order = 0;
    down = 2'b00;
    timed = 2'b01;
    longest_wait = 0;
    beats.delete();
    free_orders.delete();
    limit_plays.delete();
  endfunction

  // Settings, from the edge at which the arbiter acts on them
  // LINE_CTRL: frames sample the enables from edge at. With timer_at, the edge v of the write, a line
  // that the write enables restarts its idle count at v - 1 and one that it disables stops at v;
  // without it, the idle timers follow the enables at edge at.
  function void set_enable(longint at, bit [1:0] value, longint timer_at = -1);
    enable_edge.push_back(at);
    enable_value.push_back(value);
    if (timer_at >= 0) begin
      timer_separate = 1;
      timer_edge.push_back(timer_at);
      timer_value.push_back(value);
    end
  endfunction

  // The idle counts of the enabled lines restart at the release of the internal reset
  function void set_reset_release(longint at);
    for (int l = 0; l < 2; l++) idle_start[l] = at;
  endfunction

  function void set_idle_limit(longint at, int unsigned value);
    limit_edge.push_back(at);
    limit_value.push_back(value);
  endfunction

  function void resync(longint at, bit [31:0] mask);
    resync_edge.push_back(at);
    resync_mask.push_back(mask);
  endfunction

  function void clear_longest_wait(longint at);
    wait_clear_edge.push_back(at);
  endfunction

  // Add a frame of a line; capture holds the capture edge of every beat, channel is -1 for none
  function kw_merge_frame add_frame(int unsigned line, longint capture[$], int channel,
                                    int unsigned sequence_beat, bit [31:0] number, bit fcs_error);
    kw_merge_frame frame;
    int            position;

    frame = new();
    frame.line = line;
    frame.id = next_id++;
    frame.capture = capture;
    frame.channel = channel;
    frame.sequence_beat = sequence_beat;
    frame.number = number;
    frame.fcs_error = fcs_error;
    foreach (capture[i]) frame.merged.push_back(-1);
    if (capture[0] <= now) $fatal(1, "kw_merge: %s added after its first edge", frame.describe());
    for (int i = 1; i < capture.size(); i++) begin
      if (capture[i] <= capture[i-1]) $fatal(1, "kw_merge: %s has beats out of order", frame.describe());
    end

    // Keep the line's frames in edge order
    position = 0;
    while (position < pending[line].size() && pending[line][position].first_edge() < capture[0]) begin
      position++;
    end
    if (position > 0 && pending[line][position-1].last_edge() >= capture[0] ||
        position < pending[line].size() &&
        pending[line][position].first_edge() <= frame.last_edge()) begin
      $fatal(1, "kw_merge: %s overlaps another frame of its line", frame.describe());
    end
    pending[line].insert(position, frame);
    frames.push_back(frame);
    return frame;
  endfunction

  // Sequence beat index from the payload start and the field's place
  static function int unsigned sequence_beat_of(int unsigned payload_start, int unsigned offset,
                                                bit wide);
    int unsigned field_end;
    int unsigned payload_beat;

    field_end = payload_start + offset + (wide ? 8 : 4) - 1;
    payload_beat = payload_start / 16;
    return (field_end / 16 > payload_beat + 1) ? field_end / 16 : payload_beat + 1;
  endfunction

  // Serial distance of a number from the channel's newest
  function int distance(int channel, bit [31:0] number);
    return int'(number - newest[channel]);
  endfunction

  function bit is_newer(int channel, bit [31:0] number);
    return !seeded[channel] || distance(channel, number) > 0;
  endfunction

  function bit [31:0] seeded_mask();
    bit [31:0] mask = '0;
    foreach (seeded[c]) mask[c] = seeded[c];
    return mask;
  endfunction

  function void note_free(string what);
    kw_merge_free_order item = new();
    item.at = now;
    item.what = what;
    free_orders.push_back(item);
  endfunction

  // Judge a copy against its window
  function void judge(kw_merge_frame frame);
    int c;
    int d;

    c = frame.channel;
    frame.verdict_edge = now + 1;
    if (!seeded[c]) begin
      frame.verdict = MERGE_NEW;
      seeded[c] = 1;
      newest[c] = frame.number;
      foreach (marks[c][k]) marks[c][k] = 1;
    end else begin
      d = distance(c, frame.number);
      if (d > 0) begin
        longint missing;

        frame.verdict = MERGE_NEW;
        missing = 0;
        for (int k = int'(window) - 1; k >= 0; k--) begin
          if (k + d >= window && !marks[c][k]) missing++;
        end
        if (d > int'(window)) missing += longint'(d) - longint'(window);
        for (int k = int'(window) - 1; k >= 0; k--) begin
          marks[c][k] = (k >= d) ? marks[c][k-d] : 1'b0;
        end
        marks[c][0] = 1;
        newest[c] = frame.number;
        lost[c] += missing;
      end else if (d > -int'(window)) begin
        if (marks[c][-d]) frame.verdict = MERGE_DUPLICATE;
        else begin
          frame.verdict = MERGE_NEW;
          marks[c][-d] = 1;
        end
      end else begin
        frame.verdict = MERGE_STALE;
      end
    end
    case (frame.verdict)
      MERGE_NEW: begin
        open_new.push_back(frame);
        counters[frame.line][MERGE_ACCEPTED]++;
        if (frame.played) begin
          frame.delayed = 1;
          counters[frame.line][MERGE_DELAYED]++;
          if (frame.wait_of(frame.sequence_beat) > longest_wait) longest_wait = frame.wait_of(frame.sequence_beat);
        end
      end
      MERGE_DUPLICATE: counters[frame.line][MERGE_DUPLICATES]++;
      default: counters[frame.line][MERGE_STALES]++;
    endcase
  endfunction

  // Clear the mark of an errored copy that was judged new
  function void clear_mark(kw_merge_frame frame);
    int d;

    d = distance(frame.channel, frame.number);
    if (d <= 0 && d > -int'(window)) marks[frame.channel][-d] = 0;
  endfunction

  // End the holder's pass at its latest merged beat
  function void close_pass(longint last_edge);
    if (beats.size() > 0 && beats[$].frame == holder) beats[$].last = 1;
    holder_last = last_edge;
    holder = null;
  endfunction

  function void release_frame(kw_merge_frame frame, longint low, longint high);
    frame.release_low = low;
    frame.release_high = high;
    for (int i = 0; i < held[frame.line].size(); i++) begin
      if (held[frame.line][i] == frame) begin
        held[frame.line].delete(i);
        break;
      end
    end
    for (int i = 0; i < waiting.size(); i++) begin
      if (waiting[i] == frame) begin
        waiting.delete(i);
        break;
      end
    end
  endfunction

  // Occupancy of a line at a first beat: the frames still held, and the ring of beats from the
  // oldest of them to the latest beat written, released frames in between included
  function void occupancy(int unsigned line, bit late, output int unsigned frame_count,
                          output int unsigned beat_count);
    bit counting;

    // Forget frames at the front that are released for certain in both views
    while (ring[line].size() > 0 && ring[line][0].release_low >= 0 && now > ring[line][0].release_low &&
           now >= ring[line][0].release_high + 2) begin
      void'(ring[line].pop_front());
    end

    frame_count = 0;
    beat_count = 0;
    ring_frames = 0;
    counting = 0;
    foreach (ring[line][i]) begin
      kw_merge_frame frame;
      bit            kept;

      frame = ring[line][i];
      if (frame.first_edge() >= now) continue;

      // Released for certain two edges after its release, never at or before it
      if (frame.release_low < 0) kept = 1;
      else if (late) kept = now < frame.release_high + 2;
      else kept = now <= frame.release_low;
      if (kept) begin
        counting = 1;
        frame_count++;
      end
      if (counting) begin
        ring_frames++;
        beat_count += frame.written_beats(frame_beats, late);
      end
    end
  endfunction

  // Lead rule 3 against a line at this edge: its latest errored copy, known at the last edge, has a
  // twin on the other line whose sequence beat has been captured, which has not ended errored, and
  // which its buffer still holds after this edge
  function bit errored_twin_held(int unsigned line);
    if (errored_channel[line] < 0) return 0;
    foreach (ring[1-line][i]) begin
      kw_merge_frame twin;

      twin = ring[1-line][i];
      if (!twin.dual || !twin.buffered || !twin.numbered()) continue;
      if (twin.channel != errored_channel[line] || twin.number != errored_number[line]) continue;
      if (twin.capture[twin.sequence_beat] > now - 1) continue;
      if (twin.fcs_error && twin.beats() <= frame_beats && twin.last_edge() <= now - 1) continue;
      if (twin.release_low >= 0 && twin.release_low <= now) continue;
      return 1;
    end
    return 0;
  endfunction

  function bit line_waits(int unsigned line);
    foreach (waiting[i]) if (waiting[i].line == line) return 1;
    return 0;
  endfunction

  // A first beat arrives: sample the enables, choose the mode, check the buffer
  function void start_frame(kw_merge_frame frame, output bit candidate);
    int unsigned l;
    bit          full_early;
    bit          full_late;
    int unsigned frame_count;
    int unsigned beat_count;

    l = frame.line;
    candidate = 0;
    line_frame[l] = frame;
    frame.release_low = -1;
    frame.release_high = -1;
    if (!enable[l]) begin
      frame.state = MERGE_IGNORED;
      return;
    end
    frame.dual = enable == 2'b11 || waiting.size() > 0 ||
        holder != null && (holder.dual || holder.line != l);

    // Restart the idle count at the next edge, which also clears DOWN
    idle_restart[l] = now + 1;

    // A runt and a single-line frame are never written
    if (frame.beats() < 2 || !frame.dual) begin
      candidate = 1;
      return;
    end

    // Check the buffer
    occupancy(l, 0, frame_count, beat_count);
    full_early = frame_count >= buffer_frames || buffer_beats - beat_count < frame_beats;
    occupancy(l, 1, frame_count, beat_count);
    full_late = frame_count >= buffer_frames || buffer_beats - beat_count < frame_beats;
    if (!full_late && ring_frames >= buffer_frames) places_out_of_order++;
    if (full_early != full_late) note_free($sformatf("buffer release and the first beat of %s", frame.describe()));
    if (full_late) begin
      frame.overflow = 1;
      frame.state = MERGE_DROPPED;
      counters[l][MERGE_OVERFLOWS]++;
      return;
    end
    held[l].push_back(frame);
    ring[l].push_back(frame);
    frame.buffered = 1;
    candidate = 1;
  endfunction

  // Put a frame into the merged stream for a new pass
  function void take_stream(kw_merge_frame frame, kw_merge_state_e how);
    holder = frame;
    frame.state = how;
    frame.passed = how == MERGE_PASSING;
    frame.passes++;
    frame.pass_start = now;
    foreach (frame.merged[i]) frame.merged[i] = -1;
    for (int i = 0; i < waiting.size(); i++) begin
      if (waiting[i] == frame) begin
        waiting.delete(i);
        break;
      end
    end
  endfunction

  // Drop a frame that is not in the stream, released at an edge
  function void drop_at(kw_merge_frame frame, longint release_edge);
    frame.state = MERGE_DROPPED;
    release_frame(frame, release_edge, release_edge);
  endfunction

  // Send a frame to wait, or drop it when it is known to have no number
  function void wait_or_drop(kw_merge_frame frame);
    if (!frame.numbered() && (frame.beats() < 2 || frame.unnumbered_edge() <= now)) begin
      drop_at(frame, now + 1);
      return;
    end
    frame.state = MERGE_WAITING;
    waiting.push_back(frame);
  endfunction

  // The 97th beat of a dual-line frame is captured at this edge
  function bit reaches_limit(kw_merge_frame frame);
    return frame.dual && frame.beats() > frame_beats && frame.capture[frame_beats] == now;
  endfunction

  // Note every waiting frame whose 97th beat arrives at an edge at which a play can start, with
  // the first candidate of that play
  function void note_limit_plays(kw_merge_frame first);
    foreach (waiting[i]) begin
      kw_merge_limit_play item;

      if (!reaches_limit(waiting[i])) continue;
      item = new();
      item.at = now;
      item.frame = waiting[i];
      item.played = waiting[i] == first ? null : first;
      foreach (waiting[k]) begin
        if (waiting[k] == waiting[i]) continue;
        if (waiting[k].line == waiting[i].line) item.own_waits = 1;
        else item.other_waits = 1;
      end
      limit_plays.push_back(item);
    end
  endfunction

  // Has the holder been judged, or for a holder without a number, has it ended
  function bit holder_judged();
    if (holder.numbered()) return holder.merged[holder.sequence_beat] >= 0;
    return holder.merged[holder.beats()-1] >= 0;
  endfunction

  // Last beat index that a frame can take in the merged stream
  function int last_index(kw_merge_frame frame);
    if (frame.dual && frame.beats() > frame_beats) return int'(frame_beats) - 1;
    return int'(frame.beats()) - 1;
  endfunction

  // Enter the holder's next beat at this edge, if it is due
  function void advance_holder();
    kw_merge_frame frame;
    int            index;
    kw_merge_beat  beat;
    longint        due;

    frame = holder;
    index = -1;
    foreach (frame.merged[i]) begin
      if (frame.merged[i] < 0) begin
        index = i;
        break;
      end
    end
    if (index < 0 || index > last_index(frame)) return;
    if (frame.state == MERGE_PASSING) due = frame.capture[index];
    else begin
      due = frame.capture[index] + play_delay;
      if (index > 0 && frame.merged[index-1] + 1 > due) due = frame.merged[index-1] + 1;
      if (frame.pass_start > due) due = frame.pass_start;
    end
    if (due != now) begin
      if (due < now) $fatal(1, "kw_merge: beat %0d of %s missed its edge", index, frame.describe());
      return;
    end

    frame.merged[index] = now;
    beat = new();
    beat.frame = frame;
    beat.index = index;
    beat.at = now;
    beat.first = index == 0;
    beat.pass = frame.passes;
    beats.push_back(beat);

    // Judge at the sequence beat; a frame that passes through is released at its verdict
    if (frame.dual && frame.numbered() && index == int'(frame.sequence_beat)) begin
      judge(frame);
      if (frame.passed) release_frame(frame, now + 1, now + 1);
      if (frame.verdict != MERGE_NEW) begin
        frame.state = MERGE_DROPPED;
        frame.end_merged = now;
        release_frame(frame, now + 1, now + 1);
        close_pass(now);
        return;
      end
    end

    // End of the frame, or of its first 96 beats in dual-line mode
    if (index == last_index(frame)) begin
      if (frame.dual && frame.verdict == MERGE_NEW && (frame.fcs_error || index < int'(frame.beats()) - 1)) begin
        clear_mark(frame);
      end
      frame.state = MERGE_DONE;
      frame.end_merged = now;
      if (!frame.passed) release_frame(frame, now + 1, now + 1);
      else if (frame.verdict == MERGE_UNJUDGED) release_frame(frame, frame.last_edge() + 1, frame.last_edge() + 1);
      close_pass(now);
    end
  endfunction

  // Idle timers: a first beat restarts the count at the next edge, and DOWN is set at the first
  // edge at which a limit other than 0 is in effect and the count has reached it
  function void time_lines();
    for (int l = 0; l < 2; l++) begin
      longint count;

      if (!line_timed(l)) begin
        down[l] = 0;
        continue;
      end
      if (idle_restart[l] == now) begin
        idle_start[l] = now;
        down[l] = 0;
      end
      count = now - idle_start[l];
      if (count > longint'(32'hFFFF_FFFF)) count = longint'(32'hFFFF_FFFF);
      if (idle_limit != 0 && !down[l] && count >= longint'(idle_limit)) begin
        down[l] = 1;
        down_edge[l] = now;
        down_events[l].push_back(now);
      end
    end
  endfunction

  function bit line_timed(int unsigned line);
    return timer_separate ? timed[line] : enable[line];
  endfunction

  // Settings that take effect at this edge
  function void apply_settings();
    foreach (enable_edge[i]) begin
      if (enable_edge[i] == now) begin
        if (enable != 2'b11 && enable_value[i] == 2'b11) begin
          foreach (seeded[c]) seeded[c] = 0;
        end
        for (int l = 0; l < 2; l++) begin
          if (!timer_separate && !enable[l] && enable_value[i][l]) idle_start[l] = now;

          // Waiting frames of a disabled line are dropped without a count
          if (enable[l] && !enable_value[i][l]) begin
            for (int w = 0; w < waiting.size(); w++) begin
              if (waiting[w].line == l) begin
                drop_at(waiting[w], now + 1);
                w--;
              end
            end
          end
        end
        enable = enable_value[i];
      end
    end
    // Idle timers of a LINE_CTRL write: an enabled line restarts at v - 1, a disabled one stops at v
    foreach (timer_edge[i]) begin
      for (int l = 0; l < 2; l++) begin
        if (timer_value[i][l] && !timed[l] && timer_edge[i] - 1 == now) begin
          timed[l] = 1;
          idle_start[l] = now;
        end
        if (!timer_value[i][l] && timed[l] && timer_edge[i] == now) begin
          timed[l] = 0;
          down[l] = 0;
        end
      end
    end

    // A new limit keeps the count, so a limit at or below it sets DOWN at once
    foreach (limit_edge[i]) if (limit_edge[i] == now) idle_limit = limit_value[i];
    foreach (resync_edge[i]) begin
      if (resync_edge[i] == now) begin
        foreach (seeded[c]) if (resync_mask[i][c]) seeded[c] = 0;
      end
    end
    foreach (wait_clear_edge[i]) if (wait_clear_edge[i] == now) longest_wait = 0;
  endfunction

  // Waiting copies whose number is already received, dropped at the next edge. Called before the
  // holder's beat of this edge, so the window holds the verdicts up to the next edge minus one.
  function void find_received();
    for (int k = 0; k < open_new.size(); k++) begin
      if (open_new[k].end_merged >= 0 && open_new[k].end_merged < now) begin
        open_new.delete(k);
        k--;
      end
    end
    foreach (waiting[i]) begin
      kw_merge_frame frame;
      int            c;
      int            d;
      bit            blocked;

      frame = waiting[i];
      c = frame.channel;
      frame.drop_due = -1;
      if (!frame.numbered() || frame.capture[frame.sequence_beat] > now - 1 || !seeded[c]) continue;
      if (frame.fcs_error && frame.last_edge() <= now - 1) continue;
      d = distance(c, frame.number);
      if (d > -int'(window) && !(d <= 0 && marks[c][-d])) continue;
      blocked = 0;
      foreach (open_new[k]) begin
        if (open_new[k].channel == c && open_new[k].number == frame.number) blocked = 1;
      end
      if (!blocked) frame.drop_due = now + 1;
    end
  endfunction

  function void drop_received();
    for (int i = 0; i < waiting.size(); i++) begin
      kw_merge_frame frame;
      int            d;

      frame = waiting[i];
      if (frame.drop_due != now) continue;
      d = distance(frame.channel, frame.number);
      frame.received_drop = 1;
      frame.verdict_edge = now;
      if (d <= -int'(window)) begin
        frame.verdict = MERGE_STALE;
        counters[frame.line][MERGE_STALES]++;
      end else begin
        frame.verdict = MERGE_DUPLICATE;
        counters[frame.line][MERGE_DUPLICATES]++;
      end
      drop_at(frame, now);
      i--;
    end
  endfunction

  // One edge of the merge
  function void step();
    kw_merge_frame starting[$];
    bit            claims  [2];
    bit            against [2];
    bit            errored_lead;

    apply_settings();
    lead_before = lead;
    lead = lead_next;

    // Waiting frames dropped at this edge: number received, errored last beat
    drop_received();
    for (int i = 0; i < waiting.size(); i++) begin
      kw_merge_frame frame;

      frame = waiting[i];
      if (!frame.fcs_error || frame.last_edge() > now - play_delay) continue;
      drop_at(frame, frame.last_edge() + 2 > now ? frame.last_edge() + 2 : now);
      i--;
    end

    // Lead rules 2 and 3, as known at the last edge and with the releases up to this one: the lead
    // leaves a line whose copy ended errored while the other line's copy of the number ended good,
    // or whose latest errored copy has a twin held in the other line's buffer
    for (int l = 0; l < 2; l++) against[l] = errored_twin_held(l);
    errored_lead = note_channel[0] >= 0 && note_channel[0] == note_channel[1] && note_number[0] == note_number[1] &&
        note_outcome[lead] == MERGE_ERRORED && note_outcome[!lead] == MERGE_GOOD;
    if ((errored_lead || against[lead]) && !against[!lead]) begin
      lead_next = !lead;
      lead_moves++;
    end

    // Play the first candidate: the oldest waiting frame of the line that led at the last edge, else
    // of the other line. It goes ahead of a first beat at this edge.
    if (holder == null && holder_last <= now - play_gap) begin
      kw_merge_frame frame;

      frame = null;
      for (int k = 0; k < 2 && frame == null; k++) begin
        kw_merge_frame oldest;
        int unsigned   l;

        l = k == 0 ? 32'(lead_before) : 32'(!lead_before);
        oldest = null;
        foreach (waiting[i]) begin
          if (waiting[i].line == l && (oldest == null || waiting[i].first_edge() < oldest.first_edge())) oldest = waiting[i];
        end
        // A frame preempted before is a candidate only from two edges after its sequence beat,
        // when rule 8 has checked its number
        if (oldest != null && oldest.first_edge() + play_delay <= now &&
            (!oldest.preempted || oldest.numbered() && oldest.capture[oldest.sequence_beat] <= now - 2))
          frame = oldest;
      end

      // A first candidate whose 97th beat arrives at this edge is dropped, and no play starts here,
      // so the stream stays free for a first beat and the next play can start at the next edge
      note_limit_plays(frame);
      if (frame != null && reaches_limit(frame)) frame = null;
      if (frame != null) begin
        if (frame.fcs_error && frame.last_edge() < now) begin
          note_free($sformatf("errored last beat of %s and the start of its play", frame.describe()));
        end
        frame.played = 1;
        take_stream(frame, MERGE_PLAYING);
      end
    end

    // Port side: first beats, lead notes, frames without a number, overlong frames
    for (int l = 0; l < 2; l++) begin
      kw_merge_frame frame;
      bit            candidate;

      if (pending[l].size() > 0 && pending[l][0].first_edge() == now) begin
        frame = pending[l].pop_front();
        start_frame(frame, candidate);
        if (candidate) starting.push_back(frame);
      end
      frame = line_frame[l];
      if (frame == null || frame.state == MERGE_IGNORED || !frame.dual) continue;
      foreach (frame.capture[i]) begin
        if (frame.capture[i] != now) continue;
        if (frame.numbered() && i == int'(frame.sequence_beat)) begin
          frame.newer_note = is_newer(frame.channel, frame.number);
          note_channel[l] = frame.channel;
          note_number[l] = frame.number;
          note_outcome[l] = MERGE_OPEN;
        end
        if (frame.numbered() && i == int'(frame.beats()) - 1) begin
          note_outcome[l] = frame.fcs_error ? MERGE_ERRORED : MERGE_GOOD;
          if (frame.fcs_error) begin
            errored_channel[l] = frame.channel;
            errored_number[l] = frame.number;
          end
        end
        if (!frame.numbered() && frame.unnumbered_edge() == now && frame.state == MERGE_WAITING) begin
          drop_at(frame, now + 1);
        end
        if (i == int'(frame_beats) && !frame.overflow) begin
          frame.overflow = 1;
          counters[l][MERGE_OVERFLOWS]++;
          if (frame.state == MERGE_WAITING) frame.limit_status = MERGE_LIMIT_WAITING;
          else if (frame.release_low >= 0 && frame.release_low <= now) frame.limit_status = MERGE_LIMIT_RELEASED;
          else frame.limit_status = MERGE_LIMIT_HELD;
          if (frame.state == MERGE_WAITING) drop_at(frame, now + 1);
        end
      end
    end

    // Lead: claims of the last edge, against the other line's notes up to this edge
    for (int l = 0; l < 2; l++) begin
      claims[l] = claimed[l] && !(note_channel[1-l] == claim_channel[l] && note_number[1-l] == claim_number[l]) &&
          !against[l];
    end
    if (claims[0] != claims[1]) begin
      if (lead_next != claims[1]) lead_moves++;
      if (lead_next != lead && lead_next != claims[1]) note_free("lead rules 1 and 2 disagree");
      lead_next = claims[1];
    end
    for (int l = 0; l < 2; l++) begin
      kw_merge_frame frame;

      claimed[l] = 0;
      frame = line_frame[l];
      if (frame == null || frame.state == MERGE_IGNORED || !frame.dual) continue;
      if (frame.last_edge() != now || frame.fcs_error || !frame.numbered() || !frame.newer_note) continue;
      claimed[l] = 1;
      claim_channel[l] = frame.channel;
      claim_number[l] = frame.number;
    end

    // Pass-through and preemption, leading line first
    if (starting.size() == 2 && starting[0].line != 32'(lead)) starting.reverse();
    foreach (starting[i]) begin
      kw_merge_frame frame;
      bit            reach;

      frame = starting[i];
      reach = holder != null && frame.dual && frame.beats() > 1 && frame.line == 32'(lead) && !line_waits(frame.line) &&
          holder.line != frame.line && holder.dual && !holder_judged();
      if (reach && holder.preempted) preemptions_refused++;
      if (holder == null && !line_waits(frame.line)) begin
        take_stream(frame, MERGE_PASSING);
      end else if (reach && !holder.preempted) begin
        kw_merge_frame cut;

        cut = holder;
        cut.preempted = 1;
        if (cut.merged[0] >= 0) begin
          close_pass(now - 1);
          cut.cuts++;
          counters[cut.line][MERGE_CUTS]++;
        end else begin
          holder = null;
        end
        wait_or_drop(cut);
        take_stream(frame, MERGE_PASSING);
      end else begin
        wait_or_drop(frame);
      end
    end

    // First beats at an edge noted for a 97th beat, and whether they passed through
    foreach (limit_plays[i]) begin
      if (limit_plays[i].at != now) continue;
      foreach (starting[k]) begin
        limit_plays[i].first_beat[starting[k].line] = 1;
        if (holder == starting[k] && starting[k].passed) limit_plays[i].passed[starting[k].line] = 1;
      end
    end

    // Holder's beat at this edge
    find_received();
    if (holder != null) advance_holder();

    // A played frame known to have no channel leaves after its latest merged beat
    if (holder != null && holder.state == MERGE_PLAYING && !holder.numbered() &&
        holder.unnumbered_edge() <= now) begin
      kw_merge_frame frame;
      longint        latest;

      frame = holder;
      latest = -1;
      foreach (frame.merged[i]) if (frame.merged[i] > latest) latest = frame.merged[i];
      frame.state = MERGE_DROPPED;
      frame.end_merged = latest;
      release_frame(frame, latest + 1, latest + 1);
      close_pass(latest);
    end

    time_lines();
  endfunction

  // Run every edge up to and including this one
  function void run_until(longint at);
    while (now < at) begin
      now++;
      step();
    end
  endfunction

  // Nothing arriving, waiting or in the stream
  function bit idle();
    if (holder != null || waiting.size() > 0) return 0;
    for (int l = 0; l < 2; l++) begin
      if (pending[l].size() > 0) return 0;
      if (line_frame[l] != null && line_frame[l].last_edge() >= now) return 0;
    end
    return 1;
  endfunction
endclass
