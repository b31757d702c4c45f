// A/B line arbiter

module kw_arbiter
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type gcfg_t = logic,
    parameter type beat_t = logic,
    parameter type beat_end_t = logic,
    parameter type frame_t = logic,
    parameter type acfg_t = logic,
    parameter type arb_status_t = logic,
    parameter type cnt_arbiter_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Line A from its kw_ingress
    input gcfg_t     gcfg_a_i,
    input beat_t     beat_a_i,
    input beat_end_t beat_end_a_i,
    input frame_t    frame_a_i,

    // Line B from its kw_ingress
    input gcfg_t     gcfg_b_i,
    input beat_t     beat_b_i,
    input beat_end_t beat_end_b_i,
    input frame_t    frame_b_i,

    input acfg_t acfg_i,

    // Merged stream
    output gcfg_t     gcfg_o,
    output beat_t     beat_o,
    output beat_end_t beat_end_o,
    output frame_t    frame_o,

    output arb_status_t  status_o,
    output cnt_arbiter_t count_o
);

  localparam int unsigned NumberWidth = 32;
  localparam int unsigned StampWidth = 32;
  localparam int unsigned ChannelWidth = kw_idx_w(CFG.filters);
  localparam int unsigned LineA = 0;
  localparam int unsigned LineB = 1;
  localparam int unsigned Frames = CFG.line_buffer_frames;
  localparam int unsigned Checks = Lines * Frames;
  localparam int unsigned DropWidth = kw_idx_w(Frames + 1);

  // Line inputs by index
  gcfg_t     [Lines-1:0] line_gcfg;
  beat_t     [Lines-1:0] line_beat;
  beat_end_t [Lines-1:0] line_end;
  frame_t    [Lines-1:0] line_frame;

  assign line_gcfg  = {gcfg_b_i, gcfg_a_i};
  assign line_beat  = {beat_b_i, beat_a_i};
  assign line_end   = {beat_end_b_i, beat_end_a_i};
  assign line_frame = {frame_b_i, frame_a_i};

  // Waiting copies already received
  logic [     Lines-1:0][Frames-1:0]                   received_check;
  logic [     Lines-1:0][Frames-1:0][ChannelWidth-1:0] received_channel;
  logic [     Lines-1:0][Frames-1:0][ NumberWidth-1:0] received_number;
  logic [     Lines-1:0][Frames-1:0]                   received_drop;
  logic [     Lines-1:0][Frames-1:0]                   received_stale;
  logic [     Lines-1:0][Frames-1:0]                   held_open;

  // Cycle stamp for waits and play order
  logic [StampWidth-1:0]                               stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp_q <= '0;
    else stamp_q <= stamp_q + 1'b1;
  end

  logic             both_enabled;
  logic             both_enabled_q;
  logic [Lines-1:0] dual;

  assign both_enabled = &acfg_i.enable;

  // Merge state
  logic                                      holder_q;
  logic                                      holder_line_q;
  logic                                      holder_play_q;
  logic                                      holder_single_q;
  logic                                      holder_judged_q;
  logic                                      holder_merged_q;
  logic                                      source_line_q;
  logic                                      source_play_q;
  logic                                      lead_q;
  logic                                      frame_ok_q;

  // Line units
  logic      [Lines-1:0]                     space_ok;
  logic      [Lines-1:0]                     overflow;
  logic      [Lines-1:0]                     port_sequence;
  logic      [Lines-1:0]                     port_early;
  logic      [Lines-1:0][   NumberWidth-1:0] port_number;
  logic      [Lines-1:0]                     port_end;
  logic      [Lines-1:0]                     port_end_good;
  logic      [Lines-1:0]                     take;
  logic      [Lines-1:0]                     preempt;
  logic      [Lines-1:0]                     judged;
  logic      [Lines-1:0]                     play_start;
  logic      [Lines-1:0]                     waiting;
  logic      [Lines-1:0]                     wait_valid;
  beat_t     [Lines-1:0]                     play_beat;
  beat_end_t [Lines-1:0]                     play_end;
  gcfg_t     [Lines-1:0]                     play_gcfg;
  logic      [Lines-1:0]                     play_sequence;
  logic      [Lines-1:0][   NumberWidth-1:0] play_number;
  logic      [Lines-1:0][    StampWidth-1:0] play_sequence_stamp;
  logic      [Lines-1:0][TimestampWidth-1:0] play_timestamp;
  logic      [Lines-1:0]                     play_errored;
  logic      [Lines-1:0]                     play_cut;
  logic      [Lines-1:0]                     play_drop;
  logic      [Lines-1:0]                     play_abort;
  logic      [Lines-1:0]                     play_preempted;
  logic      [Lines-1:0]                     port_limit;
  logic      [Lines-1:0]                     ingress_taken;
  logic      [Lines-1:0]                     down;
  logic      [Lines-1:0]                     down_event;
  logic                                      judged_bad;

  for (genvar l = 0; l < Lines; l++) begin : g_line
    kw_arbiter_line #(
        .CFG       (CFG),
        .gcfg_t    (gcfg_t),
        .beat_t    (beat_t),
        .beat_end_t(beat_end_t),
        .frame_t   (frame_t)
    ) u_line (
        .clk                  (clk),
        .rst_n                (rst_n),
        .gcfg_i               (line_gcfg[l]),
        .beat_i               (line_beat[l]),
        .beat_end_i           (line_end[l]),
        .frame_i              (line_frame[l]),
        .enable_i             (acfg_i.enable[l]),
        .sequence_offset_i    (acfg_i.sequence_offset),
        .sequence_wide_i      (acfg_i.sequence_wide),
        .sequence_big_endian_i(acfg_i.sequence_big_endian),
        .idle_limit_i         (acfg_i.idle_limit),
        .stamp_i              (stamp_q),
        .dual_i               (dual[l]),
        .take_i               (take[l]),
        .space_ok_o           (space_ok[l]),
        .overflow_o           (overflow[l]),
        .port_sequence_o      (port_sequence[l]),
        .port_early_o         (port_early[l]),
        .port_number_o        (port_number[l]),
        .port_end_o           (port_end[l]),
        .port_end_good_o      (port_end_good[l]),
        .preempt_i            (holder_q && holder_line_q == 1'(l) && |preempt),
        .judged_i             (judged[l]),
        .judged_bad_i         (judged_bad),
        .play_start_i         (play_start[l]),
        .received_check_o     (received_check[l]),
        .received_channel_o   (received_channel[l]),
        .received_number_o    (received_number[l]),
        .received_drop_i      (received_drop[l]),
        .held_open_o          (held_open[l]),
        .waiting_o            (waiting[l]),
        .wait_valid_o         (wait_valid[l]),
        .play_beat_o          (play_beat[l]),
        .play_end_o           (play_end[l]),
        .play_gcfg_o          (play_gcfg[l]),
        .play_sequence_o      (play_sequence[l]),
        .play_number_o        (play_number[l]),
        .play_sequence_stamp_o(play_sequence_stamp[l]),
        .play_timestamp_o     (play_timestamp[l]),
        .play_errored_o       (play_errored[l]),
        .play_cut_o           (play_cut[l]),
        .play_drop_o          (play_drop[l]),
        .play_abort_o         (play_abort[l]),
        .play_preempted_o     (play_preempted[l]),
        .port_limit_o         (port_limit[l]),
        .ingress_taken_o      (ingress_taken[l]),
        .down_o               (down[l]),
        .down_event_o         (down_event[l])
    );
  end

  // Two-line rules for a line while both lines are enabled, while the other line's frame holds the
  // stream, and while a frame taken under them still holds the stream or waits in a buffer. The
  // other line's single-line frame counts too, so that a first beat after an enable change waits
  // for it instead of cutting it.
  for (genvar l = 0; l < Lines; l++) begin : g_dual
    assign dual[l] = both_enabled || |waiting ||
        (holder_q && (!holder_single_q || holder_line_q != 1'(l)));
  end

  // First beats at the ports that may enter the merged stream
  logic [Lines-1:0] port_start;

  for (genvar l = 0; l < Lines; l++) begin : g_port_start
    assign port_start[l] = line_beat[l].valid && line_beat[l].first && acfg_i.enable[l] &&
        (!dual[l] || space_ok[l] || line_beat[l].last);
  end

  // Decide who holds the merged stream in this cycle
  logic free;
  logic holder_preempted;
  logic preemptable;
  logic both_start;
  logic abort;

  // A play dropped in the cycle of its first beat leaves the stream free
  assign abort = holder_q && holder_play_q && play_abort[holder_line_q];
  assign free = !holder_q || abort;
  // A play of a frame that was preempted before runs on, and the leading line waits behind it.
  // Such a play starts only after its number was checked, so its twin was not accepted then.
  assign holder_preempted = holder_play_q && play_preempted[holder_line_q];
  assign preemptable = holder_q && !holder_single_q && !holder_judged_q && !holder_preempted &&
      !abort;
  // Both lines can pass only when neither has a frame waiting ahead of its first beat. A one-beat
  // frame never preempts.
  assign both_start = &(port_start & ~waiting);

  for (genvar l = 0; l < Lines; l++) begin : g_take
    logic leading;
    logic pass;

    assign leading = lead_q == 1'(l);
    assign pass = port_start[l] && !waiting[l] && free && (!both_start || leading);
    assign preempt[l] = dual[l] && port_start[l] && !line_beat[l].last && !waiting[l] && leading &&
        preemptable && holder_line_q != 1'(l);
    assign take[l] = dual[l] ? pass || preempt[l] : port_start[l];
  end

  // Start a waiting frame when the stream is free, two edges after its last holder. The line
  // that leads goes first, so that a copy of the other line never crosses the stream ahead of its
  // twin on the leading line.
  logic play_go;
  logic play_line;

  assign play_go   = free && !(|take) && (|wait_valid);
  assign play_line = wait_valid[lead_q] ? lead_q : !lead_q;

  for (genvar l = 0; l < Lines; l++) begin : g_play_start
    assign play_start[l] = play_go && play_line == 1'(l);
  end

  // Select the merged beat
  logic continuing;
  logic merged_line;
  logic merged_play;
  logic selected;
  logic merged_valid;

  assign continuing = holder_q && !(|preempt) && !abort;
  assign selected = continuing || (|take);
  assign merged_line = |take ? take[LineB] : (continuing ? holder_line_q : source_line_q);
  assign merged_play = |take ? 1'b0 : (continuing ? holder_play_q : source_play_q);
  assign merged_valid = selected &&
      (merged_play ? play_beat[merged_line].valid : line_beat[merged_line].valid);

  beat_t     merged_beat;
  beat_end_t merged_end;

  assign merged_beat = merged_play ? play_beat[merged_line] : line_beat[merged_line];
  assign merged_end  = merged_play ? play_end[merged_line] : line_end[merged_line];

  // Payload end position of each line's beat when a cut ends it. The payload end arrives late in
  // the cycle from kw_ingress, so its position is chosen ahead of the line select and the cut.
  logic [Lines-1:0][4:0] line_cut_position;
  logic [Lines-1:0][4:0] play_cut_position;
  logic [      4:0]      merged_cut_position;

  for (genvar l = 0; l < Lines; l++) begin : g_cut_position
    assign line_cut_position[l] = line_end[l].finish ? line_end[l].finish_position : 5'(BeatBytes);
    assign play_cut_position[l] = play_end[l].finish ? play_end[l].finish_position : 5'(BeatBytes);
  end

  assign merged_cut_position = merged_play ? play_cut_position[merged_line] :
      line_cut_position[merged_line];

  // Sequence beat of the frame in the merged stream and its verdict
  logic                   judge;
  logic                   judge_early;
  logic [NumberWidth-1:0] judge_number;
  logic                   verdict_new;
  logic                   verdict_duplicate;
  logic                   verdict_stale;
  logic                   verdict_early_bad;

  assign judge = continuing && merged_valid && !holder_single_q &&
      (holder_play_q ? play_sequence[holder_line_q] && play_beat[holder_line_q].verdict :
                       port_sequence[holder_line_q]);
  assign judge_early = holder_play_q || port_early[holder_line_q];
  assign judge_number = holder_play_q ? play_number[holder_line_q] : port_number[holder_line_q];
  assign judged_bad = verdict_duplicate || verdict_stale;

  for (genvar l = 0; l < Lines; l++) begin : g_judged
    assign judged[l] = judge && holder_line_q == 1'(l);
  end

  // Newer-than-newest test of each line's sequence beat, a cycle after it
  logic [       Lines-1:0]                   probe_q;
  logic [       Lines-1:0][ChannelWidth-1:0] probe_channel_q;
  logic [       Lines-1:0][ NumberWidth-1:0] probe_number_q;
  logic [       Lines-1:0]                   newer;
  logic                                      clear;
  logic [ChannelWidth-1:0]                   judged_channel_q;
  logic [ NumberWidth-1:0]                   judged_number_q;
  logic [ CFG.filters-1:0]                   seeded;
  logic [ CFG.filters-1:0][ NumberWidth-1:0] newest;
  logic                                      lost;
  logic [ChannelWidth-1:0]                   lost_channel;
  logic [ NumberWidth-1:0]                   lost_count;

  logic [      Checks-1:0]                   check_duplicate;
  logic [      Checks-1:0]                   check_stale;

  kw_arbiter_window #(
      .CFG   (CFG),
      .Checks(Checks)
  ) u_window (
      .clk                (clk),
      .rst_n              (rst_n),
      .number_i           (judge_number),
      .judge_i            (judge),
      .judge_early_i      (judge_early),
      .judge_channel_i    (merged_beat.channel),
      .verdict_new_o      (verdict_new),
      .verdict_duplicate_o(verdict_duplicate),
      .verdict_stale_o    (verdict_stale),
      .verdict_early_bad_o(verdict_early_bad),
      .clear_i            (clear),
      .clear_channel_i    (judged_channel_q),
      .clear_number_i     (judged_number_q),
      .resync_i           (acfg_i.resync),
      .unseed_all_i       (both_enabled && !both_enabled_q),
      .probe_i            (probe_q),
      .probe_channel_i    (probe_channel_q),
      .probe_number_i     (probe_number_q),
      .newer_o            (newer),
      .check_i            (received_check),
      .check_channel_i    (received_channel),
      .check_number_i     (received_number),
      .check_duplicate_o  (check_duplicate),
      .check_stale_o      (check_stale),
      .newest_o           (newest),
      .seeded_o           (seeded),
      .lost_o             (lost),
      .lost_channel_o     (lost_channel),
      .lost_count_o       (lost_count)
  );

  // Drop a waiting copy whose number is already received, unless the copy judged new with that
  // number still holds the stream. The drop only reads the window.
  for (genvar l = 0; l < Lines; l++) begin : g_received_line
    for (genvar k = 0; k < Frames; k++) begin : g_received_entry
      localparam int unsigned Check = l * Frames + k;

      logic blocked;

      assign blocked = holder_q && holder_judged_q &&
          judged_channel_q == received_channel[l][k] && judged_number_q == received_number[l][k];
      assign received_drop[l][k] = (check_duplicate[Check] || check_stale[Check]) && !blocked;
      assign received_stale[l][k] = check_stale[Check] && !blocked;
    end
  end

  // Cut a two-line frame after its 96th merged beat, which then ends it like a last beat
  logic merged_limit;
  logic cut;

  assign merged_limit = merged_play ? play_cut[merged_line] : port_limit[merged_line];
  assign cut = merged_valid && continuing && !holder_single_q && !merged_beat.last && merged_limit;

  // Update the holder
  logic merged_end_beat;

  assign merged_end_beat = merged_valid && (merged_beat.last || cut);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_q        <= 1'b0;
      holder_line_q   <= 1'(LineA);
      holder_play_q   <= 1'b0;
      holder_single_q <= 1'b0;
      holder_judged_q <= 1'b0;
      holder_merged_q <= 1'b0;
      source_line_q   <= 1'(LineA);
      source_play_q   <= 1'b0;
    end else begin
      source_line_q <= merged_line;
      source_play_q <= merged_play;
      if (|take) begin
        holder_q        <= !(line_beat[merged_line].last);
        holder_line_q   <= take[LineB];
        holder_play_q   <= 1'b0;
        holder_single_q <= !dual[take[LineB]];
        holder_judged_q <= 1'b0;
        holder_merged_q <= 1'b1;
      end else if (play_go) begin
        holder_q        <= 1'b1;
        holder_line_q   <= play_line;
        holder_play_q   <= 1'b1;
        holder_single_q <= 1'b0;
        holder_judged_q <= 1'b0;
        holder_merged_q <= 1'b0;
      end else if (holder_q) begin
        if (merged_end_beat || judged_bad || play_drop[holder_line_q] || abort) holder_q <= 1'b0;
        if (verdict_new) holder_judged_q <= 1'b1;
        if (merged_valid) holder_merged_q <= 1'b1;
      end
    end
  end

  // Keep the lead, the mode and the frame's standing
  logic [Lines-1:0]                   last_valid_q;
  logic [Lines-1:0][ChannelWidth-1:0] last_channel_q;
  logic [Lines-1:0][ NumberWidth-1:0] last_number_q;
  logic [Lines-1:0]                   numbered_q;
  logic [Lines-1:0]                   newer_q;
  logic [Lines-1:0]                   lead_claim;
  logic [Lines-1:0]                   last_ended_q;
  logic [Lines-1:0]                   last_good_q;
  logic [Lines-1:0]                   last_ended;
  logic [Lines-1:0]                   last_good;
  logic [Lines-1:0]                   errored_valid_q;
  logic [Lines-1:0][ChannelWidth-1:0] errored_channel_q;
  logic [Lines-1:0][ NumberWidth-1:0] errored_number_q;
  logic [Lines-1:0]                   held_twin;

  for (genvar l = 0; l < Lines; l++) begin : g_lead
    localparam int unsigned Other = 1 - l;

    logic numbered;
    logic newer_number;
    logic twin;

    assign numbered = numbered_q[l] || probe_q[l];
    assign newer_number = probe_q[l] ? newer[l] : newer_q[l];
    // Compare with the other line's latest sequence beat, the one in this cycle if there is one
    assign twin = port_sequence[Other] ?
        line_beat[Other].channel == probe_channel_q[l] && port_number[Other] == probe_number_q[l] :
        last_valid_q[Other] && last_channel_q[Other] == probe_channel_q[l] &&
        last_number_q[Other] == probe_number_q[l];
    assign lead_claim[l] = port_end[l] && port_end_good[l] && numbered && newer_number && !twin;

    // Outcome at the port of the frame of the latest sequence beat
    assign last_ended[l] = last_ended_q[l] || (port_end[l] && numbered);
    assign last_good[l] = last_ended_q[l] ? last_good_q[l] : port_end_good[l];

    // Latest errored copy of this line, and whether the other line's buffer holds its twin
    logic                    errored_now;
    logic                    errored_valid;
    logic [ChannelWidth-1:0] errored_channel;
    logic [ NumberWidth-1:0] errored_number;
    logic [      Frames-1:0] twin_match;

    assign errored_now = port_end[l] && numbered && !port_end_good[l];
    assign errored_valid = errored_now || errored_valid_q[l];
    assign errored_channel = errored_now ? last_channel_q[l] : errored_channel_q[l];
    assign errored_number = errored_now ? last_number_q[l] : errored_number_q[l];

    for (genvar k = 0; k < Frames; k++) begin : g_twin
      assign twin_match[k] = held_open[Other][k] &&
          received_channel[Other][k] == errored_channel &&
          received_number[Other][k] == errored_number;
    end

    assign held_twin[l] = errored_valid && |twin_match;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        errored_valid_q[l]   <= 1'b0;
        errored_channel_q[l] <= '0;
        errored_number_q[l]  <= '0;
      end else if (errored_now) begin
        errored_valid_q[l]   <= 1'b1;
        errored_channel_q[l] <= last_channel_q[l];
        errored_number_q[l]  <= last_number_q[l];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        probe_q[l]         <= 1'b0;
        probe_channel_q[l] <= '0;
        probe_number_q[l]  <= '0;
        last_valid_q[l]    <= 1'b0;
        last_channel_q[l]  <= '0;
        last_number_q[l]   <= '0;
        numbered_q[l]      <= 1'b0;
        newer_q[l]         <= 1'b0;
        last_ended_q[l]    <= 1'b0;
        last_good_q[l]     <= 1'b0;
      end else begin
        probe_q[l] <= port_sequence[l];
        if (port_sequence[l]) begin
          last_ended_q[l] <= 1'b0;
        end else if (port_end[l] && numbered) begin
          last_ended_q[l] <= 1'b1;
          last_good_q[l]  <= port_end_good[l];
        end
        if (port_sequence[l]) begin
          probe_channel_q[l] <= line_beat[l].channel;
          probe_number_q[l]  <= port_number[l];
          last_valid_q[l]    <= 1'b1;
          last_channel_q[l]  <= line_beat[l].channel;
          last_number_q[l]   <= port_number[l];
        end
        if (line_beat[l].valid && line_beat[l].first) begin
          numbered_q[l] <= 1'b0;
          newer_q[l]    <= 1'b0;
        end else if (probe_q[l]) begin
          numbered_q[l] <= 1'b1;
          newer_q[l]    <= newer[l];
        end
      end
    end
  end

  // Hand the lead over when both lines' latest copies carry one number, and the leading line's
  // ended with an FCS error while the other line's ended good. Never hand it to a line whose
  // errored copy has a twin held on the other line, and take it from such a line.
  logic             same_copy;
  logic             errored_lead;
  logic             lead_errored;
  logic [Lines-1:0] claim;
  logic             twin_lead;

  assign same_copy = &last_valid_q && last_channel_q[LineA] == last_channel_q[LineB] &&
      last_number_q[LineA] == last_number_q[LineB];
  assign lead_errored = last_ended[lead_q] && !last_good[lead_q];
  assign errored_lead = same_copy && lead_errored && last_ended[!lead_q] && last_good[!lead_q] &&
      !held_twin[!lead_q];
  assign claim = lead_claim & ~held_twin;
  assign twin_lead = held_twin[lead_q] && !held_twin[!lead_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q         <= 1'(LineA);
      both_enabled_q <= 1'b0;
      frame_ok_q     <= 1'b1;
    end else begin
      if (claim == 2'b01) lead_q <= 1'(LineA);
      else if (claim == 2'b10) lead_q <= 1'(LineB);
      else if (errored_lead || twin_lead) lead_q <= !lead_q;
      both_enabled_q <= both_enabled;
      if (merged_valid && merged_beat.first) frame_ok_q <= 1'b1;
      if (judged_bad) frame_ok_q <= 1'b0;
    end
  end

  // Merged tag, stepped with every first beat as kw_ingress steps its own
  logic [TagWidth-1:0] tag_q;
  logic [TagWidth-1:0] frame_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q       <= '1;
      frame_tag_q <= '0;
    end else if (merged_valid && merged_beat.first) begin
      tag_q       <= tag_q + 1'b1;
      frame_tag_q <= tag_q + 1'b1;
    end
  end

  // Merged beat. Away from a valid later beat of a frame, the verdict is the one of the last
  // merged beat's line, as kw_msgsplit reads it for a rejection in the cycle before.
  logic verdict_later_beat;
  logic verdict_ok;
  logic line_verdict;

  assign verdict_later_beat = merged_valid && !merged_beat.first;
  assign verdict_ok = verdict_later_beat ? frame_ok_q && !verdict_early_bad : frame_ok_q;
  assign line_verdict = verdict_later_beat ? merged_beat.verdict :
      (source_play_q ? play_beat[source_line_q].verdict : line_beat[source_line_q].verdict);

  // Track the payload of the merged frame, so that a cut inside it ends the payload too
  logic payload_open_q;
  logic payload_open;

  assign payload_open = merged_beat.start || (payload_open_q && !merged_beat.first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) payload_open_q <= 1'b0;
    else if (merged_valid) payload_open_q <= payload_open && !merged_end.finish && !merged_end_beat;
  end

  always_comb begin
    beat_o            = merged_beat;
    beat_o.valid      = merged_valid;
    beat_o.last       = merged_beat.last || cut;
    beat_o.start      = merged_valid && merged_beat.start;
    beat_o.verdict    = line_verdict && verdict_ok;
    beat_o.tag        = tag_q;
    beat_end_o        = merged_end;
    beat_end_o.finish = merged_valid && (merged_end.finish || (cut && payload_open));
    if (cut) beat_end_o.finish_position = merged_cut_position;
  end

  assign gcfg_o = source_play_q ? play_gcfg[source_line_q] : line_gcfg[source_line_q];

  // Frame status. A frame taken under the single-line rules shows its kw_ingress status; under
  // the two-line rules only a frame judged new shows, from its verdict edge to its end.
  logic                        single_pass_q;
  logic                        judged_pass_q;
  logic                        pass_line_q;
  logic                        dual_start_q;
  logic                        play_finish_q;
  logic                        play_fcs_q;
  logic                        cut_finish_q;
  logic                        live_timestamp_q;
  logic                        timestamp_line_q;
  logic   [TimestampWidth-1:0] timestamp_q;
  logic                        judged_frame;
  frame_t                      pass_frame;

  assign judged_frame = holder_judged_q || verdict_new;
  assign pass_frame   = line_frame[pass_line_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_pass_q    <= 1'b0;
      judged_pass_q    <= 1'b0;
      pass_line_q      <= 1'(LineA);
      dual_start_q     <= 1'b0;
      play_finish_q    <= 1'b0;
      play_fcs_q       <= 1'b0;
      cut_finish_q     <= 1'b0;
      live_timestamp_q <= 1'b0;
      timestamp_line_q <= 1'(LineA);
      timestamp_q      <= '0;
    end else begin
      single_pass_q <= merged_valid && !merged_play && (|take ? !dual[merged_line] : holder_single_q);
      judged_pass_q <= merged_valid && !merged_play && !(|take) && !holder_single_q && judged_frame;
      pass_line_q <= merged_line;
      dual_start_q <= verdict_new;
      play_finish_q <= merged_valid && merged_play && merged_end_beat && judged_frame;
      play_fcs_q <= play_errored[merged_line] || play_cut[merged_line];
      cut_finish_q <= cut && !merged_play && judged_frame;
      if (|take && !dual[merged_line]) begin
        live_timestamp_q <= 1'b1;
        timestamp_line_q <= merged_line;
      end else if (verdict_new) begin
        live_timestamp_q <= 1'b0;
        timestamp_q <= holder_play_q ? play_timestamp[holder_line_q] :
            line_frame[holder_line_q].timestamp;
      end
    end
  end

  logic pass_finish;

  assign pass_finish = (single_pass_q || judged_pass_q) && pass_frame.finish;

  always_comb begin
    frame_o = pass_frame;
    frame_o.start = (single_pass_q && pass_frame.start) || dual_start_q;
    frame_o.finish = pass_finish || play_finish_q || cut_finish_q;
    frame_o.fcs_error = (pass_finish && pass_frame.fcs_error) || (play_finish_q && play_fcs_q) ||
        cut_finish_q;
    frame_o.tag = frame_tag_q;
    frame_o.timestamp = live_timestamp_q ? line_frame[timestamp_line_q].timestamp : timestamp_q;
  end

  // Clear the mark of an accepted copy that ends with an FCS error
  assign clear = frame_o.finish && frame_o.fcs_error && !single_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judged_channel_q <= '0;
      judged_number_q  <= '0;
    end else if (judge) begin
      judged_channel_q <= merged_beat.channel;
      judged_number_q  <= judge_number;
    end
  end

  // Longest wait of a played frame judged new, at its sequence beat
  logic [StampWidth-1:0] longest_wait_q;
  logic [StampWidth-1:0] wait_cycles;

  assign wait_cycles = stamp_q - play_sequence_stamp[holder_line_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      longest_wait_q <= '0;
    end else if (acfg_i.wait_clear) begin
      longest_wait_q <= '0;
    end else if (verdict_new && holder_play_q && wait_cycles > longest_wait_q) begin
      longest_wait_q <= wait_cycles;
    end
  end

  // Count the verdicts and the drops of received copies of each line in their cycle
  logic [Lines-1:0][DropWidth-1:0] drop_count;
  logic [Lines-1:0][DropWidth-1:0] stale_count;
  logic [Lines-1:0][DropWidth-1:0] duplicate_events;
  logic [Lines-1:0][DropWidth-1:0] stale_events;

  for (genvar l = 0; l < Lines; l++) begin : g_drop_count
    kw_count_ones #(
        .WIDTH      (Frames),
        .COUNT_WIDTH(DropWidth)
    ) u_drops (
        .bits_i (received_drop[l]),
        .count_o(drop_count[l])
    );

    kw_count_ones #(
        .WIDTH      (Frames),
        .COUNT_WIDTH(DropWidth)
    ) u_stales (
        .bits_i (received_stale[l]),
        .count_o(stale_count[l])
    );

    assign duplicate_events[l] = drop_count[l] - stale_count[l] +
        DropWidth'(judged[l] && verdict_duplicate);
    assign stale_events[l] = stale_count[l] + DropWidth'(judged[l] && verdict_stale);
  end

  // Status and counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_o <= '0;
      count_o  <= '0;
    end else begin
      status_o.down          <= down;
      status_o.lead          <= lead_q;
      status_o.seeded        <= seeded;
      status_o.newest        <= newest;
      status_o.longest_wait  <= longest_wait_q;
      status_o.ingress_taken <= ingress_taken;
      for (int l = 0; l < Lines; l++) begin
        count_o.accepted[l]  <= judged[l] && verdict_new;
        count_o.duplicate[l] <= duplicate_events[l];
        count_o.stale[l]     <= stale_events[l];
        count_o.overflow[l]  <= overflow[l];
        count_o.cut[l]       <= |preempt && holder_line_q == 1'(l) && holder_merged_q;
        count_o.delayed[l]   <= judged[l] && verdict_new && holder_play_q;
        count_o.down[l]      <= down_event[l];
      end
      count_o.lost         <= lost;
      count_o.lost_channel <= lost_channel;
      count_o.lost_count   <= lost_count;
    end
  end

  // Assertions
  logic frame_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_open_q <= 1'b0;
    else if (frame_o.start || frame_o.finish) frame_open_q <= !frame_o.finish;
  end

  property p_one_frame_in_status;
    @(posedge clk) disable iff (!rst_n)
      !(frame_o.start && frame_open_q) && !(frame_o.finish && !frame_o.start && !frame_open_q);
  endproperty
  a_one_frame_in_status :
  assert property (p_one_frame_in_status);

  property p_one_taker;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        take
    ) && !(|take && play_go);
  endproperty
  a_one_taker :
  assert property (p_one_taker);

  // The merged stream takes the beat of one frame per cycle: a new frame only when the holder
  // stops, and never past a waiting frame of its own line
  property p_one_frame_per_cycle;
    @(posedge clk) disable iff (!rst_n) |take |-> !continuing && !play_go;
  endproperty
  a_one_frame_per_cycle :
  assert property (p_one_frame_per_cycle);

  property p_line_order;
    @(posedge clk) disable iff (!rst_n) (take & dual & waiting) == '0;
  endproperty
  a_line_order :
  assert property (p_line_order);

  property p_play_when_free;
    @(posedge clk) disable iff (!rst_n) play_go |=> holder_q && holder_play_q;
  endproperty
  a_play_when_free :
  assert property (p_play_when_free);

  property p_pass_through_from_port;
    @(posedge clk) disable iff (!rst_n)
      merged_valid && !merged_play |-> line_beat[merged_line].valid;
  endproperty
  a_pass_through_from_port :
  assert property (p_pass_through_from_port);

  property p_first_starts_frame;
    @(posedge clk) disable iff (!rst_n) |take |-> merged_valid && merged_beat.first;
  endproperty
  a_first_starts_frame :
  assert property (p_first_starts_frame);

  property p_one_verdict;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {verdict_new, verdict_duplicate, verdict_stale}
    ) && judge == (verdict_new || verdict_duplicate || verdict_stale);
  endproperty
  a_one_verdict :
  assert property (p_one_verdict);

  property p_judge_holder_once;
    @(posedge clk) disable iff (!rst_n) judge |-> !holder_judged_q;
  endproperty
  a_judge_holder_once :
  assert property (p_judge_holder_once);

  property p_judged_not_preempted;
    @(posedge clk) disable iff (!rst_n) holder_judged_q || holder_single_q |-> !(|preempt);
  endproperty
  a_judged_not_preempted :
  assert property (p_judged_not_preempted);

  property p_preempted_once;
    @(posedge clk) disable iff (!rst_n) |preempt |-> !holder_preempted;
  endproperty
  a_preempted_once :
  assert property (p_preempted_once);

  property p_single_line_pass_through;
    @(posedge clk) disable iff (!rst_n)
      !(&dual) |-> !(|waiting) && !(holder_q && (holder_play_q || !holder_single_q));
  endproperty
  a_single_line_pass_through :
  assert property (p_single_line_pass_through);

  // A line holds at most Frames copies, the holder among them
  property p_drops_bounded;
    @(posedge clk) disable iff (!rst_n)
      32'(duplicate_events[LineA]) + 32'(stale_events[LineA]) <= Frames &&
      32'(duplicate_events[LineB]) + 32'(stale_events[LineB]) <= Frames;
  endproperty
  a_drops_bounded :
  assert property (p_drops_bounded);

  property p_errored_lead_agrees;
    @(posedge clk) disable iff (!rst_n)
      errored_lead && lead_claim != '0 |-> lead_claim == (2'b01 << !lead_q);
  endproperty
  a_errored_lead_agrees :
  assert property (p_errored_lead_agrees);

  // Held twin against the line that does not lead
  logic other_twin;

  assign other_twin = held_twin[!lead_q];

  property p_lead_avoids_twin;
    @(posedge clk) disable iff (!rst_n) lead_q != $past(
        lead_q
    ) |-> !$past(
        other_twin
    );
  endproperty
  a_lead_avoids_twin :
  assert property (p_lead_avoids_twin);

  property p_single_line_free;
    @(posedge clk) disable iff (!rst_n) |(take & ~dual) |-> !holder_q && !(|waiting);
  endproperty
  a_single_line_free :
  assert property (p_single_line_free);

endmodule
