// Line arbiter properties

module kw_props_arbiter
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG
) (
    clk,
    rst_n,
    merged_beat,
    merged_frame,
    judge,
    verdict_new,
    verdict_pending,
    judge_number,
    judge_channel,
    resync,
    unseed_all,
    seeded,
    newest
);

  `include "kw_types.svh"

  // Each property reads only a few fields of the merged beat and frame status.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned NumberWidth = 32;
  localparam int unsigned Window = CFG.sequence_window;
  localparam int unsigned MarkWidth = kw_idx_w(Window);

  typedef logic signed [NumberWidth-1:0] distance_t;

  input logic clk;
  input logic rst_n;

  // Merged stream at the arbiter outputs
  input beat_t merged_beat;
  input frame_t merged_frame;

  // Verdict in the merged stream and the windows
  input logic judge;
  input logic verdict_new;
  input logic verdict_pending;
  input logic [NumberWidth-1:0] judge_number;
  input logic [FilterIndexWidth-1:0] judge_channel;
  input logic [CFG.filters-1:0] resync;
  input logic unseed_all;
  input logic [CFG.filters-1:0] seeded;
  input logic [CFG.filters-1:0][NumberWidth-1:0] newest;

  // Follow the merged beats and the merged frame status
  logic                merged_first;
  logic                merged_last_q;
  logic                beats_open_q;
  logic                merged_seen_q;
  logic [TagWidth-1:0] merged_tag_q;
  logic                status_open_q;
  logic                status_done_q;
  logic [TagWidth-1:0] status_tag_q;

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

  // Follow the copy judged new until its merged frame finishes
  logic                        judge_new;
  logic                        accepted_open_q;
  logic [FilterIndexWidth-1:0] accepted_channel_q;
  logic [     NumberWidth-1:0] accepted_number_q;
  logic                        accepted_cleared;

  assign judge_new = judge && verdict_new;
  assign accepted_cleared = merged_frame.finish && merged_frame.fcs_error && accepted_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_open_q    <= 1'b0;
      accepted_channel_q <= '0;
      accepted_number_q  <= '0;
    end else if (judge_new) begin
      accepted_open_q    <= 1'b1;
      accepted_channel_q <= judge_channel;
      accepted_number_q  <= judge_number;
    end else if (merged_frame.finish) begin
      accepted_open_q <= 1'b0;
    end
  end

  // Keep each channel's newest number as the verdicts leave it
  logic [CFG.filters-1:0]                  seeded_q;
  logic [CFG.filters-1:0][NumberWidth-1:0] newest_q;

  for (genvar c = 0; c < CFG.filters; c++) begin : g_newest
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seeded_q[c] <= 1'b0;
        newest_q[c] <= '0;
      end else if (resync[c] || unseed_all) begin
        seeded_q[c] <= 1'b0;
      end else if (judge_new && judge_channel == FilterIndexWidth'(c) &&
                   (!seeded_q[c] || distance_t'(judge_number - newest_q[c]) > 0)) begin
        seeded_q[c] <= 1'b1;
        newest_q[c] <= judge_number;
      end
    end

    // The window shows that newest number once no verdict is on its way to it
    a_newest_follows_verdicts :
    assert property (@(posedge clk) disable iff (!rst_n) seeded_q[c] && !verdict_pending |->
        seeded[c] && newest[c] == newest_q[c])
    else
      $error(
          "kw_props_arbiter: channel %0d shows newest %0d, the verdicts left %0d",
          c,
          newest[c],
          newest_q[c]
      );
  end

  // Hold every number judged new, by its mark position, until its mark is cleared by an FCS
  // error, its channel is unseeded, or it leaves the window (older than the window, or newer
  // after a jump of half the number space)
  logic [CFG.filters-1:0][Window-1:0]                  held_q;
  logic [CFG.filters-1:0][Window-1:0][NumberWidth-1:0] held_number_q;
  logic [  MarkWidth-1:0]                              judge_position;

  assign judge_position = judge_number[MarkWidth-1:0];

  for (genvar c = 0; c < CFG.filters; c++) begin : g_channel
    for (genvar p = 0; p < Window; p++) begin : g_position
      distance_t distance;
      logic      outside;
      logic      cleared;
      logic      judged;

      assign distance = distance_t'(held_number_q[c][p] - newest_q[c]);
      assign outside = !seeded_q[c] || distance > 0 || distance <= -distance_t'(Window);
      assign cleared = accepted_cleared && accepted_channel_q == FilterIndexWidth'(c) &&
          accepted_number_q == held_number_q[c][p];
      assign judged = judge_new && judge_channel == FilterIndexWidth'(c) &&
          judge_position == MarkWidth'(p);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q[c][p]        <= 1'b0;
          held_number_q[c][p] <= '0;
        end else if (resync[c] || unseed_all) begin
          held_q[c][p] <= 1'b0;
        end else if (judged) begin
          held_q[c][p]        <= 1'b1;
          held_number_q[c][p] <= judge_number;
        end else if (outside || cleared) begin
          held_q[c][p] <= 1'b0;
        end
      end
    end
  end

  // Each number inside a channel's window is judged new at most once
  a_new_at_most_once :
  assert property (@(posedge clk) disable iff (!rst_n) judge_new |->
      !(held_q[judge_channel][judge_position] &&
        held_number_q[judge_channel][judge_position] == judge_number))
  else
    $error(
        "kw_props_arbiter: number %0d of channel %0d judged new twice", judge_number, judge_channel
    );

  // A merged beat after the first one continues an open merged frame
  a_merged_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      merged_beat.valid && !merged_beat.first |-> beats_open_q)
  else $error("kw_props_arbiter: a merged beat outside a merged frame");

  // One start and then one finish per merged frame, never two frames in one cycle
  a_merged_status_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(merged_frame.start && status_open_q) &&
      !(merged_frame.finish && !merged_frame.start && !status_open_q))
  else $error("kw_props_arbiter: merged frame status out of order");

  a_merged_status_once :
  assert property (@(posedge clk) disable iff (!rst_n) merged_frame.start |-> !status_done_q)
  else $error("kw_props_arbiter: a second frame start for one merged frame");

  // The status names the latest merged frame, and its finish keeps the tag of its start
  a_merged_status_of_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      merged_frame.start || merged_frame.finish |->
      merged_seen_q && merged_frame.tag == merged_tag_q)
  else $error("kw_props_arbiter: merged frame status for another frame than the latest");

  a_merged_status_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      merged_frame.finish && !merged_frame.start |-> merged_frame.tag == status_tag_q)
  else $error("kw_props_arbiter: merged frame finish with another tag than its start");

  a_merged_finish_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) merged_frame.finish |-> merged_last_q)
  else $error("kw_props_arbiter: merged frame finish without a merged beat before it");

  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind kw_arbiter kw_props_arbiter #(
    .CFG(CFG)
) u_props_arbiter (
    .clk            (clk),
    .rst_n          (rst_n),
    .merged_beat    (beat_o),
    .merged_frame   (frame_o),
    .judge          (judge),
    .verdict_new    (verdict_new),
    .verdict_pending(u_window.verdict_q),
    .judge_number   (judge_number),
    .judge_channel  (merged_beat.channel),
    .resync         (u_window.resync_i),
    .unseed_all     (u_window.unseed_all_i),
    .seeded         (u_window.seeded_q),
    .newest         (u_window.newest_q)
);
