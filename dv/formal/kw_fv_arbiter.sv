// Line arbiter proof harness

module kw_fv_arbiter
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG_FORMAL
) (
    clk,
    rst_n,
    gcfg_a,
    beat_a,
    beat_end_a,
    frame_a,
    gcfg_b,
    beat_b,
    beat_end_b,
    frame_b,
    acfg
);

  `include "kw_types.svh"

  localparam int unsigned NumberWidth = 32;
  localparam int unsigned Window = CFG.sequence_window;

  typedef logic signed [NumberWidth-1:0] distance_t;

  input logic clk;
  input logic rst_n;

  // Both lines as their kw_ingress presents them
  input gcfg_t gcfg_a;
  input beat_t beat_a;
  input beat_end_t beat_end_a;
  input frame_t frame_a;
  input gcfg_t gcfg_b;
  input beat_t beat_b;
  input beat_end_t beat_end_b;
  input frame_t frame_b;

  // Settings from kw_csr, free at every edge
  input acfg_t acfg;

  kw_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  gcfg_t        merged_gcfg;
  beat_t        merged_beat;
  beat_end_t    merged_end;
  frame_t       merged_frame;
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
      .gcfg_a_i    (gcfg_a),
      .beat_a_i    (beat_a),
      .beat_end_a_i(beat_end_a),
      .frame_a_i   (frame_a),
      .gcfg_b_i    (gcfg_b),
      .beat_b_i    (beat_b),
      .beat_end_b_i(beat_end_b),
      .frame_b_i   (frame_b),
      .acfg_i      (acfg),
      .gcfg_o      (merged_gcfg),
      .beat_o      (merged_beat),
      .beat_end_o  (merged_end),
      .frame_o     (merged_frame),
      .status_o    (status),
      .count_o     (count)
  );

  // Line inputs by index
  beat_t     [Lines-1:0] line_beat;
  beat_end_t [Lines-1:0] line_end;
  frame_t    [Lines-1:0] line_frame;

  assign line_beat  = {beat_b, beat_a};
  assign line_end   = {beat_end_b, beat_end_a};
  assign line_frame = {frame_b, frame_a};

  // Restrict each line to what kw_ingress can present. Every assumption below is a property of
  // kw_ingress: its first beat flag, payload start, verdict, channel, payload end and frame status.
  for (genvar l = 0; l < Lines; l++) begin : g_line
    beat_t                            beat;
    beat_end_t                        beat_end;
    frame_t                           frame;
    logic                             in_frame_q;
    logic      [                 1:0] beats_q;
    logic                             started_q;
    logic                             settled_q;
    logic                             finished_q;
    logic                             verdict_q;
    logic      [FilterIndexWidth-1:0] channel_q;
    logic                             first_q;
    logic                             last_q;

    assign beat = line_beat[l];
    assign beat_end = line_end[l];
    assign frame = line_frame[l];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_frame_q <= 1'b0;
        beats_q    <= '0;
        started_q  <= 1'b0;
        settled_q  <= 1'b0;
        finished_q <= 1'b0;
        verdict_q  <= 1'b0;
        channel_q  <= '0;
        first_q    <= 1'b0;
        last_q     <= 1'b0;
      end else begin
        first_q <= beat.valid && beat.first;
        last_q  <= beat.valid && beat.last;
        if (beat.valid) begin
          in_frame_q <= !beat.last;
          if (beat.first) begin
            beats_q    <= 2'd1;
            started_q  <= beat.start;
            settled_q  <= 1'b0;
            finished_q <= beat_end.finish;
          end else begin
            beats_q    <= beats_q == 2'd2 ? beats_q : beats_q + 1'b1;
            started_q  <= started_q || beat.start;
            settled_q  <= settled_q || started_q;
            finished_q <= finished_q || beat_end.finish;
          end
          if (started_q && !settled_q) begin
            verdict_q <= beat.verdict;
            channel_q <= beat.channel;
          end
        end
      end
    end

    // The first beat flag is high exactly outside a frame, as first_q in kw_ingress
    kw_fv_assume assume_first (
        .clk   (clk),
        .enable(rst_n),
        .holds (beat.first == !in_frame_q)
    );

    // The payload starts once per frame, in a valid beat, at beat 2 or later (byte 42 at least)
    kw_fv_assume assume_start (
        .clk   (clk),
        .enable(rst_n),
        .holds (!beat.start || (beat.valid && in_frame_q && beats_q == 2'd2 && !started_q))
    );

    // The verdict and channel are final from the beat after the payload start to the last beat
    kw_fv_assume assume_verdict (
        .clk(clk),
        .enable(rst_n),
        .holds (!(beat.valid && settled_q) || (beat.verdict == verdict_q &&
                                                beat.channel == channel_q))
    );

    // The channel is a filter entry
    kw_fv_assume assume_channel (
        .clk   (clk),
        .enable(rst_n),
        .holds (32'(beat.channel) < CFG.filters)
    );

    // The payload ends once, from its start beat on, and at the last beat at the latest
    logic live;

    assign live = beat.start || (started_q && !finished_q && !beat.first);

    kw_fv_assume assume_finish (
        .clk   (clk),
        .enable(rst_n),
        .holds (beat_end.finish ? beat.valid && live : !(beat.valid && beat.last && live))
    );

    // Frame status follows the first and last beats by one cycle, with the FCS flag on its finish
    kw_fv_assume assume_frame_status (
        .clk(clk),
        .enable(rst_n),
        .holds (frame.start == first_q && frame.finish == last_q &&
                (!frame.fcs_error || frame.finish))
    );
  end

  // Follow the merged beats and the merged frame status
  logic                merged_last_q;
  logic                beats_open_q;
  logic                merged_seen_q;
  logic [TagWidth-1:0] merged_tag_q;
  logic                status_open_q;
  logic                status_done_q;
  logic [TagWidth-1:0] status_tag_q;
  logic                merged_first;

  assign merged_first = merged_beat.valid && merged_beat.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merged_last_q <= 1'b0;
      beats_open_q  <= 1'b0;
      merged_seen_q <= 1'b0;
      merged_tag_q  <= '1;
      status_open_q <= 1'b0;
      status_done_q <= 1'b0;
      status_tag_q  <= '0;
    end else begin
      merged_last_q <= merged_beat.valid;
      if (merged_beat.valid) beats_open_q <= !merged_beat.last;
      if (merged_first) begin
        merged_seen_q <= 1'b1;
        merged_tag_q  <= merged_tag_q + 1'b1;
      end
      if (merged_frame.start || merged_frame.finish) status_open_q <= !merged_frame.finish;
      if (merged_frame.start) status_tag_q <= merged_frame.tag;
      if (merged_first) status_done_q <= 1'b0;
      else if (merged_frame.finish) status_done_q <= 1'b1;
    end
  end

  // The merged tag steps with every merged first beat, and the frame tag follows it
  logic tag_counts;

  assign tag_counts = u_arbiter.tag_q == merged_tag_q && (merged_seen_q || merged_tag_q == '1) &&
      u_arbiter.frame_tag_q == (merged_seen_q ? merged_tag_q : merged_tag_q + 1'b1);

  kw_fv_assert merged_tag_steps (
      .clk   (clk),
      .enable(rst_n),
      .holds (tag_counts)
  );

  // A merged beat after the first one continues an open merged frame
  logic beat_in_frame;

  assign beat_in_frame = !merged_beat.valid || merged_beat.first || beats_open_q;

  kw_fv_assert merged_beat_in_frame (
      .clk   (clk),
      .enable(rst_n),
      .holds (beat_in_frame)
  );

  // One start and then one finish per merged frame, never two frames in one cycle
  logic status_in_order;
  logic status_once;

  assign status_in_order = !(merged_frame.start && status_open_q) &&
      !(merged_frame.finish && !merged_frame.start && !status_open_q);
  assign status_once = !merged_frame.start || !status_done_q;

  kw_fv_assert merged_status_in_order (
      .clk   (clk),
      .enable(rst_n),
      .holds (status_in_order)
  );

  kw_fv_assert merged_status_once (
      .clk   (clk),
      .enable(rst_n),
      .holds (status_once)
  );

  // The status names the latest merged frame, and its finish keeps the tag of its start
  logic status_of_latest;
  logic status_tag_kept;
  logic finish_after_beat;

  assign status_of_latest = !(merged_frame.start || merged_frame.finish) ||
      (merged_seen_q && merged_frame.tag == merged_tag_q);
  assign status_tag_kept = !merged_frame.finish || merged_frame.start ||
      merged_frame.tag == status_tag_q;
  assign finish_after_beat = !merged_frame.finish || merged_last_q;

  kw_fv_assert merged_status_of_latest (
      .clk   (clk),
      .enable(rst_n),
      .holds (status_of_latest)
  );

  kw_fv_assert merged_status_tag_kept (
      .clk   (clk),
      .enable(rst_n),
      .holds (status_tag_kept)
  );

  kw_fv_assert merged_finish_after_beat (
      .clk   (clk),
      .enable(rst_n),
      .holds (finish_after_beat)
  );

  // Choose one number and one channel, fixed from the first step
  logic [     NumberWidth-1:0] chosen_number_q;
  logic [FilterIndexWidth-1:0] chosen_channel_q;

  always_ff @(posedge clk) begin
    chosen_number_q  <= chosen_number_q;
    chosen_channel_q <= chosen_channel_q;
  end

  kw_fv_assume assume_chosen_channel (
      .clk   (clk),
      .enable(1'b1),
      .holds (32'(chosen_channel_q) < CFG.filters)
  );

  // Verdicts in the merged stream
  logic                        judge_new;
  logic [     NumberWidth-1:0] judge_number;
  logic [FilterIndexWidth-1:0] judge_channel;
  logic                        chosen_judged;
  logic                        unseed;

  assign judge_new = u_arbiter.judge && u_arbiter.verdict_new;
  assign judge_number = u_arbiter.judge_number;
  assign judge_channel = u_arbiter.merged_beat.channel;
  assign chosen_judged = judge_new && judge_number == chosen_number_q &&
      judge_channel == chosen_channel_q;
  assign unseed = u_arbiter.u_window.resync_i[chosen_channel_q] || u_arbiter.u_window.unseed_all_i;

  // Keep the newest number of the chosen channel as the verdicts leave it
  logic                   seeded_q;
  logic [NumberWidth-1:0] newest_q;
  logic                   in_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeded_q <= 1'b0;
      newest_q <= '0;
    end else if (unseed) begin
      seeded_q <= 1'b0;
    end else if (judge_new && judge_channel == chosen_channel_q &&
                 (!seeded_q || distance_t'(judge_number - newest_q) > 0)) begin
      seeded_q <= 1'b1;
      newest_q <= judge_number;
    end
  end

  assign in_window = seeded_q && distance_t'(chosen_number_q - newest_q) <= 0 &&
      distance_t'(chosen_number_q - newest_q) > -distance_t'(Window);

  // The window shows that newest number once no verdict is on its way to it
  logic newest_shown;

  assign newest_shown = !seeded_q || u_arbiter.u_window.verdict_q ||
      (u_arbiter.u_window.seeded_q[chosen_channel_q] &&
       u_arbiter.u_window.newest_q[chosen_channel_q] == newest_q);

  kw_fv_assert newest_follows_verdicts (
      .clk   (clk),
      .enable(rst_n),
      .holds (newest_shown)
  );

  // Follow the copy judged new until its merged frame finishes
  logic accepted_open_q;
  logic accepted_chosen_q;
  logic chosen_cleared;

  assign chosen_cleared = merged_frame.finish && merged_frame.fcs_error && accepted_open_q &&
      accepted_chosen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_open_q   <= 1'b0;
      accepted_chosen_q <= 1'b0;
    end else if (judge_new) begin
      accepted_open_q   <= 1'b1;
      accepted_chosen_q <= chosen_judged;
    end else if (merged_frame.finish) begin
      accepted_open_q <= 1'b0;
    end
  end

  // The chosen number is held from its verdict new until its mark is cleared by an FCS error,
  // its channel is unseeded, or it leaves the window (older than the window, or newer after a
  // jump of half the number space)
  logic held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else if (unseed) held_q <= 1'b0;
    else if (chosen_judged) held_q <= 1'b1;
    else if (!in_window || chosen_cleared) held_q <= 1'b0;
  end

  kw_fv_assert new_at_most_once (
      .clk   (clk),
      .enable(rst_n),
      .holds (!chosen_judged || !held_q)
  );

  // Reach a new verdict, a duplicate, a preemption and a play
  logic judge_duplicate;
  logic preempt;
  logic play;

  assign judge_duplicate = u_arbiter.judge && u_arbiter.verdict_duplicate;
  assign preempt = |u_arbiter.preempt;
  assign play = merged_beat.valid && u_arbiter.merged_play;

  kw_fv_cover reach_new (
      .clk   (clk),
      .enable(rst_n),
      .holds (judge_new)
  );

  kw_fv_cover reach_duplicate (
      .clk   (clk),
      .enable(rst_n),
      .holds (judge_duplicate)
  );

  kw_fv_cover reach_preemption (
      .clk   (clk),
      .enable(rst_n),
      .holds (preempt)
  );

  kw_fv_cover reach_play (
      .clk   (clk),
      .enable(rst_n),
      .holds (play)
  );

endmodule
