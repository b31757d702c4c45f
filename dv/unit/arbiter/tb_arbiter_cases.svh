// Line arbiter stimulus

// Stimulus and prediction of one case: frames of both lines, settings and the model
class tb_case;
  kw_merge                model;
  tb_frame                frames              [2][$];
  tb_frame                by_model            [$];
  tb_setting              settings            [$];
  gcfg_t                  case_gcfg;
  bit            [   7:0] sequence_offset;
  bit                     sequence_wide;
  bit                     sequence_big_endian;
  longint                 reset_edge;
  bit            [  31:0] first_number;
  longint                 case_end;
  int unsigned            missing_both;
  longint                 not_before;
  int                     gap_low;
  int                     gap_high;
  int unsigned            redraws;
  int unsigned            free_orders;
  // Model counters and lost numbers after every edge from trace_start, for the per-edge compare
  longint                 trace_start;
  longint                 trace_counters      [$];
  longint                 trace_lost          [$];
  int unsigned            received_drops      [longint];
  // Frames that a directed case places around the 97th beat of a waiting frame: the frame, the
  // holder before it, and the frame at the other port or waiting on the other line. The case of a
  // preempted holder without a number keeps the holder twice and the frame that preempts it.
  kw_merge_frame          limit_frames        [$][3];
  // Runt rounds: line B's frame, line A's runt and the runt's edge after B's first beat
  kw_merge_frame          runt_frames         [$][2];
  int                     runt_offsets        [$];

  static function bit [31:0] random32();
    return $urandom;
  endfunction

  // Fresh model and stimulus after a reset at reset_edge
  function void restart(longint last_reset_edge, bit [1:0] enable, int unsigned idle_limit);
    reset_edge = last_reset_edge;
    not_before = 0;
    gap_low = 3;
    gap_high = 8;
    model = new(Window, Channels, BufferBeats, BufferFrames);
    model.reset(reset_edge);
    model.enable = enable;
    model.idle_limit = idle_limit;
    frames[0].delete();
    frames[1].delete();
    by_model.delete();
    settings.delete();
    limit_frames.delete();
    runt_frames.delete();
    runt_offsets.delete();
  endfunction

  // Framing and filters of the case, the same on both lines
  function void random_framing();
    case_gcfg = '0;
    for (int k = 0; k < int'(Channels); k++) begin
      case_gcfg.filter[k].enable = 1'b1;
      case_gcfg.filter[k].port_enable = 1'b1;
      case_gcfg.filter[k].port = 16'(16'h5000 + k);
      case_gcfg.filter[k].group = random32();
    end
    case_gcfg.header_length = 8'($urandom_range(8, 40));
    case_gcfg.length_offset = 4'($urandom);
    case_gcfg.length_wide = 1'($urandom);
    case_gcfg.length_big_endian = 1'($urandom);
    case_gcfg.length_adjust = 16'($urandom);
    case_gcfg.type_offset = 4'($urandom);
  endfunction

  // Sequence field somewhere inside the datagram header, or four little-endian bytes at its start
  // where a case places sequence beats by payload start (a marked case names edges that follow them)
  function void random_sequence_field(int which);
    sequence_wide = 1'($urandom_range(1));
    sequence_offset = 8'($urandom_range(int'(case_gcfg.header_length) - (sequence_wide ? 8 : 4)));
    sequence_big_endian = 1'($urandom_range(1));
    if (which inside {CaseStarvedPlay, CaseDisableHolder, CaseDisableFirstBeat, CaseLaggingDuplicate,
                      CaseLaggingOnlyCopy, CaseRunt}) begin
      sequence_wide = 1'b0;
      sequence_offset = '0;
      sequence_big_endian = 1'b0;
    end
  endfunction

  // Beat edges: gaps of one or two cycles, with the share of back-to-back beats given
  function void line_edges(longint first, int unsigned beats, int unsigned dense_percent,
                           output longint edges[$]);
    longint at;

    edges.delete();
    at = first;
    for (int unsigned i = 0; i < beats; i++) begin
      edges.push_back(at);
      at += ($urandom_range(99) < dense_percent) ? 1 : 2;
    end
  endfunction

  // A datagram with random content, its number in the header. With past_sequence, the datagram
  // ends that many beats after its sequence beat, whatever beats says. A payload start of 0 draws
  // one.
  function tb_datagram new_datagram(int channel, bit [31:0] number, int unsigned beats,
                                    int unsigned past_sequence = 0, int unsigned payload_start = 0);
    tb_datagram datagram;
    int unsigned field;
    int unsigned sequence_beat;
    bit [63:0] value;
    int unsigned payload_starts[7] = '{42, 46, 50, 54, 62, 66, 86};

    datagram = new();
    datagram.channel = channel;
    datagram.number = number;
    datagram.payload_start = payload_starts[$urandom_range(6)];
    if (payload_start != 0) datagram.payload_start = payload_start;
    sequence_beat = kw_merge::sequence_beat_of(datagram.payload_start, 32'(sequence_offset),
                                               sequence_wide);
    if (beats <= sequence_beat) beats = sequence_beat + 1;
    if (past_sequence != 0) beats = sequence_beat + 1 + past_sequence;
    datagram.beats = beats;
    datagram.bytes = new[beats * 16];
    foreach (datagram.bytes[i]) datagram.bytes[i] = 8'($urandom);

    // Place the number
    field = datagram.payload_start + 32'(sequence_offset);
    value = {random32(), number};
    for (int i = 0; i < (sequence_wide ? 8 : 4); i++) begin
      datagram.bytes[field+i] = sequence_big_endian ? value[8*((sequence_wide ? 7 : 3)-i)+:8] :
          value[8*i+:8];
    end

    // Payload end in the last beat, or earlier with padding behind it
    datagram.finish_beat = beats - 1;
    if ($urandom_range(3) == 0) datagram.finish_beat = $urandom_range(sequence_beat, beats - 1);
    datagram.finish_position = 5'($urandom_range(15));
    return datagram;
  endfunction

  // A copy of a datagram on a line
  // With no_payload the copy is not a UDP datagram (not IPv4, for example): kw_ingress marks no
  // payload start or end in it, so it has no sequence beat.
  function tb_frame add_copy(int unsigned line, tb_datagram datagram, longint edges[$],
                             bit fcs_error, bit no_payload = 0);
    tb_frame frame;
    int unsigned field_end;
    int unsigned sequence_beat;

    frame = new();
    frame.payload_start = datagram.payload_start;
    frame.payload_beat = datagram.payload_start / 16;
    field_end = datagram.payload_start + 32'(sequence_offset) + (sequence_wide ? 8 : 4) - 1;
    sequence_beat = kw_merge::sequence_beat_of(datagram.payload_start, 32'(sequence_offset),
                                               sequence_wide);
    frame.verdict_beat = (field_end / 16 == frame.payload_beat) ? sequence_beat : sequence_beat + 1;
    frame.finish_beat = datagram.finish_beat;
    frame.finish_position = datagram.finish_position;
    if (no_payload) begin
      frame.payload_beat = edges.size();
      frame.verdict_beat = edges.size();
      frame.finish_beat = edges.size();
      sequence_beat = edges.size();
    end
    frame.timestamp = {random32(), random32()};
    frame.line_verdict = datagram.channel >= 0;
    for (int i = 0; i < int'(edges.size()); i++) begin
      bit [127:0] word;

      for (int b = 0; b < 16; b++) begin
        word[8*b+:8] = (16 * i + b < datagram.bytes.size()) ? datagram.bytes[16*i+b] : 8'($urandom);
      end
      // Source MAC names the line
      if (i == 0) word[48+:48] = {40'h02_0000_0000, 8'(line)};
      frame.data.push_back(word);
    end
    frame.model = model.add_frame(line, edges, datagram.channel, sequence_beat, datagram.number,
                                  fcs_error);
    frame.model.user = by_model.size();
    frames[line].push_back(frame);
    by_model.push_back(frame);
    return frame;
  endfunction

  // Both copies of a datagram from their first edges; a negative edge leaves a copy out
  function void add_pair(tb_datagram datagram, longint first_a, longint first_b, bit fcs_a,
                         bit fcs_b, int unsigned dense_percent, bit same_pattern = 1);
    longint edges_a[$];
    longint edges_b[$];

    line_edges(0, datagram.beats, dense_percent, edges_a);
    if (same_pattern) edges_b = edges_a;
    else line_edges(0, datagram.beats, dense_percent, edges_b);
    foreach (edges_a[i]) edges_a[i] += first_a;
    foreach (edges_b[i]) edges_b[i] += first_b;
    if (first_a >= 0) void'(add_copy(0, datagram, edges_a, fcs_a));
    if (first_b >= 0) void'(add_copy(1, datagram, edges_b, fcs_b));
  endfunction

  // Last capture edge of a line so far
  function longint line_end(int unsigned line);
    if (frames[line].size() == 0) return reset_edge;
    return frames[line][$].model.last_edge();
  endfunction

  // Edge by which everything has drained
  function longint drained();
    return (line_end(0) > line_end(1) ? line_end(0) : line_end(1)) + 40;
  endfunction

  // Numbers of which no copy was accepted
  function int unsigned unaccepted();
    bit taken[bit [31:0]];

    foreach (model.frames[i]) begin
      if (model.frames[i].channel < 0) continue;
      if (!taken.exists(model.frames[i].number)) taken[model.frames[i].number] = 0;
      if (model.frames[i].accepted()) taken[model.frames[i].number] = 1;
    end
    unaccepted = 0;
    foreach (taken[n]) unaccepted += !taken[n];
  endfunction

  function longint sum_lost();
    longint total = 0;
    foreach (model.lost[c]) total += model.lost[c];
    return total;
  endfunction

  // A setting driven after edge at, which the unit samples from edge at + 1
  function void add_setting(longint at, int kind, bit [31:0] value);
    tb_setting setting;

    setting = new();
    setting.at = at;
    setting.kind = kind;
    setting.value = value;
    settings.push_back(setting);
    case (kind)
      SettingEnable: model.set_enable(at + 1, 2'(value));
      SettingLimit: model.set_idle_limit(at + 1, value);
      SettingResync: model.resync(at + 1, value);
      default: model.clear_longest_wait(at + 1);
    endcase
  endfunction

  // Build the case and predict it until drained, or halfway with cut, drawing the stimulus again
  // while it meets a point where the specification leaves the order free
  function bit prepare(int which, bit cut, output string problem);
    bit [1:0] enable;
    int unsigned idle_limit;

    enable = model.enable;
    idle_limit = model.idle_limit;
    for (int attempt = 0; attempt <= int'(Tries); attempt++) begin
      if (attempt > 0) begin
        restart(reset_edge, enable, idle_limit);
        redraws++;
      end
      build(which);
      case_end = cut ? reset_edge + (drained() - reset_edge) / 2 : drained();
      run_traced();
      if (model.free_orders.size() == 0) return 1;
      free_orders += model.free_orders.size();
      problem = $sformatf("%s at edge %0d", model.free_orders[0].what,
                          model.free_orders[0].at - reset_edge);
    end
    return 0;
  endfunction

  // Run the model to the case end one edge at a time, keeping its counters after every edge
  function void run_traced();
    trace_start = model.now;
    trace_counters.delete();
    trace_lost.delete();
    record_edge();
    while (model.now < case_end) begin
      model.run_until(model.now + 1);
      record_edge();
    end

    // Drops of waiting copies already received, by edge, line and kind
    received_drops.delete();
    foreach (model.frames[i]) begin
      kw_merge_frame frame;
      longint key;

      frame = model.frames[i];
      if (!frame.received_drop) continue;
      key = drop_key(frame.verdict_edge, frame.line, frame.verdict == MERGE_STALE);
      if (!received_drops.exists(key)) received_drops[key] = 0;
      received_drops[key]++;
    end
  endfunction

  static function longint drop_key(longint at, int unsigned line, bit stale);
    return 4 * at + 2 * longint'(line) + longint'(stale);
  endfunction

  // Copies of a line dropped at edge at as already received, as duplicates or as stale copies
  function longint received_at(longint at, int unsigned line, bit stale);
    longint key;

    key = drop_key(at, line, stale);
    return received_drops.exists(key) ? longint'(received_drops[key]) : 0;
  endfunction

  function void record_edge();
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < TraceCounters; k++) trace_counters.push_back(model.counters[l][k]);
    end
    for (int c = 0; c < int'(Channels); c++) trace_lost.push_back(model.lost[c]);
  endfunction

  // Model counter after edge at, or its value at the nearest traced edge
  function longint counter_after(longint at, int unsigned line, int unsigned counter);
    int edges;
    int index;
    int position;

    edges = trace_counters.size() / (2 * TraceCounters);
    index = (at < trace_start) ? 0 : int'(at - trace_start);
    if (index >= edges) index = edges - 1;
    position = (index * 2 + int'(line)) * TraceCounters + int'(counter);
    return trace_counters[position];
  endfunction

  function longint lost_after(longint at, int unsigned channel);
    int edges;
    int index;
    int position;

    edges = trace_lost.size() / int'(Channels);
    index = (at < trace_start) ? 0 : int'(at - trace_start);
    if (index >= edges) index = edges - 1;
    position = index * int'(Channels) + int'(channel);
    return trace_lost[position];
  endfunction

  // Last merged edge of a frame played from edge start: each beat enters at the later of the edge
  // after the previous beat and its capture edge plus P
  function longint played_until(longint start, longint edges[$]);
    longint at;

    at = start - 1;
    foreach (edges[i]) at = (at + 1 > edges[i] + PlayDelay) ? at + 1 : edges[i] + PlayDelay;
    return at;
  endfunction

  // Line A leads and holds frame D (100 beats, back to back) waiting behind a frame H of line B
  // that holds the stream, so that D's 97th beat is captured at c, G edges after H's last merged
  // beat, where D is the first candidate of a play. H is played behind a frame of A. With waiting,
  // a short frame W of B waits behind H, and otherwise B's frame F has its first beat at c. The
  // numbers of B lie behind the newest, so B never claims the lead.
  function void limit_round_leading(ref bit [31:0] number, input bit waiting);
    longint base;
    longint edges[$];
    longint holder_edges[$];
    longint holder_end;
    longint limit_edge;
    tb_datagram datagram;
    tb_frame holder;
    tb_frame limited;
    tb_frame other;
    tb_frame port;

    base = (line_end(0) > line_end(1) ? line_end(0) : line_end(1)) + 40;

    // Seed the window at number and move it to number + 10
    datagram = new_datagram(11, number, 8);
    line_edges(base, datagram.beats, 100, edges);
    void'(add_copy(0, datagram, edges, 0));
    datagram = new_datagram(11, number + 10, 20);
    line_edges(line_end(0) + 3, datagram.beats, 100, edges);
    void'(add_copy(0, datagram, edges, 0));

    // Holder H on B, every other edge, waiting behind A's frame and then played
    datagram = new_datagram(11, number + 1, 96);
    line_edges(edges[0] + 12, datagram.beats, 0, holder_edges);
    holder = add_copy(1, datagram, holder_edges, 0);
    holder_end = played_until(line_end(0) + PlayGap, holder_edges);
    limit_edge = holder_end + PlayGap;

    // Frame W of B behind the holder at its port
    other = null;
    if (waiting) begin
      datagram = new_datagram(11, number + 2, 8);
      line_edges(line_end(1) + 1, datagram.beats, 100, edges);
      other = add_copy(1, datagram, edges, 0);
    end

    // Frame D of A with its 97th beat at the play edge
    datagram = new_datagram(11, number + 11, 100);
    line_edges(limit_edge - longint'(MaxBeats), datagram.beats, 100, edges);
    limited = add_copy(0, datagram, edges, 0);

    // Frame F of B with its first beat at that edge, where W is still at its port otherwise
    if (waiting) begin
      limit_frames.push_back('{limited.model, holder.model, other.model});
    end else begin
      datagram = new_datagram(11, number + 3, 8);
      line_edges(limit_edge, datagram.beats, 100, edges);
      port = add_copy(1, datagram, edges, 0);
      limit_frames.push_back('{limited.model, holder.model, port.model});
    end
    number += 12;
  endfunction

  // Line B leads from a frame that A lost, and its frame H passes through every other edge while
  // frame D of A waits. D's 97th beat is captured G edges after H's last beat, where D is the
  // first candidate of a play, and B's next frame F has its first beat at that edge.
  function void limit_round_other(ref bit [31:0] number);
    longint base;
    longint edges[$];
    longint limit_edge;
    tb_datagram datagram;
    tb_frame holder;
    tb_frame limited;
    tb_frame port;

    base = (line_end(0) > line_end(1) ? line_end(0) : line_end(1)) + 40;
    datagram = new_datagram(11, number, 8);
    line_edges(base, datagram.beats, 100, edges);
    void'(add_copy(1, datagram, edges, 0));

    datagram = new_datagram(11, number + 1, 96);
    line_edges(line_end(1) + 20, datagram.beats, 0, edges);
    holder = add_copy(1, datagram, edges, 0);
    limit_edge = line_end(1) + PlayGap;

    datagram = new_datagram(11, number + 2, 100);
    line_edges(limit_edge - longint'(MaxBeats), datagram.beats, 100, edges);
    limited = add_copy(0, datagram, edges, 0);

    datagram = new_datagram(11, number + 3, 8);
    line_edges(limit_edge, datagram.beats, 100, edges);
    port = add_copy(1, datagram, edges, 0);
    limit_frames.push_back('{limited.model, holder.model, port.model});
    number += 4;
  endfunction

  // Did the 97th beat of each limited frame come at the first edge at which it could be played,
  // with the other frame played after it or passing through at that edge
  function bit limit_reached(bit waiting);
    if (limit_frames.size() == 0) return 0;
    foreach (limit_frames[i]) begin
      kw_merge_frame limited;
      kw_merge_frame holder;
      kw_merge_frame other;
      longint limit_edge;

      limited = limit_frames[i][0];
      holder = limit_frames[i][1];
      other = limit_frames[i][2];
      limit_edge = holder.end_merged + PlayGap;
      if (limited.capture[MaxBeats] != limit_edge || limited.state != MERGE_DROPPED ||
          limited.merged[0] >= 0 || !limited.overflow || holder.verdict != MERGE_NEW ||
          other.verdict != MERGE_NEW) begin
        return 0;
      end
      if (waiting && (!holder.played || !other.played || other.first_edge() > limit_edge - PlayDelay)) begin
        return 0;
      end
      if (!waiting && (other.first_edge() != limit_edge || other.played)) return 0;
    end
    return 1;
  endfunction

  // Gap between two frames of one line: 3 to 8 cycles is the line rate, with the 20 bytes of
  // preamble and gap; a sparse case leaves time for the other line's copy to be played and judged
  function int frame_gap();
    return $urandom_range(gap_low, gap_high);
  endfunction

  function void sparse();
    gap_low = 12;
    gap_high = 30;
  endfunction

  // Copies of a datagram with B skew cycles behind A (negative: ahead), each line after its last frame
  function void place_pair(tb_datagram datagram, int skew, bit keep_a, bit keep_b,
                                     bit fcs_a, bit fcs_b, int unsigned dense_percent,
                                     bit same_pattern = 1);
    longint first_a;
    longint first_b;

    first_a = line_end(0) + longint'(frame_gap());
    first_b = line_end(1) + longint'(frame_gap());
    if (first_b - longint'(skew) > first_a) first_a = first_b - longint'(skew);
    if (first_a + skew <= reset_edge) first_a = reset_edge + 1 - skew;
    if (first_a < not_before) first_a = not_before;
    if (first_a + skew < not_before) first_a = not_before - skew;
    add_pair(datagram, keep_a ? first_a : -1, keep_b ? first_a + skew : -1, fcs_a, fcs_b,
             dense_percent, same_pattern);
  endfunction

  // A copy on one line only
  function void place_single(int unsigned line, tb_datagram datagram, bit fcs_error,
                                       int unsigned dense_percent, int unsigned extra_gap = 0);
    longint edges[$];

    line_edges(line_end(line) + frame_gap() + extra_gap, datagram.beats, dense_percent, edges);
    void'(add_copy(line, datagram, edges, fcs_error));
  endfunction

  function int unsigned short_beats();
    return $urandom_range(5, 24);
  endfunction

  function int unsigned any_beats();
    return ($urandom_range(9) == 0) ? $urandom_range(60, MaxBeats) : $urandom_range(5, 40);
  endfunction


  // Stimulus of each case
  function void build(int which);
    bit [31:0] number;

    number = random32();
    first_number = number;
    case (which)
      // Identical lines, same edges; A leads from reset
      CaseZeroSkewA: begin
        for (int i = 0; i < 30; i++) begin
          place_pair(new_datagram(0, number++, any_beats()), 0, 1, 1, 0, 0, 16);
        end
      end

      // B takes the lead with one datagram that A loses, then the lines run at zero skew
      CaseZeroSkewB: begin
        place_pair(new_datagram(1, number++, short_beats()), -12, 0, 1, 0, 0, 16);
        for (int i = 0; i < 30; i++) begin
          place_pair(new_datagram(1, number++, any_beats()), 0, 1, 1, 0, 0, 16);
        end
      end

      // The skew changes sign every few datagrams
      CaseLeadChange: begin
        int skew;

        skew = $urandom_range(2, 30);
        for (int i = 0; i < 60; i++) begin
          if (i % $urandom_range(2, 5) == 0) skew = (skew > 0 ? -1 : 1) * $urandom_range(1, 30);
          place_pair(new_datagram(2, number++, any_beats()), skew, 1, 1, 0, 0, 16);
        end
      end

      // Each line loses datagrams that the other delivers
      CaseLossOne: begin
        int skew;

        skew = $urandom_range(0, 20) - 10;
        for (int i = 0; i < 80; i++) begin
          bit keep_a;
          bit keep_b;

          keep_a = $urandom_range(4) != 0;
          keep_b = !keep_a || $urandom_range(4) != 0;
          if ($urandom_range(15) == 0) skew = $urandom_range(0, 40) - 20;
          place_pair(new_datagram(3, number++, any_beats()), skew, keep_a, keep_b, 0, 0, 16);
        end
      end

      // Numbers lost on both lines, run far enough for most of them to leave the window
      CaseLossBoth: begin
        int skew;

        sparse();
        skew = $urandom_range(0, 10);
        missing_both = 0;
        for (int i = 0; i < 200; i++) begin
          bit keep_a;
          bit keep_b;
          tb_datagram datagram;

          datagram = new_datagram(4, number++, short_beats());
          keep_a = $urandom_range(5) != 0;
          keep_b = $urandom_range(5) != 0;
          if (i == 0) begin
            keep_a = 1;
            keep_b = 1;
          end
          if (!keep_a && !keep_b && i < 200 - int'(Window)) missing_both++;
          if (!keep_a && !keep_b) continue;
          place_pair(datagram, skew, keep_a, keep_b, 0, 0, 50);
        end
      end

      // FCS error on the first copy while the other waits, after the other was dropped, and
      // with the other far behind. An errored first copy on the leading line with a good twin
      // hands the lead over, so the line of the first copy alternates. A copy far ahead on the
      // other line keeps the lead where it is.
      CaseFcsTwin: begin
        int first;
        int sign;

        sparse();
        first = 0;
        for (int i = 0; i < 40; i++) begin
          if (i == 20) begin
            add_setting(drained(), SettingWaitClear, 0);
            not_before = drained() + 5;
          end
          sign = first == 0 ? 1 : -1;
          case (i % 4)
            0: begin
              place_pair(new_datagram(5, number++, any_beats()), sign * $urandom_range(1, 6), 1, 1,
                         first == 0, first == 1, 16);
              first = 1 - first;
            end
            1: place_pair(new_datagram(5, number++, short_beats()), 0, 1, 1, 1, 1, 100);
            2: begin
              place_pair(new_datagram(5, number++, short_beats()), -sign * 150, 1, 1, first == 1,
                         first == 0, 16);
            end
            default: begin
              place_pair(new_datagram(5, number++, any_beats()), sign * $urandom_range(0, 6), 1, 1,
                         0, 0, 16);
            end
          endcase
        end
      end

      // Every copy of the leading line errored, at line rate
      CaseErrorBurst: begin
        place_pair(new_datagram(6, number++, short_beats()), 4, 1, 1, 0, 0, 16);
        for (int i = 0; i < 60; i++) begin
          place_pair(new_datagram(6, number++, $urandom_range(20, MaxBeats)), $urandom_range(1, 8),
                     1, 1, 1, 0, 16, 0);
        end
      end

      // Two channels numbered far apart, with loss on each line
      CaseChannels: begin
        bit [31:0] numbers[2];

        sparse();
        numbers = '{32'd1_000_000 + $urandom_range(999), 32'd2_000 + $urandom_range(99)};
        for (int i = 0; i < 100; i++) begin
          int unsigned channel;

          channel = $urandom_range(1);
          place_pair(new_datagram(channel, numbers[channel]++, short_beats()), $urandom_range(0, 12),
                     $urandom_range(5) != 0, $urandom_range(5) != 0, 0, 0, 16);
        end
      end

      // Numbers that wrap at 2^32, and a copy half the range away
      CaseWrap: begin
        sparse();
        number = 32'hFFFF_FFF0 - $urandom_range(20);
        for (int i = 0; i < 60; i++) begin
          place_pair(new_datagram(15, number++, short_beats()), $urandom_range(0, 12),
                     $urandom_range(5) != 0, $urandom_range(5) != 0, 0, 0, 16);
          if (i == 40) place_single(1, new_datagram(15, number + 32'h8000_0000, short_beats()), 0, 16);
        end
      end

      // Stale and duplicate copies on line B only
      CaseStale: begin
        sparse();
        for (int i = 0; i < 100; i++) begin
          place_pair(new_datagram(7, number++, short_beats()), $urandom_range(0, 8), 1, 1, 0, 0, 16);
          if (i > 70 && i % 4 == 0) begin
            place_single(1, new_datagram(7, number - Window - $urandom_range(0, 3), short_beats()), 0,
                         16, 20);
            place_single(1, new_datagram(7, number - $urandom_range(1, Window - 1), short_beats()), 0,
                         16, 20);
          end
        end
      end

      // The source restarts its numbering: stale until firmware resyncs the channel
      CaseResync: begin
        sparse();
        for (int i = 0; i < 20; i++) begin
          place_pair(new_datagram(8, number++, short_beats()), $urandom_range(0, 8), 1, 1, 0, 0, 16);
        end
        number = number - 1000;
        for (int i = 0; i < 5; i++) begin
          place_pair(new_datagram(8, number++, short_beats()), $urandom_range(0, 8), 1, 1, 0, 0, 16);
        end
        add_setting(drained(), SettingResync, 32'h1 << 8);
        place_single(0, new_datagram(9, random32(), short_beats()), 0, 16, 60);
        place_single(1, new_datagram(9, random32(), short_beats()), 0, 16, 80);
        number = 5;
        for (int i = 0; i < 20; i++) begin
          place_pair(new_datagram(8, number++, short_beats()), $urandom_range(0, 8), 1, 1, 0, 0, 16);
        end
      end

      // B goes quiet past the idle limit and comes back, then both lines
      CaseLineDown: begin
        sparse();
        for (int i = 0; i < 10; i++) begin
          place_pair(new_datagram(10, number++, short_beats()), 3, 1, 1, 0, 0, 16);
        end
        for (int i = 0; i < 40; i++) begin
          place_pair(new_datagram(10, number++, short_beats()), 3, 1, 0, 0, 0, 16);
        end
        for (int i = 0; i < 10; i++) begin
          place_pair(new_datagram(10, number++, short_beats()), 3, 1, 1, 0, 0, 16);
        end
        place_single(0, new_datagram(10, number++, short_beats()), 0, 16, 700);
        place_single(1, new_datagram(10, number - 1, short_beats()), 0, 16, 700);
        for (int i = 0; i < 10; i++) begin
          place_pair(new_datagram(10, number++, short_beats()), 3, 1, 1, 0, 0, 16);
        end
      end

      // Limits written long after the lines went quiet, with a zero limit and with a larger one
      CaseLimitWrite: begin
        sparse();
        for (int i = 0; i < 5; i++) begin
          place_pair(new_datagram(10, number++, short_beats()), 3, 1, 1, 0, 0, 16);
        end
        add_setting(drained() + 1200, SettingLimit, 400);
        not_before = drained() + 1300;
        for (int i = 0; i < 5; i++) begin
          place_pair(new_datagram(10, number++, short_beats()), 3, 1, 1, 0, 0, 16);
        end
        add_setting(drained(), SettingLimit, 5000);
        add_setting(drained() + 1000, SettingLimit, 300);
        not_before = drained() + 1100;
        for (int i = 0; i < 5; i++) begin
          place_pair(new_datagram(10, number++, short_beats()), 3, 1, 1, 0, 0, 16);
        end
      end

      // A holds the stream with back-to-back frames while B brings what A lost
      CaseOverflow: begin
        longint edges[$];

        for (int i = 0; i < 24; i++) begin
          tb_datagram datagram;

          datagram = new_datagram(11, number + 2 * i, 90);
          line_edges(line_end(0) + 1, datagram.beats, 100, edges);
          void'(add_copy(0, datagram, edges, 0));
          if (i % 2 == 0) begin
            datagram = new_datagram(11, number + 2 * i + 1, $urandom_range(40, 90));
            place_single(1, datagram, 0, 16, 0);
          end
        end
      end

      // Two B frames of 80 and 81 beats wait behind a 96-beat A frame, and a third B frame starts
      // at the edge after the second one's last beat, which leaves it 95 free beats
      CaseRoomEdge: begin
        longint edges[$];
        tb_datagram datagram;

        datagram = new_datagram(11, number, 96);
        line_edges(reset_edge + 10, datagram.beats, 100, edges);
        void'(add_copy(0, datagram, edges, 0));
        datagram = new_datagram(11, number + 1, 80);
        line_edges(reset_edge + 11, datagram.beats, 100, edges);
        void'(add_copy(1, datagram, edges, 0));
        datagram = new_datagram(11, number + 2, 81);
        line_edges(line_end(1) + 1, datagram.beats, 100, edges);
        void'(add_copy(1, datagram, edges, 0));
        datagram = new_datagram(11, number + 3, 96);
        line_edges(line_end(1) + 1, datagram.beats, 100, edges);
        void'(add_copy(1, datagram, edges, 0));
        for (int i = 4; i < 10; i++) begin
          place_pair(new_datagram(11, number + i, short_beats()), 2, 1, 1, 0, 0, 16);
        end
      end

      // Line A accepts a datagram while its twin on line B waits. The twin is played, and line A
      // preempts it before its verdict, at the edge of its errored last beat or one edge after.
      // At the edge the twin is dropped as already received and counted, and one edge after it is
      // dropped as errored without a count.
      CaseErroredTwin: begin
        for (int i = 0; i < 6; i++) begin
          longint base;
          longint edges[$];
          longint preempt_at;
          tb_datagram datagram;
          int unsigned sequence_beat;

          base = (line_end(0) > line_end(1) ? line_end(0) : line_end(1)) + 40;
          datagram = new_datagram(7, number, 0, 1);
          sequence_beat = datagram.beats - 2;

          // Line A back to back, line B every other edge up to its sequence beat
          line_edges(base, datagram.beats, 100, edges);
          void'(add_copy(0, datagram, edges, 0));
          edges.delete();
          for (int unsigned beat = 0; beat <= sequence_beat; beat++) begin
            edges.push_back(base + 2 + 2 * beat);
          end
          edges.push_back(edges[$] + 1);
          void'(add_copy(1, datagram, edges, 1));

          // Line A's next datagram preempts the played twin
          preempt_at = edges[$] + longint'(i % 2);
          datagram   = new_datagram(7, number + 1, short_beats());
          line_edges(preempt_at, datagram.beats, 100, edges);
          void'(add_copy(0, datagram, edges, 0));
          number += 2;
        end
      end

      // A waiting frame reaches its 97th beat at the edge of its play while the other line has a
      // frame waiting, three times
      CaseLimitPlayWaiting: begin
        for (int i = 0; i < 3; i++) limit_round_leading(number, 1);
      end

      // The same with a first beat at the other port at that edge, with either line leading
      CaseLimitPlayPort: begin
        for (int i = 0; i < 2; i++) begin
          limit_round_leading(number, 0);
          limit_round_other(number);
        end
      end

      // A frame of B passes through and is known to have no channel, or no number, when a first
      // beat of the leading line A preempts it: at its sequence beat, one beat later, halfway to its
      // last beat and at its last beat, then at the last beat of two frames that end before their
      // sequence beat
      CaseCutUnnumbered: begin
        for (int i = 0; i < 6; i++) begin
          longint base;
          longint edges[$];
          longint preempt_at;
          tb_datagram datagram;
          tb_frame holder;
          int unsigned sequence_beat;

          base = (line_end(0) > line_end(1) ? line_end(0) : line_end(1)) + 40;
          datagram = new_datagram(i < 4 ? -1 : 12, number + 32'(i), 20);
          sequence_beat = kw_merge::sequence_beat_of(datagram.payload_start, 32'(sequence_offset),
                                                     sequence_wide);
          line_edges(base, i < 4 ? datagram.beats : sequence_beat, 100, edges);
          holder = add_copy(1, datagram, edges, 0);
          case (i)
            0: preempt_at = edges[sequence_beat];
            1: preempt_at = edges[sequence_beat+1];
            2: preempt_at = edges[(sequence_beat+datagram.beats)/2];
            default: preempt_at = edges[$];
          endcase
          datagram = new_datagram(12, number + 32'(i) + 100, short_beats());
          line_edges(preempt_at, datagram.beats, 100, edges);
          void'(add_copy(0, datagram, edges, 0));
          limit_frames.push_back('{holder.model, holder.model, frames[0][$].model});
        end
      end

      // A's frame holds the stream while B's copy of a number that A lost waits, and its play is
      // due two edges after A's last beat. B is disabled in the cycle after edge at, which is edge
      // v - 1 of a register write, so the play is due at v - 1 or at v.
      CaseDisablePlayBefore, CaseDisablePlayAt: begin
        longint edges[$];
        longint last_a;
        tb_datagram datagram;

        datagram = new_datagram(0, number, 30);
        line_edges(reset_edge + 10, datagram.beats, 100, edges);
        void'(add_copy(0, datagram, edges, 0));
        last_a = edges[$];
        datagram = new_datagram(0, number + 1, 10);
        line_edges(reset_edge + 13, datagram.beats, 100, edges);
        void'(add_copy(1, datagram, edges, 0));
        add_setting(which == CaseDisablePlayBefore ? last_a + 2 : last_a + 1, SettingEnable, 2'b01);
      end

      // B's frame passes through, B is disabled from the next edge, and A's first beat one edge
      // later preempts B's frame before its verdict. B's number is newer than A's, so B's frame
      // is not already received after A's verdict.
      CaseDisableHolder: begin
        longint edges[$];
        tb_datagram datagram;

        datagram = new_datagram(0, number + 5, 20, 0, 42);
        line_edges(reset_edge + 10, datagram.beats, 100, edges);
        void'(add_copy(1, datagram, edges, 0));
        add_setting(reset_edge + 11, SettingEnable, 2'b01);
        datagram = new_datagram(0, number, 12);
        line_edges(reset_edge + 12, datagram.beats, 100, edges);
        void'(add_copy(0, datagram, edges, 0));
      end

      // B's copy waits behind A's and is dropped as already received two edges after A's last
      // beat, which is edge v of the write that disables B
      CaseDisableReceived: begin
        longint edges[$];
        longint last_a;
        tb_datagram datagram;

        datagram = new_datagram(0, number, 10);
        line_edges(reset_edge + 10, datagram.beats, 100, edges);
        void'(add_copy(0, datagram, edges, 0));
        last_a = edges[$];
        line_edges(reset_edge + 12, datagram.beats, 100, edges);
        void'(add_copy(1, datagram, edges, 0));
        add_setting(last_a + 1, SettingEnable, 2'b01);
      end

      // B's frame of 100 beats waits behind A's and is dropped when B is disabled in mid-frame. It
      // still reaches its 97th beat at the port, and its good end still moves the lead to B.
      CaseDisableLong: begin
        longint edges[$];
        tb_datagram datagram;

        datagram = new_datagram(0, number, 30);
        line_edges(reset_edge + 10, datagram.beats, 100, edges);
        void'(add_copy(0, datagram, edges, 0));
        datagram = new_datagram(0, number + 1, 100);
        line_edges(reset_edge + 13, datagram.beats, 100, edges);
        void'(add_copy(1, datagram, edges, 0));
        add_setting(reset_edge + 30, SettingEnable, 2'b01);
      end

      // B's first beat in the cycle in which its enable falls, edge v - 1 of the write
      CaseDisableFirstBeat: begin
        longint edges[$];
        tb_datagram datagram;

        add_setting(reset_edge + 10, SettingEnable, 2'b01);
        datagram = new_datagram(0, number, 12, 0, 42);
        line_edges(reset_edge + 10, datagram.beats, 100, edges);
        void'(add_copy(1, datagram, edges, 0));
        place_single(0, new_datagram(0, number + 1, 12), 0, 16, 20);
      end

      // A rejected datagram of 100 beats passes through on A, and one on B waits behind it and
      // is dropped at its sequence beat
      CaseOverlongRejected: begin
        longint edges[$];
        tb_datagram datagram;

        datagram = new_datagram(-1, number, 100);
        line_edges(reset_edge + 10, datagram.beats, 100, edges);
        void'(add_copy(0, datagram, edges, 0));
        line_edges(reset_edge + 12, datagram.beats, 100, edges);
        void'(add_copy(1, datagram, edges, 0));
        place_pair(new_datagram(0, number + 1, short_beats()), 2, 1, 1, 0, 0, 16);
      end

      // Frames of 100 beats without a payload: A's passes through, B's waits behind it and plays
      // up to its last beat, where it is known to have no channel
      CaseOverlongUnnumbered: begin
        longint edges[$];
        tb_datagram datagram;

        datagram = new_datagram(-1, number, 100);
        line_edges(reset_edge + 10, datagram.beats, 100, edges);
        void'(add_copy(0, datagram, edges, 0, 1));
        line_edges(reset_edge + 12, datagram.beats, 100, edges);
        void'(add_copy(1, datagram, edges, 0, 1));
        place_pair(new_datagram(0, number + 1, short_beats()), 2, 1, 1, 0, 0, 16);
      end

      // B's rejected frame waits behind A's frame, and its play is due at edge e, two edges after
      // A's last beat. Its sequence beat, where it is known to have no channel, is captured at
      // k = e + 1, e and e - 1, so the play starts at k - 1, at k, and not at all. In the last part
      // A's next first beat at e preempts the play that starts at k.
      CaseNoChannelPlay: begin
        for (int part = 0; part < 4; part++) begin
          longint edges[$];
          longint base;
          longint play_at;
          longint sequence_at;
          int unsigned sequence_beat;
          tb_datagram datagram;

          base = (line_end(0) > line_end(1) ? line_end(0) : line_end(1)) + 40;
          datagram = new_datagram(0, number++, 12);
          line_edges(base, datagram.beats, 100, edges);
          void'(add_copy(0, datagram, edges, 0));
          play_at = edges[$] + 2;

          datagram = new_datagram(-1, number++, 0, 2);
          sequence_beat = kw_merge::sequence_beat_of(datagram.payload_start, 32'(sequence_offset),
                                                     sequence_wide);
          case (part)
            0: sequence_at = play_at + 1;
            2: sequence_at = play_at - 1;
            default: sequence_at = play_at;
          endcase
          edges.delete();
          for (int unsigned beat = 0; beat < sequence_beat; beat++) edges.push_back(base + 2 + beat);
          for (int unsigned beat = 0; beat < 3; beat++) edges.push_back(sequence_at + beat);
          void'(add_copy(1, datagram, edges, 0));

          if (part == 3) begin
            datagram = new_datagram(0, number++, 8);
            line_edges(play_at, datagram.beats, 100, edges);
            void'(add_copy(0, datagram, edges, 0));
          end
        end
      end

      // Line A leads with 4-beat frames (sequence beat 3) every 10 cycles and loses datagrams w and
      // w + 4, and line B sends every datagram 60 cycles after A's slot. B's copy of w has its
      // sequence beat at beat 5, so A's next first beat meets each play of it before its verdict.
      CaseStarvedPlay: begin
        longint slot;

        slot = reset_edge + 10;
        for (int i = 0; i < StarvedDatagrams; i++) begin
          longint edges[$];
          tb_datagram datagram;
          bit starved;

          starved = i == StarvedIndex;
          datagram = new_datagram(0, number + 32'(i), starved ? 6 : 4, 0, starved ? 66 : 42);
          line_edges(slot, datagram.beats, 100, edges);
          if (!starved && i != StarvedIndex + 4) void'(add_copy(0, datagram, edges, 0));
          foreach (edges[k]) edges[k] += 60;
          void'(add_copy(1, datagram, edges, 0));
          slot += starved ? 13 : 10;
        end
      end

      // Identical lines of one channel, B 100 cycles behind A, 5-beat frames around datagram n,
      // whose 7 beats carry the sequence beat at beat 5. Every copy of B but n's starts two edges
      // after a first beat of A. B's copy of n starts at edge 0 on a free stream, and A's frames of
      // n + 7 (edge 1) and n + 8 (edge 12) meet it. Line A loses n in the second case.
      CaseLaggingDuplicate, CaseLaggingOnlyCopy: begin
        longint origin;
        longint slot_edges[7] = '{-86, -71, -57, -42, -28, -13, 1};

        origin = reset_edge + 310;
        for (int j = -LaggingBefore; j <= LaggingAfter; j++) begin
          longint first_a;
          longint edges[$];
          int unsigned pattern[$];
          int cycle;
          tb_datagram datagram;

          if (j == 0) begin
            datagram = new_datagram(0, number + LaggingBefore, 7, 0, 66);
            first_a = origin - 100;
            pattern = '{0, 1, 2, 3, 4, 6, 7};
          end else begin
            datagram = new_datagram(0, number + 32'(LaggingBefore + j), 5, 0, 42);
            // Repeat A's slots every 7 datagrams and 98 cycles, so that B's copy of m, 100 cycles
            // later, starts two edges after A's first beat of m + 7
            cycle = (j + 69) / 7 - 10;
            first_a = origin + slot_edges[(j+69)%7] + 98 * longint'(cycle);
            pattern = '{0, 1, 2, 3, 4};
          end
          foreach (pattern[k]) edges.push_back(first_a + longint'(pattern[k]));
          if (j != 0 || which == CaseLaggingDuplicate) void'(add_copy(0, datagram, edges, 0));
          foreach (edges[k]) edges[k] += 100;
          void'(add_copy(1, datagram, edges, 0));
        end
      end

      // Line A leads and loses a datagram that line B then delivers in a frame of 4 to 6 beats with
      // its sequence beat at beat 3, on a free stream from edge 0. A runt of line A follows at edge
      // 0 to 4, once for each length.
      CaseRunt: begin
        for (int round = 0; round < 15; round++) begin
          longint base;
          longint edges[$];
          tb_datagram datagram;
          tb_frame passing;
          tb_frame runt;
          int offset;

          base = (line_end(0) > line_end(1) ? line_end(0) : line_end(1)) + 40;
          datagram = new_datagram(0, number, 5, 0, 42);
          line_edges(base, datagram.beats, 100, edges);
          void'(add_copy(0, datagram, edges, 0));
          datagram = new_datagram(0, number + 2, 5, 0, 42);
          line_edges(base + 10, datagram.beats, 100, edges);
          void'(add_copy(0, datagram, edges, 0));

          datagram = new_datagram(0, number + 1, 4 + round / 5, 0, 42);
          line_edges(base + 40, datagram.beats, 100, edges);
          passing = add_copy(1, datagram, edges, 0);
          offset = round % 5;
          edges = '{base + 40 + longint'(offset)};
          runt = add_copy(0, new_datagram(-1, random32(), 4), edges, 0, 1);
          runt_frames.push_back('{passing.model, runt.model});
          runt_offsets.push_back(offset);
          number += 3;
        end
      end

      // Single-line traffic, the second line enabled in a quiet gap, then line B alone
      CaseEnable: begin
        sparse();
        for (int i = 0; i < 15; i++) begin
          place_pair(new_datagram(12, number++, any_beats()), $urandom_range(0, 8), 1, 1,
                     $urandom_range(9) == 0, 0, 16);
        end
        add_setting(drained(), SettingEnable, 2'b11);
        place_single(0, new_datagram(13, random32(), short_beats()), 0, 16, 60);
        for (int i = 0; i < 20; i++) begin
          place_pair(new_datagram(12, number++, any_beats()), $urandom_range(0, 20) - 10,
                     $urandom_range(5) != 0, 1, 0, 0, 16);
        end
        add_setting(drained(), SettingEnable, 2'b10);
        place_single(1, new_datagram(13, random32(), short_beats()), 0, 16, 60);
        for (int i = 0; i < 15; i++) begin
          place_pair(new_datagram(12, number++, any_beats()), $urandom_range(0, 8), 1, 1, 0,
                     $urandom_range(9) == 0, 16);
        end
        add_setting(drained(), SettingEnable, 2'b00);
        place_single(0, new_datagram(13, random32(), short_beats()), 0, 16, 60);
        for (int i = 0; i < 5; i++) begin
          place_pair(new_datagram(12, number++, any_beats()), 4, 1, 1, 0, 0, 16);
        end
        add_setting(drained(), SettingEnable, 2'b01);
        place_single(1, new_datagram(13, random32(), short_beats()), 0, 16, 60);
        for (int i = 0; i < 5; i++) begin
          place_pair(new_datagram(12, number++, any_beats()), 4, 1, 1, 0, 0, 16);
        end
      end

      // Frames on both lines at the first edge after reset
      CaseFirstCycle: begin
        sparse();
        add_pair(new_datagram(14, number++, short_beats()), reset_edge + 1, reset_edge + 1, 0, 0, 16);
        for (int i = 0; i < 10; i++) begin
          place_pair(new_datagram(14, number++, short_beats()), $urandom_range(0, 6), 1, 1, 0, 0, 16);
        end
      end

      // Single-line mode from reset: line A alone, with B traffic ignored
      CaseSingle: begin
        for (int i = 0; i < 40; i++) begin
          place_pair(new_datagram($urandom_range(9) == 0 ? -1 : 0, number++, any_beats()),
                     $urandom_range(0, 20) - 10, 1, 1'($urandom_range(1)), $urandom_range(7) == 0, 0,
                     $urandom_range(100));
        end
      end

      // Skew that drifts, loss, errors, channels, stale and duplicate copies
      default: begin
        int skew;
        bit [31:0] numbers[4];

        foreach (numbers[c]) numbers[c] = random32();
        if ($urandom_range(1) == 0) sparse();
        skew = $urandom_range(0, 60) - 30;
        for (int i = 0; i < 80; i++) begin
          int channel;
          tb_datagram datagram;
          bit keep_a;
          bit keep_b;

          channel = $urandom_range(3);
          if ($urandom_range(7) == 0) skew += $urandom_range(0, 40) - 20;
          if (skew > 60 || skew < -60) skew = 0;
          keep_a = $urandom_range(9) != 0;
          keep_b = $urandom_range(9) != 0;
          datagram = new_datagram($urandom_range(19) == 0 ? -1 : channel, numbers[channel]++,
                                  any_beats());
          place_pair(datagram, skew, keep_a, keep_b, $urandom_range(15) == 0, $urandom_range(15) == 0,
                     $urandom_range(100), 1'($urandom_range(1)));
          if ($urandom_range(19) == 0) begin
            place_single($urandom_range(1), new_datagram(channel, numbers[channel] -
                                                         $urandom_range(1, 80), short_beats()), 0, 16);
          end
        end
      end
    endcase
  endfunction

  // What each directed case must have reached
  function bit check_intent(string name, int which);
    longint a[MERGE_COUNTERS];
    longint b[MERGE_COUNTERS];
    bit reached;

    a = model.counters[0];
    b = model.counters[1];
    case (which)
      CaseZeroSkewA: reached = model.lead == 0 && b[MERGE_DUPLICATES] > 20 && model.lead_moves == 0;
      CaseZeroSkewB: reached = model.lead == 1 && a[MERGE_DUPLICATES] > 20;
      CaseLeadChange: reached = model.lead_moves >= 5 && a[MERGE_CUTS] + b[MERGE_CUTS] > 0;
      CaseLossOne: reached = sum_lost() == 0 && a[MERGE_DELAYED] + b[MERGE_DELAYED] > 0;
      CaseLossBoth: reached = sum_lost() == missing_both && missing_both > 0;
      CaseFcsTwin: reached = a[MERGE_DELAYED] > 0 && b[MERGE_DELAYED] > 0 && unaccepted() > 0 &&
          model.lead_moves >= 9;
      CaseErrorBurst: reached = a[MERGE_OVERFLOWS] + b[MERGE_OVERFLOWS] == 0 && sum_lost() == 0;
      CaseChannels: reached = model.seeded[0] && model.seeded[1];
      CaseWrap: reached = model.newest[15] < 100 && b[MERGE_STALES] > 0;
      CaseStale: reached = b[MERGE_STALES] > 0 && b[MERGE_DUPLICATES] > 0;
      CaseResync: reached = a[MERGE_STALES] + b[MERGE_STALES] > 0 && model.newest[8] == 24;
      CaseLineDown: reached = model.down_events[1].size() >= 2 && model.down_events[0].size() >= 1;
      CaseLimitWrite: reached = model.down_events[0].size() == 2 && model.down_events[1].size() == 2;
      CaseOverflow: reached = b[MERGE_OVERFLOWS] > 0;
      CaseRoomEdge: reached = b[MERGE_OVERFLOWS] == 1 && b[MERGE_DELAYED] == 2;
      CaseErroredTwin: begin
        int unsigned counted;
        int unsigned uncounted;

        counted   = 0;
        uncounted = 0;
        foreach (model.frames[i]) begin
          kw_merge_frame copy;

          copy = model.frames[i];
          if (copy.line != 1 || !copy.fcs_error || copy.cuts != 1 || copy.state != MERGE_DROPPED) begin
            continue;
          end
          if (copy.received_drop) counted++;
          else uncounted++;
        end
        reached = counted == 3 && uncounted == 3 && b[MERGE_DUPLICATES] == 3 && b[MERGE_CUTS] == 6;
      end
      CaseLimitPlayWaiting: reached = limit_reached(1) && a[MERGE_OVERFLOWS] == 3;
      CaseLimitPlayPort: reached = limit_reached(0) && a[MERGE_OVERFLOWS] == 4;
      CaseCutUnnumbered: begin
        reached = b[MERGE_CUTS] == 6 && a[MERGE_CUTS] == 0;
        foreach (limit_frames[i]) begin
          if (limit_frames[i][0].cuts != 1 || limit_frames[i][0].state != MERGE_DROPPED ||
              limit_frames[i][0].numbered() || limit_frames[i][2].wait_of(0) != 0) begin
            reached = 0;
          end
        end
      end
      CaseEnable: reached = a[MERGE_ACCEPTED] + b[MERGE_ACCEPTED] > 0;
      CaseDisablePlayBefore: reached = b[MERGE_ACCEPTED] == 1 && b[MERGE_DELAYED] == 1;
      CaseDisablePlayAt: reached = a[MERGE_ACCEPTED] == 1 && b[MERGE_ACCEPTED] == 0;
      CaseDisableHolder: reached = b[MERGE_CUTS] == 1 && a[MERGE_ACCEPTED] == 1;
      CaseDisableLong: reached = b[MERGE_OVERFLOWS] == 1 && b[MERGE_ACCEPTED] == 0 && model.lead == 1;
      CaseDisableReceived: reached = a[MERGE_ACCEPTED] == 1 && b[MERGE_ACCEPTED] == 0;
      CaseOverlongRejected: reached = a[MERGE_ACCEPTED] == 1 || b[MERGE_ACCEPTED] == 1;
      CaseOverlongUnnumbered: reached = a[MERGE_OVERFLOWS] == 1 && b[MERGE_OVERFLOWS] == 1;
      CaseStarvedPlay: begin
        kw_merge_frame starved;
        kw_merge_frame fifth;

        // Report how B's copy of w and of w + 4 fared
        foreach (model.frames[i]) begin
          if (model.frames[i].line != 1) continue;
          if (model.frames[i].number == first_number + StarvedIndex) starved = model.frames[i];
          if (model.frames[i].number == first_number + StarvedIndex + 4) fifth = model.frames[i];
        end
        $display("[tb_arbiter] %s: B's copy of w started %0d times, cut %0d times, accepted %b, wait %0d; B's copy of w + 4 accepted %b; LINE_OVERFLOW_B %0d",
                 name, starved.passes, starved.cuts, starved.accepted(), starved.wait_of(0),
                 fifth.accepted(), b[MERGE_OVERFLOWS]);
        // Preempted once by A's 4-beat frame, then played G edges after its last beat, unpreempted.
        // Every place of line B is free again in time for B's copy of w + 4.
        reached = starved.cuts == 1 && starved.accepted() && starved.wait_of(0) <= 8 &&
            fifth.accepted() && b[MERGE_OVERFLOWS] == 0;
      end
      CaseLaggingDuplicate, CaseLaggingOnlyCopy: begin
        kw_merge_frame copy_b;
        kw_merge_frame preempting;
        kw_merge_frame meeting;
        longint origin;
        longint sequence_edge;
        longint longest_beat;
        longint waited_a;
        longint copies;

        // Find B's copy of n and A's frames of n + 7 and n + 8
        waited_a = 0;
        foreach (model.frames[i]) begin
          kw_merge_frame frame;

          frame = model.frames[i];
          if (frame.line == 1 && frame.number == first_number + LaggingBefore) copy_b = frame;
          if (frame.line == 0 && frame.number == first_number + LaggingBefore + 7) preempting = frame;
          if (frame.line == 0 && frame.number == first_number + LaggingBefore + 8) meeting = frame;
          if (frame.line == 0) foreach (frame.merged[k]) waited_a += frame.merged[k] != frame.capture[k];
        end
        origin = copy_b.first_edge();
        copies = longint'(LaggingBefore) + longint'(LaggingAfter) + 1;
        sequence_edge = copy_b.capture[copy_b.sequence_beat];
        longest_beat = 0;
        foreach (copy_b.merged[k]) begin
          if (copy_b.wait_of(k) > longest_beat) longest_beat = copy_b.wait_of(k);
        end
        $display("[tb_arbiter] %s: B's copy of n started %0d times, cut %0d times, latest start at edge %0d, %s at edge %0d, sequence beat captured at edge %0d, longest beat wait %0d; A's copy of n + 8 wait %0d; beats of A that waited %0d; LINE_CUT_B %0d, LINE_DUPLICATE_B %0d, LINE_DELAYED_A %0d, LINE_DELAYED_B %0d, LONGEST_WAIT %0d",
                 name, copy_b.passes, copy_b.cuts, copy_b.merged[0] - origin, copy_b.verdict.name(),
                 copy_b.verdict_edge - origin, sequence_edge - origin, longest_beat,
                 meeting.wait_of(0), waited_a, b[MERGE_CUTS], b[MERGE_DUPLICATES], a[MERGE_DELAYED],
                 b[MERGE_DELAYED], model.longest_wait);

        // Edges of the stimulus, one preemption and no lead move or overflow
        reached = 1;
        reached &= meets(name, "first edge of A's frame of n + 7", preempting.first_edge() - origin, 1);
        reached &= meets(name, "first edge of A's frame of n + 8", meeting.first_edge() - origin, 12);
        reached &= meets(name, "capture edge of B's sequence beat of n", sequence_edge - origin, 6);
        reached &= meets(name, "cuts of B's copy of n", longint'(copy_b.cuts), 1);
        reached &= meets(name, "LINE_CUT_B", b[MERGE_CUTS], 1);
        reached &= meets(name, "lead moves", longint'(model.lead_moves), 0);
        reached &= meets(name, "LINE_OVERFLOW of both lines", a[MERGE_OVERFLOWS] + b[MERGE_OVERFLOWS], 0);
        if (which == CaseLaggingDuplicate) begin
          // Rule 8 drops B's copy at k + 2 before any play of it, so no frame of A waits
          reached &= meets(name, "B's copy of n dropped as received", longint'(copy_b.received_drop), 1);
          reached &= meets(name, "B's copy of n played", longint'(copy_b.played), 0);
          reached &= meets(name, "drop edge of B's copy of n", copy_b.verdict_edge - origin, 8);
          reached &= meets(name, "wait of A's frame of n + 8", meeting.wait_of(0), 0);
          reached &= meets(name, "beats of A that waited", waited_a, 0);
          reached &= meets(name, "LINE_DUPLICATE_B", b[MERGE_DUPLICATES], copies);
          reached &= meets(name, "LINE_DELAYED_A", a[MERGE_DELAYED], 0);
          reached &= meets(name, "LONGEST_WAIT", model.longest_wait, 0);
        end else begin
          longint start;

          // The copy that must be played starts at the later of k + 2 and G edges after the last
          // beat of the frame that preempted it, edge 8, and its wait never grows from there
          start = sequence_edge + 2;
          if (preempting.end_merged + PlayGap > start) start = preempting.end_merged + PlayGap;
          reached &= meets(name, "B's copy of n accepted", longint'(copy_b.accepted()), 1);
          reached &= meets(name, "starts of B's copy of n", longint'(copy_b.passes), 2);
          reached &= meets(name, "play start of B's copy of n", copy_b.merged[0] - origin, start - origin);
          reached &= meets(name, "longest beat wait of B's copy of n", longest_beat, start - origin);
          reached &= meets(name, "shortest beat wait of B's copy of n at least P",
                           longint'(copy_b.wait_of(copy_b.beats() - 1) >= PlayDelay), 1);
          reached &= meets(name, "LONGEST_WAIT", model.longest_wait, copy_b.wait_of(copy_b.sequence_beat));
          reached &= meets(name, "LINE_ACCEPTED_B", b[MERGE_ACCEPTED], 1);
        end
      end
      CaseRunt: begin
        longint played;

        // Each runt passes only where the stream is free: at edge 0, where the leading line wins
        // the tie, and after the last beat of B's frame
        played = 0;
        reached = meets(name, "rounds", longint'(runt_frames.size()), 15);
        foreach (runt_frames[i]) begin
          kw_merge_frame passing;
          kw_merge_frame runt;
          string round;
          string outcome;
          bit free;

          passing = runt_frames[i][0];
          runt = runt_frames[i][1];
          round = $sformatf("B's frame of %0d beats, runt at edge %0d", passing.beats(), runt_offsets[i]);
          free = runt_offsets[i] == 0 || runt_offsets[i] >= int'(passing.beats());
          played += longint'(passing.played);
          outcome = "kept";
          if (runt.merged[0] == runt.first_edge()) outcome = "passed";
          else if (runt.state == MERGE_DROPPED) outcome = "dropped";
          $display("[tb_arbiter] %s: %s: frame started %0d times, cut %0d times, %s, first beat wait %0d; runt %s",
                   name, round, passing.passes, passing.cuts, passing.verdict.name(),
                   passing.wait_of(0), outcome);
          reached &= meets(name, {round, ", starts of B's frame"}, longint'(passing.passes), 1);
          reached &= meets(name, {round, ", B's frame accepted"}, longint'(passing.accepted()), 1);
          reached &= meets(name, {round, ", B's last beat entered"}, longint'(passing.merged[passing.beats()-1] >= 0), 1);
          reached &= meets(name, {round, ", wait of B's frame"}, passing.wait_of(0),
                           runt_offsets[i] == 0 ? PlayDelay : 0);
          reached &= meets(name, {round, ", runt passed"}, longint'(runt.merged[0] == runt.first_edge()),
                           longint'(free));
        end
        reached &= meets(name, "LINE_CUT_B", b[MERGE_CUTS], 0);
        reached &= meets(name, "LINE_DELAYED_B", b[MERGE_DELAYED], played);
        reached &= meets(name, "played frames of B", played, 3);
        reached &= meets(name, "LINE_DELAYED_A", a[MERGE_DELAYED], 0);
        reached &= meets(name, "lead moves", longint'(model.lead_moves), 0);
      end
      CaseNoChannelPlay: begin
        int unsigned entered[$];

        // Beats of each rejected copy that entered the merged stream: 2, 1, 0 and 0
        foreach (model.frames[i]) begin
          int unsigned count;

          if (model.frames[i].channel >= 0) continue;
          count = 0;
          foreach (model.frames[i].merged[k]) count += model.frames[i].merged[k] >= 0;
          entered.push_back(count);
        end
        reached = entered == '{2, 1, 0, 0} && b[MERGE_CUTS] == 0;
      end
      default: reached = 1;
    endcase
    if (!reached) begin
      $display("[tb_arbiter] %s: A %0p, B %0p, lost %0d, lead %0d, %0d lead moves", name, a, b,
               sum_lost(), model.lead, model.lead_moves);
    end
    return reached;
  endfunction

  // Hand-worked cases of the model alone
  function void check_model();
    kw_merge m;
    kw_merge_frame f[$];
    int errors;

    errors = 0;
    $display("[tb_arbiter] model: hand-worked cases");

    // Zero skew, A leading: B's copy waits and is dropped as received when A's copy has ended
    // (A's last merged beat 15, so edge 17, where a play could also start)
    m = hand_model(64);
    f = '{hand(m, 0, 10, 6, 1, 0), hand(m, 1, 10, 6, 1, 0), hand(m, 0, 30, 6, 2, 0), hand(m, 1, 30, 6, 2, 0)};
    m.run_until(100);
    errors += differs("A's copy new", f[0].verdict, MERGE_NEW);
    errors += differs("B's copy never played", f[1].merged[0], -1);
    errors += differs("B's copy dropped as received", f[1].received_drop, 1);
    errors += differs("B's copy dropped at", f[1].verdict_edge, 17);
    errors += differs("B's copy duplicate", f[1].verdict, MERGE_DUPLICATE);
    errors += differs("second B copy dropped", f[3].received_drop, 1);
    errors += differs("DUPLICATE of B", m.counters[1][MERGE_DUPLICATES], 2);
    errors += differs("merged beats", m.beats.size(), 12);
    errors += differs("lead", m.lead, 0);

    // B three ahead: A preempts at B's sequence beat, B's copy is dropped as received at 20, and
    // A's sequence beat at B's last beat plus 1 keeps the lead on A
    m = hand_model(64);
    f = '{hand(m, 1, 10, 6, 1, 0), hand(m, 0, 13, 6, 1, 0), hand(m, 1, 30, 6, 2, 0), hand(m, 0, 33, 6, 2, 0)};
    m.run_until(100);
    errors += differs("B's copy cut once", f[0].cuts, 1);
    errors += differs("B's copy dropped as received", f[0].received_drop, 1);
    errors += differs("B's copy dropped at", f[0].verdict_edge, 20);
    errors += differs("A's copy new", f[1].verdict, MERGE_NEW);
    errors += differs("second B copy passes", f[2].wait_of(0), 0);
    errors += differs("second A copy preempts", f[3].wait_of(0), 0);
    errors += differs("lead", m.lead, 0);
    errors += differs("CUT of B", m.counters[1][MERGE_CUTS], 2);

    // B four ahead: no preemption after B's verdict, the lead moves to B at 17, two edges after
    // B's last beat, so A's copy plays at 17 and is cut at its verdict
    m = hand_model(64);
    f = '{hand(m, 1, 10, 6, 1, 0), hand(m, 0, 14, 6, 1, 0)};
    m.run_until(16);
    errors += differs("lead at 16", m.lead, 0);
    m.run_until(100);
    errors += differs("lead", m.lead, 1);
    errors += differs("A's copy played", f[1].merged[0], 17);
    errors += differs("A's copy cut at its verdict", f[1].merged[3], 20);
    errors += differs("A's copy duplicate", f[1].verdict, MERGE_DUPLICATE);
    errors += differs("CUT of A", m.counters[0][MERGE_CUTS], 0);

    // Window of 8: loss, jumps, stale, duplicate
    m = hand_model(8);
    f.delete();
    foreach (hand_numbers[i]) f.push_back(hand(m, 0, 10 + 10 * i, 5, hand_numbers[i], 0));
    m.run_until(300);
    // 4 leaves at 12, 13 to 22 never enter at 30, 23 to 29 leave at 100 with 31 to 91
    errors += differs("lost", m.lost[0], 1 + 10 + 7 + 62);
    errors += differs("92 stale", f[13].verdict, MERGE_STALE);
    errors += differs("93 new", f[14].verdict, MERGE_NEW);
    errors += differs("93 again duplicate", f[15].verdict, MERGE_DUPLICATE);

    // Wrap: 1 after 0xFFFFFFFE is new, 0xFFFFFFFF is inside, half the range away is stale
    m = hand_model(8);
    f = '{hand(m, 0, 10, 5, 32'hFFFF_FFFE, 0), hand(m, 0, 20, 5, 1, 0), hand(m, 0, 30, 5, 32'hFFFF_FFFF, 0),
          hand(m, 0, 40, 5, 32'h8000_0001, 0), hand(m, 0, 50, 5, 9, 0)};
    m.run_until(100);
    errors += differs("1 new", f[1].verdict, MERGE_NEW);
    errors += differs("0xFFFFFFFF new", f[2].verdict, MERGE_NEW);
    errors += differs("half range stale", f[3].verdict, MERGE_STALE);
    errors += differs("0 lost when 9 arrives", m.lost[0], 1);

    // FCS error on A's copy while B's waits, so the lead moves to B two edges after A's errored
    // last beat at 15; then both errored, A's flag two edges before play
    m = hand_model(64);
    f = '{hand(m, 0, 10, 6, 7, 1), hand(m, 1, 12, 6, 7, 0), hand(m, 1, 40, 6, 8, 1), hand(m, 0, 42, 4, 8, 1)};
    m.run_until(16);
    errors += differs("lead at 16", m.lead, 0);
    m.run_until(100);
    errors += differs("B's copy new after A's error", f[1].verdict, MERGE_NEW);
    errors += differs("B's wait", f[1].wait_of(0), 5);
    errors += differs("longest wait", m.longest_wait, 5);
    errors += differs("errored waiting copy dropped", f[3].state, MERGE_DROPPED);
    errors += differs("DELAYED of B", m.counters[1][MERGE_DELAYED], 1);
    errors += differs("lead", m.lead, 1);

    // A play due at the first beat of the leading line is preempted before its first beat, is not
    // counted as cut and starts again after the new frame
    m = hand_model(64);
    f = '{hand(m, 0, 10, 5, 1, 0), hand(m, 1, 11, 5, 2, 0), hand(m, 0, 16, 5, 3, 0)};
    m.run_until(100);
    errors += differs("new frame preempts", f[2].merged[0], 16);
    errors += differs("play after it", f[1].merged[0], 22);
    errors += differs("CUT of B", m.counters[1][MERGE_CUTS], 0);

    // The same play against a first beat of its own line: the play goes first
    m = hand_model(64);
    f = '{hand(m, 0, 10, 5, 1, 0), hand(m, 1, 11, 5, 2, 0), hand(m, 1, 16, 5, 3, 0)};
    m.run_until(100);
    errors += differs("play at its edge", f[1].merged[0], 16);
    errors += differs("new frame accepted", f[2].verdict, MERGE_NEW);
    errors += differs("new frame played after it", f[2].merged[0], 22);

    // A frame of A waits behind B's judged holder; the next frame of A meets a free stream but
    // waits behind it, so the frames of A enter in arrival order
    m = hand_model(64);
    f = '{hand(m, 1, 10, 10, 1, 0), hand(m, 0, 14, 3, 2, 0), hand(m, 0, 20, 5, 3, 0)};
    m.run_until(100);
    errors += differs("first A frame played", f[1].merged[0], 21);
    errors += differs("second A frame played after it", f[2].merged[0], 25);
    errors += differs("second A frame new", f[2].verdict, MERGE_NEW);
    errors += differs("DELAYED of A", m.counters[0][MERGE_DELAYED], 2);

    // Line B alone enabled while a single-line frame of A holds the stream: B's frame is dual,
    // waits behind it, and is judged when played
    m = new(64);
    m.set_enable(1, 2'b01);
    m.set_enable(12, 2'b10);
    f = '{hand(m, 0, 10, 10, 1, 0), hand(m, 1, 14, 6, 5, 0)};
    m.run_until(100);
    errors += differs("A's frame single-line", f[0].dual, 0);
    errors += differs("B's frame dual-line", f[1].dual, 1);
    errors += differs("B's frame played", f[1].merged[0], 21);
    errors += differs("B's frame new", f[1].verdict, MERGE_NEW);
    errors += differs("DELAYED of B", m.counters[1][MERGE_DELAYED], 1);

    // Overlong copy judged new ends after 96 beats with its mark cleared, so its twin is new
    m = hand_model(64);
    f = '{hand(m, 0, 10, 100, 5, 0), hand(m, 1, 12, 6, 5, 0)};
    m.run_until(300);
    errors += differs("overlong copy new", f[0].verdict, MERGE_NEW);
    errors += differs("last merged beat", f[0].end_merged, 105);
    errors += differs("OVERFLOW of A", m.counters[0][MERGE_OVERFLOWS], 1);
    errors += differs("twin played new", f[1].verdict, MERGE_NEW);
    errors += differs("twin played at", f[1].merged[0], 107);

    if (errors != 0) $fatal(1, "model: %0d hand-worked results differ", errors);
    $display("[tb_arbiter] model: hand-worked cases agree");
  endfunction

  bit [31:0] hand_numbers[16] = '{1, 2, 3, 5, 6, 7, 8, 9, 10, 11, 12, 30, 100, 92, 93, 93};

  function kw_merge hand_model(int unsigned window);
    kw_merge m;

    m = new(window);
    m.set_enable(1, 2'b11);
    return m;
  endfunction

  // Frame of a hand-worked case on channel 0, beats back to back, sequence beat 3 (2 if short)
  function kw_merge_frame hand(kw_merge m, int unsigned line, longint first, int unsigned beats,
                               bit [31:0] number, bit fcs_error);
    longint edges[$];

    for (int unsigned k = 0; k < beats; k++) edges.push_back(first + k);
    return m.add_frame(line, edges, 0, beats > 5 ? 3 : 2, number, fcs_error);
  endfunction

  // Report a direct expectation of a case that the prediction misses
  function bit meets(string name, string what, longint seen, longint expected);
    if (seen == expected) return 1;
    $display("[tb_arbiter] %s: %s is %0d, expected %0d", name, what, seen, expected);
    return 0;
  endfunction

  function int differs(string what, longint seen, longint expected);
    if (seen == expected) return 0;
    $display("[tb_arbiter] model: %s is %0d, worked out as %0d", what, seen, expected);
    return 1;
  endfunction
endclass
