// Line arbiter unit testbench

module tb_arbiter;
  import kw_pkg::*;

  localparam kw_cfg_t CFG = KW_CFG;

  `include "kw_types.svh"

  // The model and the stimulus records are classes local to the testbench
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "kw_merge.svh"

  localparam int unsigned Channels = CFG.filters;
  localparam int unsigned Window = CFG.sequence_window;
  localparam int unsigned BufferBeats = CFG.line_buffer_beats;
  localparam int unsigned BufferFrames = CFG.line_buffer_frames;
  localparam int unsigned MaxBeats = 96;
  localparam int unsigned Tries = 50;
  localparam longint TakenDelay = 2;
  // Delays P and G of the merge rules
  localparam longint PlayDelay = 2;
  localparam longint PlayGap = 2;
  localparam int TraceCounters = int'(MERGE_COUNTERS);

  // One frame as kw_ingress presents it, with its model record
  class tb_frame;
    kw_merge_frame         model;
    bit            [127:0] data            [$];
    int unsigned           payload_start;
    int unsigned           payload_beat;
    int unsigned           verdict_beat;
    int unsigned           finish_beat;
    bit            [  4:0] finish_position;
    bit            [ 63:0] timestamp;
    bit                    line_verdict;
  endclass

  // A datagram, shared by its copies on both lines
  class tb_datagram;
    int              channel;
    bit       [31:0] number;
    int unsigned     beats;
    byte unsigned    bytes           [];
    int unsigned     payload_start;
    int unsigned     finish_beat;
    bit       [ 4:0] finish_position;
  endclass

  // A setting change, driven after an edge
  class tb_setting;
    longint          at;
    int              kind;
    bit       [31:0] value;
  endclass


  localparam int SettingEnable = 0;
  localparam int SettingLimit = 1;
  localparam int SettingResync = 2;
  localparam int SettingWaitClear = 3;

  // Cases
  localparam int CaseZeroSkewA = 0;
  localparam int CaseZeroSkewB = 1;
  localparam int CaseLeadChange = 2;
  localparam int CaseLossOne = 3;
  localparam int CaseLossBoth = 4;
  localparam int CaseFcsTwin = 5;
  localparam int CaseErrorBurst = 6;
  localparam int CaseChannels = 7;
  localparam int CaseWrap = 8;
  localparam int CaseStale = 9;
  localparam int CaseResync = 10;
  localparam int CaseLineDown = 11;
  localparam int CaseOverflow = 12;
  localparam int CaseEnable = 13;
  localparam int CaseFirstCycle = 14;
  localparam int CaseRandom = 15;
  localparam int CaseSingle = 16;
  localparam int CaseLimitWrite = 17;
  localparam int CaseRoomEdge = 18;
  localparam int CaseErroredTwin = 19;
  localparam int CaseLimitPlayWaiting = 20;
  localparam int CaseLimitPlayPort = 21;
  localparam int CaseCutUnnumbered = 22;
  localparam int CaseDisablePlayBefore = 23;
  localparam int CaseDisablePlayAt = 24;
  localparam int CaseDisableHolder = 25;
  localparam int CaseDisableReceived = 26;
  localparam int CaseDisableFirstBeat = 27;
  localparam int CaseOverlongRejected = 28;
  localparam int CaseOverlongUnnumbered = 29;
  localparam int CaseNoChannelPlay = 30;
  localparam int CaseDisableLong = 31;
  localparam int CaseStarvedPlay = 32;
  localparam int StarvedDatagrams = 60;
  localparam int StarvedIndex = 5;
  localparam int CaseLaggingDuplicate = 33;
  localparam int CaseLaggingOnlyCopy = 34;
  localparam int CaseRunt = 35;
  localparam int LaggingBefore = 14;
  localparam int LaggingAfter = 14;

  // A mismatch that a marked case expects at every edge from first to last after its reset, where
  // the unit shows seen and the model expected. CaseEnd stands for the last edge of the case.
  localparam longint CaseEnd = -1;

  class tb_mark;
    string           case_name;
    string           field;
    longint          first;
    longint          last;
    longint          seen;
    longint          expected;
    bit              hit             [longint];
  endclass

  // One entry of the run list
  typedef struct {
    string       name;
    bit [1:0]    enable;
    int unsigned idle_limit;
    int          which;
    bit          cut;
    int unsigned seed;
    string       known;
  } tb_entry_t;

  // Tasks of a module are inlined at every call, and class methods never are, so the case
  // builders live in a class and each task below has one caller.
  `include "tb_arbiter_cases.svh"

  /* verilator lint_on DECLFILENAME */

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Unit under test
  gcfg_t        gcfg_line     [2];
  beat_t        beat_line     [2];
  beat_end_t    beat_end_line [2];
  frame_t       frame_line    [2];
  acfg_t        acfg;
  gcfg_t        gcfg_merged;
  beat_t        beat_merged;
  beat_end_t    beat_end_merged;
  frame_t       frame_merged;
  arb_status_t  status;
  cnt_arbiter_t count;

  kw_arbiter #(
      .CFG          (CFG),
      .gcfg_t       (gcfg_t),
      .beat_t       (beat_t),
      .beat_end_t   (beat_end_t),
      .frame_t      (frame_t),
      .acfg_t       (acfg_t),
      .arb_status_t (arb_status_t),
      .cnt_arbiter_t(cnt_arbiter_t)
  ) u_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .gcfg_a_i    (gcfg_line[0]),
      .beat_a_i    (beat_line[0]),
      .beat_end_a_i(beat_end_line[0]),
      .frame_a_i   (frame_line[0]),
      .gcfg_b_i    (gcfg_line[1]),
      .beat_b_i    (beat_line[1]),
      .beat_end_b_i(beat_end_line[1]),
      .frame_b_i   (frame_line[1]),
      .acfg_i      (acfg),
      .gcfg_o      (gcfg_merged),
      .beat_o      (beat_merged),
      .beat_end_o  (beat_end_merged),
      .frame_o     (frame_merged),
      .status_o    (status),
      .count_o     (count)
  );

  // Case under way
  tb_case               stim;
  tb_entry_t            entries          [$];
  kw_merge_beat         expected         [longint];
  bit           [  3:0] expected_tag     [longint];
  string                case_name;
  bit                   case_failed;
  int unsigned          failures;
  int unsigned          known_failures;
  int unsigned          cases;
  tb_mark               marks            [$];
  tb_mark               case_marks       [$];

  // Driver state per line
  int unsigned          cursor           [2];
  bit           [  3:0] ingress_tag      [2];
  tb_frame              previous_frame   [2];
  int                   previous_beat    [2];

  // What the unit showed in the case
  longint               seen_counters    [2]              [MERGE_COUNTERS];
  longint               seen_lost        [Channels];
  longint               seen_down        [2]              [$];
  int unsigned          down_pulses      [2];
  bit           [  1:0] previous_down;
  kw_merge_beat         previous_merged;
  bit           [  3:0] previous_tag;
  longint               edge_count;
  longint               checks;
  bit                   trace;
  int unsigned          seed_first;
  int unsigned          seed_count;
  string                only_case;

  // Numbers the unit accepted, for the property check
  bit                   accepted_good    [int]            [bit [31:0]];
  bit           [ 31:0] accepted_newest  [int];
  kw_merge_frame        open_accept;

  // Totals over every case
  longint               total_counters   [2]              [MERGE_COUNTERS];
  longint               total_lost;
  longint               total_beats;
  longint               total_frames;
  longint               total_longest;

  // Record a mismatch and stop the case
  function automatic void fail(string what);
    if (case_failed) return;
    case_failed = 1;
    failures++;
    $display("[tb_arbiter] FAIL %s at edge %0d after reset: %s", case_name,
             edge_count - stim.reset_edge, what);
  endfunction

  // Edge of a mark after the case's reset
  function automatic longint mark_edge(longint at);
    return at == CaseEnd ? stim.case_end - stim.reset_edge : at;
  endfunction

  // Whether a mark of the case expects this mismatch at edge at after the reset
  function automatic bit marked(string field, longint at, longint seen, longint expected);
    foreach (case_marks[i]) begin
      tb_mark mark;

      mark = case_marks[i];
      if (mark.field == field && at >= mark_edge(mark.first) && at <= mark_edge(mark.last) &&
          mark.seen == seen && mark.expected == expected) begin
        mark.hit[at] = 1;
        return 1;
      end
    end
    return 0;
  endfunction

  // Record a mismatch of a field that a mark can name, and go on when the case's mark expects it
  function automatic void differ(string field, longint seen, longint expected, string what);
    if (!marked(field, edge_count - stim.reset_edge, seen, expected)) fail(what);
  endfunction

  // Fail a marked case whose mark names a mismatch that did not occur at every edge of its span
  function automatic void check_marks();
    foreach (case_marks[i]) begin
      tb_mark mark;

      mark = case_marks[i];
      for (longint at = mark_edge(mark.first); at <= mark_edge(mark.last); at++) begin
        if (mark.hit.exists(at)) continue;
        case_failed = 1;
        failures++;
        $display("[tb_arbiter] FAIL %s: stale mark, %s %0d where the model has %0d is not seen at edge %0d after reset",
                 case_name, mark.field, mark.seen, mark.expected, at);
        break;
      end
    end
  endfunction

  // Expected merged beats by edge, with the merged tag of each. A beat that a mark names as absent
  // from the unit's stream is left out, so the tags of later beats count only the frames shown.
  function automatic void expect_beats();
    bit [3:0] tag;
    bit [3:0] pass_tag;

    expected.delete();
    expected_tag.delete();
    tag = '1;
    pass_tag = '1;
    foreach (stim.model.beats[i]) begin
      kw_merge_beat beat;

      beat = stim.model.beats[i];
      if (expected.exists(beat.at)) $fatal(1, "the model put two beats at edge %0d", beat.at);
      if (marked("merged beat", beat.at - stim.reset_edge, 0, 1)) continue;
      expected[beat.at] = beat;
      if (beat.first) begin
        expected_tag[beat.at] = tag;
        tag++;
        pass_tag = tag;
      end else begin
        expected_tag[beat.at] = pass_tag;
      end
    end
  endfunction

  // Drive both lines for the cycle after edge at, as kw_ingress presents a beat in its E0 cycle
  function automatic void drive_lines(longint at);
    for (int l = 0; l < 2; l++) begin
      beat_t     beat;
      beat_end_t beat_end;
      frame_t    status_line;
      tb_frame   frame;
      int        index;

      // Keep idle cycles noisy
      beat = beat_line[l];
      beat.valid = 1'b0;
      beat.first = 1'b0;
      beat.last = 1'b0;
      beat.start = 1'b0;
      beat.data = {$urandom, $urandom, $urandom, $urandom};
      beat_end = '0;
      beat_end.finish_position = 5'($urandom);
      index = -1;
      frame = null;
      while (cursor[l] < stim.frames[l].size() && stim.frames[l][cursor[l]].model.last_edge() < at) begin
        cursor[l]++;
      end
      if (cursor[l] < stim.frames[l].size()) begin
        frame = stim.frames[l][cursor[l]];
        foreach (frame.model.capture[i]) if (frame.model.capture[i] == at) index = i;
      end
      if (index >= 0) begin
        beat.valid = 1'b1;
        beat.data = frame.data[index];
        beat.first = index == 0;
        beat.last = index == int'(frame.model.beats()) - 1;
        beat.start = index == int'(frame.payload_beat);
        beat.start_position = beat.start ? 4'(frame.payload_start % 16) : 4'($urandom);
        // The verdict is final from the beat after the payload start
        beat.verdict = index > int'(frame.payload_beat) ? frame.line_verdict : 1'($urandom);
        if (index >= int'(frame.payload_beat)) begin
          beat.channel = frame.model.channel >= 0 ? FilterIndexWidth'(frame.model.channel) : '0;
        end else begin
          beat.channel = FilterIndexWidth'($urandom);
        end
        // Step the tag at a first beat, shown from the next beat on
        beat.tag = ingress_tag[l];
        if (index == 0) ingress_tag[l]++;
        beat_end.finish = index == int'(frame.finish_beat);
        beat_end.finish_position = beat_end.finish ? frame.finish_position : 5'($urandom);
      end

      // Report the frame status one cycle after its beat
      status_line = frame_line[l];
      status_line.start = 1'b0;
      status_line.finish = 1'b0;
      status_line.fcs_error = 1'b0;
      if (previous_frame[l] != null) begin
        if (previous_beat[l] == 0) begin
          status_line.start = 1'b1;
          status_line.tag = ingress_tag[l];
          status_line.timestamp = previous_frame[l].timestamp;
        end
        if (previous_beat[l] == int'(previous_frame[l].model.beats()) - 1) begin
          status_line.finish = 1'b1;
          status_line.tag = ingress_tag[l];
          status_line.fcs_error = previous_frame[l].model.fcs_error;
        end
      end
      previous_frame[l] = index >= 0 ? frame : null;
      previous_beat[l] = index;

      beat_line[l] = beat;
      beat_end_line[l] = beat_end;
      frame_line[l] = status_line;
    end

    // Apply the settings of this edge; pulses last one cycle
    acfg.resync = '0;
    acfg.wait_clear = 1'b0;
    foreach (stim.settings[i]) begin
      if (stim.settings[i].at != at) continue;
      case (stim.settings[i].kind)
        SettingEnable: acfg.enable = 2'(stim.settings[i].value);
        SettingLimit: acfg.idle_limit = stim.settings[i].value;
        SettingResync: acfg.resync = Channels'(stim.settings[i].value);
        default: acfg.wait_clear = 1'b1;
      endcase
    end
  endfunction

  // Number of a merged copy, read from its data
  function automatic bit [31:0] number_of(tb_frame frame);
    int unsigned field;
    bit [31:0] number;

    field = frame.payload_start + 32'(stim.sequence_offset);
    if (stim.sequence_wide && stim.sequence_big_endian) field += 4;
    for (int i = 0; i < 4; i++) begin
      int unsigned at;
      bit [7:0] value;

      at = field + i;
      value = frame.data[at/16][8*(at%16)+:8];
      if (stim.sequence_big_endian) number[8*(3-i)+:8] = value;
      else number[8*i+:8] = value;
    end
    return number;
  endfunction

  // Check that a number is accepted at most once inside its window, from the merged stream alone
  function automatic void check_once(tb_frame frame, bit good_end);
    int channel;
    bit [31:0] number;

    channel = frame.model.channel;
    number = number_of(frame);
    if (!good_end) begin
      if (accepted_good.exists(channel)) accepted_good[channel].delete(number);
      return;
    end
    if (!accepted_newest.exists(channel) || int'(number - accepted_newest[channel]) > 0) begin
      accepted_newest[channel] = number;
    end
    if (accepted_good.exists(channel) && accepted_good[channel].exists(number) &&
        int'(accepted_newest[channel] - number) < int'(Window)) begin
      fail($sformatf("number %0d of channel %0d accepted twice inside its window", number, channel));
    end
    accepted_good[channel][number] = 1;
  endfunction

  // Field name of a counter in a mark
  function automatic string counter_field(int l, int k);
    return $sformatf("line %s %s", l != 0 ? "B" : "A", kw_merge_counter_e'(k));
  endfunction

  // Compare every counter with the model after edge at. The unit reports a verdict and the drop
  // of a waiting copy already received at the copy's verdict edge, an overflow and a cut at the
  // edge after the beat that causes it, and lost numbers three edges after the verdict edge. The
  // model counts a verdict one edge before its verdict edge and the other events at their edge.
  function automatic void check_counters(longint at);
    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < TraceCounters; k++) begin
        longint due;

        due = stim.counter_after(at - 1, l, k);
        if (k == MERGE_DUPLICATES) due += stim.received_at(at, l, 0);
        if (k == MERGE_STALES) due += stim.received_at(at, l, 1);
        if (seen_counters[l][k] != due) begin
          differ(counter_field(l, k), seen_counters[l][k], due,
                 $sformatf("line %s counter %s is %0d after this edge, expected %0d",
                           l != 0 ? "B" : "A", kw_merge_counter_e'(k), seen_counters[l][k], due));
        end
      end
    end
    for (int c = 0; c < int'(Channels); c++) begin
      if (seen_lost[c] != stim.lost_after(at - 4, c)) begin
        differ($sformatf("LOST of channel %0d", c), seen_lost[c], stim.lost_after(at - 4, c),
               $sformatf("LOST of channel %0d is %0d after this edge, expected %0d", c,
                         seen_lost[c], stim.lost_after(at - 4, c)));
      end
    end
  endfunction

  // Compare the outputs in the cycle after edge at
  function automatic void check_outputs(longint at);
    kw_merge_beat beat;
    tb_frame frame;

    // Merged beat
    beat = expected.exists(at) ? expected[at] : null;
    if (trace) begin
      $display("[tb_arbiter] %0d: A %b%b%b B %b%b%b | merged %b%b%b tag %0d verdict %b | status %b%b tag %0d | expected %s",
               at - stim.reset_edge, beat_line[0].valid, beat_line[0].first, beat_line[0].last,
               beat_line[1].valid, beat_line[1].first, beat_line[1].last, beat_merged.valid,
               beat_merged.first, beat_merged.last, beat_merged.tag, beat_merged.verdict,
               frame_merged.start, frame_merged.finish, frame_merged.tag,
               beat == null ? "-" : $sformatf("%s%0d[%0d]", beat.frame.line != 0 ? "B" : "A",
                                              beat.frame.id, beat.index));
    end
    if (beat_merged.valid !== (beat != null)) begin
      string dropped;

      // Name a copy that the model dropped as already received near this edge
      dropped = "";
      foreach (stim.model.frames[i]) begin
        kw_merge_frame mf;

        mf = stim.model.frames[i];
        if (mf.received_drop && mf.verdict_edge <= at && mf.verdict_edge + 2 >= at) begin
          dropped = $sformatf(" (%s dropped as received at edge %0d)", mf.describe(),
                              mf.verdict_edge - stim.reset_edge);
        end
      end
      fail($sformatf("merged beat %s, expected %s%s", beat_merged.valid ? "present" : "absent",
                     beat == null ? "none" : $sformatf("beat %0d of %s", beat.index,
                                                        beat.frame.describe()), dropped));
      return;
    end
    if (beat != null) begin
      int unsigned index;
      bit verdict;
      string where;
      bit cut_due;
      bit last_due;
      bit finish_due;

      frame = stim.by_model[beat.frame.user];
      index = beat.index;
      where = $sformatf("beat %0d of %s", index, beat.frame.describe());
      checks++;
      if (beat_merged.data !== frame.data[index]) fail($sformatf("data of %s", where));
      // A dual-line frame ends in the merged stream at its 96th beat, which also closes its payload
      cut_due = beat.frame.dual && frame.model.beats() > MaxBeats && index == MaxBeats - 1;
      last_due = index == frame.model.beats() - 1 || cut_due;
      finish_due = index == frame.finish_beat ||
          cut_due && index >= frame.payload_beat && index < frame.finish_beat;
      if (beat_merged.first !== beat.first || beat_merged.last !== last_due) begin
        fail($sformatf("first %b last %b on %s", beat_merged.first, beat_merged.last, where));
      end
      if (beat_merged.start !== (index == frame.payload_beat) ||
          beat_merged.start && beat_merged.start_position !== 4'(frame.payload_start % 16)) begin
        fail($sformatf("payload start on %s", where));
      end
      if (beat_merged.tag !== expected_tag[at]) begin
        fail($sformatf("tag %0d on %s, expected %0d", beat_merged.tag, where, expected_tag[at]));
      end
      if (beat_end_merged.finish !== finish_due || beat_end_merged.finish &&
          beat_end_merged.finish_position !== (index == frame.finish_beat ? frame.finish_position :
                                               5'(BeatBytes))) begin
        fail($sformatf("payload end on %s", where));
      end
      if (index > frame.payload_beat) begin
        bit judged;
        bit early;

        // The verdict is due on its beat; a played copy may show it sooner
        judged = frame.line_verdict;
        if (beat.frame.dual && beat.frame.numbered() && beat.frame.verdict != MERGE_NEW) judged = 1'b0;
        verdict = index >= frame.verdict_beat ? judged : frame.line_verdict;
        early = index < frame.verdict_beat && beat_merged.verdict === judged;
        if (beat_merged.verdict !== verdict && !early) begin
          fail($sformatf("verdict %b on %s (%s), expected %b", beat_merged.verdict, where,
                         beat.frame.verdict.name(), verdict));
        end
        if (frame.line_verdict && beat_merged.channel !== FilterIndexWidth'(beat.frame.channel)) begin
          fail($sformatf("channel %0d on %s", beat_merged.channel, where));
        end
      end
      if (index > 0 && (gcfg_merged.header_length !== stim.case_gcfg.header_length ||
                        gcfg_merged.length_offset !== stim.case_gcfg.length_offset ||
                        gcfg_merged.length_wide !== stim.case_gcfg.length_wide ||
                        gcfg_merged.length_big_endian !== stim.case_gcfg.length_big_endian ||
                        gcfg_merged.length_adjust !== stim.case_gcfg.length_adjust ||
                        gcfg_merged.type_offset !== stim.case_gcfg.type_offset)) begin
        fail($sformatf("framing of the merged stream on %s", where));
      end

      // Follow accepted copies for the property check
      if (beat.frame.dual && beat.frame.numbered() && index == frame.verdict_beat &&
          beat_merged.verdict) begin
        open_accept = beat.frame;
      end
      if (open_accept == beat.frame && index == frame.model.beats() - 1) begin
        check_once(frame, !beat.frame.fcs_error);
        open_accept = null;
      end
    end

    // Frame status of the previous merged beat: single-line frames as kw_ingress shows them,
    // dual-line frames only when judged new, from the verdict edge to the edge after the end
    begin
      bit start_due;
      bit finish_due;
      bit errored;
      kw_merge_frame mf;

      start_due = 0;
      finish_due = 0;
      errored = 0;
      mf = previous_merged == null ? null : previous_merged.frame;
      if (mf != null && !mf.dual) begin
        start_due = previous_merged.first;
        finish_due = previous_merged.last;
        errored = mf.fcs_error;
      end else if (mf != null && mf.verdict == MERGE_NEW && previous_merged.pass == mf.passes) begin
        start_due = previous_merged.index == mf.sequence_beat;
        finish_due = previous_merged.last;
        errored = mf.fcs_error || previous_merged.index != mf.beats() - 1;
      end
      if (frame_merged.start !== start_due || frame_merged.finish !== finish_due) begin
        fail($sformatf("frame status start %b finish %b, expected %b %b for %s",
                       frame_merged.start, frame_merged.finish, start_due, finish_due,
                       previous_merged == null ? "no beat" :
                       $sformatf("beat %0d of %s", previous_merged.index,
                                 previous_merged.frame.describe())));
      end else if (start_due || finish_due) begin
        tb_frame last;

        last = stim.by_model[mf.user];
        if (frame_merged.tag !== previous_tag ||
            start_due && frame_merged.timestamp !== last.timestamp ||
            finish_due && frame_merged.fcs_error !== errored) begin
          fail($sformatf("frame status tag %0d (expected %0d) timestamp %h FCS %b of %s",
                         frame_merged.tag, previous_tag, frame_merged.timestamp,
                         frame_merged.fcs_error, mf.describe()));
        end
      end
    end
    previous_merged = beat;
    if (beat != null) previous_tag = beat.first ? expected_tag[at] + 4'd1 : expected_tag[at];

    // Counter events and down bits
    for (int l = 0; l < 2; l++) begin
      seen_counters[l][MERGE_ACCEPTED] += count.accepted[l];
      seen_counters[l][MERGE_DUPLICATES] += count.duplicate[l];
      seen_counters[l][MERGE_STALES] += count.stale[l];
      seen_counters[l][MERGE_OVERFLOWS] += count.overflow[l];
      seen_counters[l][MERGE_CUTS] += count.cut[l];
      seen_counters[l][MERGE_DELAYED] += count.delayed[l];
      down_pulses[l] += count.down[l];
      if (status.down[l] && !previous_down[l]) seen_down[l].push_back(at);
    end
    if (count.lost) seen_lost[count.lost_channel] += count.lost_count;
    previous_down = status.down;
    check_counters(at);

    // Frame ends of taken frames, in step with the frame event of kw_ingress
    for (int l = 0; l < 2; l++) begin
      bit taken;

      taken = 0;
      foreach (stim.frames[l][i]) begin
        if (stim.frames[l][i].model.last_edge() == at - TakenDelay) begin
          taken = stim.frames[l][i].model.state != MERGE_IGNORED;
        end
      end
      if (status.ingress_taken[l] !== taken) begin
        differ($sformatf("ingress_taken of line %s", l != 0 ? "B" : "A"),
               longint'(status.ingress_taken[l]), longint'(taken),
               $sformatf("ingress_taken of line %s is %b, expected %b", l != 0 ? "B" : "A",
                         status.ingress_taken[l], taken));
      end
    end
  endfunction

  // Reset the unit with the case's settings; the model restarts at the last edge in reset
  task automatic apply_reset(tb_entry_t entry);
    @(posedge clk);
    edge_count++;
    #1;
    rst_n = 1'b0;
    acfg = '0;
    acfg.enable = entry.enable;
    acfg.idle_limit = entry.idle_limit;
    acfg.sequence_offset = stim.sequence_offset;
    acfg.sequence_wide = stim.sequence_wide;
    acfg.sequence_big_endian = stim.sequence_big_endian;
    gcfg_line = '{stim.case_gcfg, stim.case_gcfg};
    for (int l = 0; l < 2; l++) begin
      beat_line[l] = '0;
      beat_end_line[l] = '0;
      frame_line[l] = '0;
      cursor[l] = 0;
      ingress_tag[l] = '1;
      previous_frame[l] = null;
      previous_beat[l] = -1;
      seen_down[l].delete();
      down_pulses[l] = 0;
      for (int k = 0; k < MERGE_COUNTERS; k++) seen_counters[l][k] = 0;
    end
    seen_lost = '{default: 0};
    previous_down = '0;
    previous_merged = null;
    previous_tag = '1;
    accepted_good.delete();
    accepted_newest.delete();
    open_accept = null;
    repeat (3) begin
      @(posedge clk);
      edge_count++;
      #1;
      if (beat_merged.valid || frame_merged.start || frame_merged.finish || count != '0) begin
        fail("merged stream or counters active in reset");
      end
    end
    rst_n = 1'b1;
    stim.restart(edge_count, entry.enable, entry.idle_limit);
  endtask

  // Compare the totals and the status at the end of a case
  function automatic void check_totals();
    int unsigned accepted;
    string window;

    for (int l = 0; l < 2; l++) begin
      for (int k = 0; k < MERGE_COUNTERS; k++) begin
        if (seen_counters[l][k] != stim.model.counters[l][k]) begin
          differ(counter_field(l, k), seen_counters[l][k], stim.model.counters[l][k],
                 $sformatf("line %s counter %s: %0d, expected %0d", l != 0 ? "B" : "A",
                           kw_merge_counter_e'(k), seen_counters[l][k], stim.model.counters[l][k]));
        end
        total_counters[l][k] += stim.model.counters[l][k];
      end
    end
    for (int c = 0; c < int'(Channels); c++) begin
      if (seen_lost[c] != stim.model.lost[c]) begin
        differ($sformatf("LOST of channel %0d", c), seen_lost[c], stim.model.lost[c],
               $sformatf("LOST of channel %0d: %0d, expected %0d", c, seen_lost[c],
                         stim.model.lost[c]));
      end
      total_lost += stim.model.lost[c];
      // A mark gives the newest number of a window relative to the first number of the case
      window = $sformatf("window of channel %0d: seeded %b newest %0d, expected %b %0d", c,
                         status.seeded[c], status.newest[c], stim.model.seeded[c],
                         stim.model.newest[c]);
      if (status.seeded[c] !== stim.model.seeded[c]) begin
        differ($sformatf("seeded of channel %0d", c), longint'(status.seeded[c]),
               longint'(stim.model.seeded[c]), window);
      end else if (stim.model.seeded[c] && status.newest[c] !== stim.model.newest[c]) begin
        differ($sformatf("newest of channel %0d", c), longint'(status.newest[c] - stim.first_number),
               longint'(stim.model.newest[c] - stim.first_number), window);
      end
    end
    if (status.lead !== stim.model.lead) begin
      differ("lead", longint'(status.lead), longint'(stim.model.lead),
             $sformatf("lead %s, expected %s", status.lead ? "B" : "A", stim.model.lead ? "B" : "A"));
    end
    if (status.longest_wait !== 32'(stim.model.longest_wait)) begin
      differ("longest wait", longint'(status.longest_wait), stim.model.longest_wait,
             $sformatf("longest wait %0d, expected %0d", status.longest_wait,
                       stim.model.longest_wait));
    end
    for (int l = 0; l < 2; l++) begin
      if (status.down[l] !== stim.model.down[l]) begin
        fail($sformatf("down bit of line %s: %b, expected %b", l != 0 ? "B" : "A",
                       status.down[l], stim.model.down[l]));
      end
      if (seen_down[l].size() != stim.model.down_events[l].size() ||
          down_pulses[l] != stim.model.down_events[l].size()) begin
        fail($sformatf("line %s went down %0d times with %0d interrupt events, expected %0d",
                       l != 0 ? "B" : "A", seen_down[l].size(), down_pulses[l],
                       stim.model.down_events[l].size()));
      end else begin
        foreach (seen_down[l][i]) begin
          longint due;

          due = stim.model.down_events[l][i];
          if (seen_down[l][i] < due || seen_down[l][i] > due + 2) begin
            fail($sformatf("line %s down at edge %0d, expected %0d to %0d", l != 0 ? "B" : "A",
                           seen_down[l][i] - stim.reset_edge, due - stim.reset_edge,
                           due + 2 - stim.reset_edge));
          end
        end
      end
    end
    if (case_failed) return;
    accepted = 0;
    foreach (stim.model.frames[i]) accepted += stim.model.frames[i].accepted();
    total_beats += stim.model.beats.size();
    total_frames += stim.model.frames.size();
    if (stim.model.longest_wait > total_longest) total_longest = stim.model.longest_wait;
    $display("[tb_arbiter] %s: %0d frames, %0d accepted, %0d merged beats, A %0p, B %0p, lost %0d, longest wait %0d",
             case_name, stim.model.frames.size(), accepted, stim.model.beats.size(),
             stim.model.counters[0], stim.model.counters[1], stim.sum_lost(),
             stim.model.longest_wait);
  endfunction

  // Reset, build, predict, drive and compare one case
  task automatic play(tb_entry_t entry);
    string problem;

    case_name = entry.name;
    case_failed = 0;
    cases++;
    case_marks.delete();
    foreach (marks[i]) if (marks[i].case_name == entry.name) case_marks.push_back(marks[i]);
    if ((entry.known != "") != (case_marks.size() != 0)) begin
      $fatal(1, "case %s needs both a known-issue reason and the mismatches it expects", case_name);
    end
    if (entry.seed != 0) begin
      void'($urandom(entry.seed));
      $display("[tb_arbiter] seed %0d", entry.seed);
    end
    stim.random_framing();
    stim.random_sequence_field(entry.which);
    apply_reset(entry);
    if (!stim.prepare(entry.which, entry.cut, problem)) begin
      fail($sformatf("every draw of the stimulus meets a free order, the last %s", problem));
      return;
    end
    if (!stim.check_intent(case_name, entry.which)) begin
      failures++;
      $display("[tb_arbiter] FAIL %s: the stimulus does not reach what the case tests", case_name);
    end
    expect_beats();
    while (edge_count < stim.case_end && !case_failed) begin
      @(posedge clk);
      edge_count++;
      #1;
      drive_lines(edge_count);
      #1;
      check_outputs(edge_count);
    end
    if (entry.cut) begin
      $display("[tb_arbiter] %s: reset at edge %0d after %0d merged beats", case_name,
               stim.case_end - stim.reset_edge, stim.model.beats.size());
    end else if (!case_failed) begin
      check_totals();
    end

    // A marked case that showed exactly the mismatches of its mark is a known issue
    if (!case_failed) check_marks();
    if (entry.known != "" && !case_failed) begin
      known_failures++;
      $display("[tb_arbiter] KNOWN %s: %s", case_name, entry.known);
    end
  endtask

  function automatic void add_entry(string name, bit [1:0] enable, int unsigned idle_limit,
                                    int which, bit cut = 0, int unsigned seed = 0,
                                    string known = "");
    entries.push_back('{name, enable, idle_limit, which, cut, seed, known});
  endfunction

  // A mismatch that the case of that name expects
  function automatic void add_mark(string name, string field, longint first, longint last,
                                   longint seen, longint expected);
    tb_mark mark;

    mark = new();
    mark.case_name = name;
    mark.field = field;
    mark.first = first;
    mark.last = last;
    mark.seen = seen;
    mark.expected = expected;
    marks.push_back(mark);
  endfunction

  // Whether a case name contains a text, for +case=
  function automatic bit name_has(string name, string text);
    for (int i = 0; i + text.len() <= name.len(); i++) begin
      if (name.substr(i, i + text.len() - 1) == text) return 1;
    end
    return 0;
  endfunction

  initial begin
    rst_n = 1'b0;
    edge_count = 0;
    failures = 0;
    known_failures = 0;
    cases = 0;
    checks = 0;
    acfg = '0;
    gcfg_line = '{default: '0};
    beat_line = '{default: '0};
    beat_end_line = '{default: '0};
    frame_line = '{default: '0};
    void'($urandom(1));
    trace = $test$plusargs("trace");
    seed_first = 1;
    seed_count = 20;
    void'($value$plusargs("seed_first=%d", seed_first));
    void'($value$plusargs("seed_count=%d", seed_count));
    stim = new();
    stim.check_model();

    // Directed cases
    add_entry("zero skew, A leading", 2'b11, 0, CaseZeroSkewA);
    add_entry("zero skew, B leading", 2'b11, 0, CaseZeroSkewB);
    add_entry("lead changes", 2'b11, 0, CaseLeadChange);
    add_entry("loss on one line", 2'b11, 0, CaseLossOne);
    add_entry("loss on both lines", 2'b11, 0, CaseLossBoth);
    add_entry("FCS error on the first copy", 2'b11, 0, CaseFcsTwin);
    add_entry("errors on the leading line at line rate", 2'b11, 0, CaseErrorBurst);
    add_entry("far-apart channels", 2'b11, 0, CaseChannels);
    add_entry("wrap at 2^32", 2'b11, 0, CaseWrap);
    add_entry("stale copies", 2'b11, 0, CaseStale);
    add_entry("resync", 2'b11, 0, CaseResync);
    add_entry("line down and back", 2'b11, 300, CaseLineDown);
    add_entry("idle limit written late", 2'b11, 0, CaseLimitWrite);
    add_entry("buffer filled", 2'b11, 0, CaseOverflow);
    add_entry("enable changes", 2'b01, 0, CaseEnable);
    add_entry("single line", 2'b01, 0, CaseSingle);
    add_entry("first cycle after reset", 2'b11, 0, CaseFirstCycle);
    add_entry("reset in mid-traffic", 2'b11, 0, CaseRandom, 1);
    add_entry("first cycle after a reset in mid-traffic", 2'b11, 0, CaseFirstCycle);
    add_entry("first beat right after a written last beat", 2'b11, 0, CaseRoomEdge);
    add_entry("played twin preempted at its errored last beat", 2'b11, 0, CaseErroredTwin);
    add_entry("97th beat at its play, the other line waiting", 2'b11, 0, CaseLimitPlayWaiting);
    add_entry("97th beat at its play, a first beat at the other port", 2'b11, 0, CaseLimitPlayPort);
    add_entry("holder known to have no channel preempted", 2'b11, 0, CaseCutUnnumbered);
    add_entry("line disabled with a play due at v - 1", 2'b11, 0, CaseDisablePlayBefore);
    add_entry("line disabled with a play due at v", 2'b11, 0, CaseDisablePlayAt);
    add_entry("holder of a disabled line preempted", 2'b11, 0, CaseDisableHolder, 0, 0,
              "the merge model keeps a frame of a disabled line waiting after it is preempted, and plays it");
    add_mark("holder of a disabled line preempted", "merged beat", 25, 44, 0, 1);
    add_mark("holder of a disabled line preempted", "line B MERGE_ACCEPTED", 29, CaseEnd, 0, 1);
    add_mark("holder of a disabled line preempted", "line B MERGE_DELAYED", 29, CaseEnd, 0, 1);
    add_mark("holder of a disabled line preempted", "newest of channel 0", CaseEnd, CaseEnd, 0, 5);
    add_mark("holder of a disabled line preempted", "longest wait", CaseEnd, CaseEnd, 0, 15);
    add_entry("line disabled in a waiting frame of 100 beats", 2'b11, 0, CaseDisableLong);
    add_entry("line disabled at the drop of a received copy", 2'b11, 0, CaseDisableReceived, 0, 0,
              "the merge model drops the waiting frames of a disabled line ahead of rule 8");
    add_mark("line disabled at the drop of a received copy", "line B MERGE_DUPLICATES", 21, CaseEnd, 1, 0);
    add_entry("first beat of a line at edge v - 1 of its disable", 2'b11, 0, CaseDisableFirstBeat,
              0, 0, "the merge model samples the enables at edge v, where the unit samples them at v - 1");
    add_mark("first beat of a line at edge v - 1 of its disable", "merged beat", 10, 21, 0, 1);
    add_mark("first beat of a line at edge v - 1 of its disable", "line B MERGE_ACCEPTED", 14, CaseEnd, 0, 1);
    add_mark("first beat of a line at edge v - 1 of its disable", "ingress_taken of line B", 23, 23, 0, 1);
    add_mark("first beat of a line at edge v - 1 of its disable", "seeded of channel 0", CaseEnd, CaseEnd, 0, 1);
    add_mark("first beat of a line at edge v - 1 of its disable", "lead", CaseEnd, CaseEnd, 0, 1);
    add_entry("rejected frames past 96 beats", 2'b11, 0, CaseOverlongRejected, 0, 0,
              "the merge model counts in LINE_OVERFLOW a frame known at its sequence beat to have no channel");
    add_mark("rejected frames past 96 beats", "line A MERGE_OVERFLOWS", 107, CaseEnd, 0, 1);
    add_mark("rejected frames past 96 beats", "line B MERGE_OVERFLOWS", 109, CaseEnd, 0, 1);
    add_entry("frames without a payload past 96 beats", 2'b11, 0, CaseOverlongUnnumbered);
    add_entry("plays around the no-channel edge", 2'b11, 0, CaseNoChannelPlay);
    add_entry("play of a late sequence beat against the leading line at line rate", 2'b11, 0,
              CaseStarvedPlay);
    add_entry("preempted copy of the lagging line with its twin accepted", 2'b11, 0,
              CaseLaggingDuplicate);
    add_entry("preempted copy of the lagging line that the leading line lost", 2'b11, 0,
              CaseLaggingOnlyCopy);
    add_entry("runt of the leading line against a passing frame", 2'b11, 0, CaseRunt);

    // Random cases on fixed seeds, 1 to 20 unless seed_first and seed_count say otherwise
    if ($test$plusargs("random_only")) entries.delete();
    if ($value$plusargs("case=%s", only_case)) seed_count = 0;
    for (int unsigned seed = seed_first; seed < seed_first + seed_count; seed++) begin
      add_entry($sformatf("random seed %0d", seed), 2'b11, 0, CaseRandom, 0, seed);
    end

    foreach (entries[i]) if (only_case == "" || name_has(entries[i].name, only_case)) play(entries[i]);

    $display("[tb_arbiter] %0d cases, %0d beats compared, %0d frames, %0d merged beats", cases,
             checks, total_frames, total_beats);
    for (int l = 0; l < 2; l++) begin
      $display("[tb_arbiter] line %s: accepted %0d, duplicate %0d, stale %0d, overflow %0d, cut %0d, delayed %0d",
               l != 0 ? "B" : "A", total_counters[l][0], total_counters[l][1],
               total_counters[l][2], total_counters[l][3], total_counters[l][4],
               total_counters[l][5]);
    end
    $display("[tb_arbiter] lost %0d, longest wait %0d, stimulus drawn again %0d times at %0d free orders",
             total_lost, total_longest, stim.redraws, stim.free_orders);
    $display("[tb_arbiter] %0d marked cases showed exactly the mismatches of their marks", known_failures);
    if (failures != 0) $fatal(1, "%0d failures in %0d cases", failures, cases);
    $display("PASS");
    $finish;
  end

endmodule
