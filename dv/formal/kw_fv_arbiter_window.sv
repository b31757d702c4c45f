// Sequence window proof harness

module kw_fv_arbiter_window
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG_FORMAL
) (
    clk,
    rst_n,
    number,
    judge,
    judge_early,
    judge_channel,
    clear,
    clear_channel,
    clear_number,
    resync,
    unseed_all,
    probe,
    probe_channel,
    probe_number,
    check,
    check_channel,
    check_number
);

  `include "kw_types.svh"

  localparam int unsigned NumberWidth = 32;
  localparam int unsigned Window = CFG.sequence_window;
  localparam int unsigned MarkWidth = kw_idx_w(Window);
  localparam int unsigned Checks = Lines * CFG.line_buffer_frames;

  typedef logic signed [NumberWidth-1:0] distance_t;

  input logic clk;
  input logic rst_n;

  // Every input of kw_arbiter_window is free, within the assumptions below
  input logic [NumberWidth-1:0] number;
  input logic judge;
  input logic judge_early;
  input logic [FilterIndexWidth-1:0] judge_channel;
  input logic clear;
  input logic [FilterIndexWidth-1:0] clear_channel;
  input logic [NumberWidth-1:0] clear_number;
  input logic [CFG.filters-1:0] resync;
  input logic unseed_all;
  input logic [Lines-1:0] probe;
  input logic [Lines-1:0][FilterIndexWidth-1:0] probe_channel;
  input logic [Lines-1:0][NumberWidth-1:0] probe_number;
  input logic [Checks-1:0] check;
  input logic [Checks-1:0][FilterIndexWidth-1:0] check_channel;
  input logic [Checks-1:0][NumberWidth-1:0] check_number;

  kw_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                                         verdict_new;
  logic                                         verdict_duplicate;
  logic                                         verdict_stale;
  logic [           Lines-1:0]                  newer;
  logic [          Checks-1:0]                  check_duplicate;
  logic [          Checks-1:0]                  check_stale;
  logic [     CFG.filters-1:0][NumberWidth-1:0] newest;
  logic [     CFG.filters-1:0]                  seeded;
  logic                                         lost;
  logic [FilterIndexWidth-1:0]                  lost_channel;
  logic [     NumberWidth-1:0]                  lost_count;

  kw_arbiter_window #(
      .CFG   (CFG),
      .Checks(Checks)
  ) u_window (
      .clk                (clk),
      .rst_n              (rst_n),
      .number_i           (number),
      .judge_i            (judge),
      .judge_early_i      (judge_early),
      .judge_channel_i    (judge_channel),
      .verdict_new_o      (verdict_new),
      .verdict_duplicate_o(verdict_duplicate),
      .verdict_stale_o    (verdict_stale),
      .clear_i            (clear),
      .clear_channel_i    (clear_channel),
      .clear_number_i     (clear_number),
      .resync_i           (resync),
      .unseed_all_i       (unseed_all),
      .probe_i            (probe),
      .probe_channel_i    (probe_channel),
      .probe_number_i     (probe_number),
      .newer_o            (newer),
      .check_i            (check),
      .check_channel_i    (check_channel),
      .check_number_i     (check_number),
      .check_duplicate_o  (check_duplicate),
      .check_stale_o      (check_stale),
      .newest_o           (newest),
      .seeded_o           (seeded),
      .lost_o             (lost),
      .lost_channel_o     (lost_channel),
      .lost_count_o       (lost_count)
  );

  // Keep the judge inputs of the two cycles before, and the latest judged number
  logic                        judge_q;
  logic                        judge_before_q;
  logic [     NumberWidth-1:0] number_q;
  logic                        latest_new_q;
  logic [FilterIndexWidth-1:0] latest_channel_q;
  logic [     NumberWidth-1:0] latest_number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_q          <= 1'b0;
      judge_before_q   <= 1'b0;
      number_q         <= '0;
      latest_new_q     <= 1'b0;
      latest_channel_q <= '0;
      latest_number_q  <= '0;
    end else begin
      judge_q        <= judge;
      judge_before_q <= judge_q;
      number_q       <= number;
      if (judge) begin
        latest_new_q     <= verdict_new;
        latest_channel_q <= judge_channel;
        latest_number_q  <= number;
      end
    end
  end

  // Restrict the inputs to what kw_arbiter drives. The arbiter proof asserts each of these:
  // window_judge_apart, window_early_apart with window_early_number, and window_clear_after_new
  // with window_clear_number.

  // Verdicts never fall in two cycles in a row
  kw_fv_assume assume_judge_apart (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(judge && judge_q))
  );

  // A number completed a beat early was already there in the cycle before, with no verdict
  // two cycles before, so the candidates registered then still hold
  kw_fv_assume assume_early_judge (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(judge && judge_early) || (!judge_before_q && number == number_q))
  );

  // A clear comes only while the latest verdict is new, and names the latest judged number
  kw_fv_assume assume_clear_of_latest (
      .clk(clk),
      .enable(rst_n),
      .holds (!clear || (latest_new_q && clear_channel == latest_channel_q &&
                         clear_number == latest_number_q))
  );

  kw_fv_assume assume_channels (
      .clk   (clk),
      .enable(rst_n),
      .holds (32'(judge_channel) < CFG.filters && 32'(clear_channel) < CFG.filters)
  );

  // Choose one channel and one number, fixed from the first step
  logic [FilterIndexWidth-1:0] chosen_channel_q;
  logic [     NumberWidth-1:0] chosen_number_q;
  logic [       MarkWidth-1:0] chosen_position;

  always_ff @(posedge clk) begin
    chosen_channel_q <= chosen_channel_q;
    chosen_number_q  <= chosen_number_q;
  end

  assign chosen_position = chosen_number_q[MarkWidth-1:0];

  kw_fv_assume assume_chosen_channel (
      .clk   (clk),
      .enable(1'b1),
      .holds (32'(chosen_channel_q) < CFG.filters)
  );

  // Follow the window of the chosen channel by the verdict table. A verdict is judged against the
  // window as it stands and applied at the edge after its verdict edge, and a resync at that edge
  // wins over it.
  logic                        on_channel;
  logic                        unseed;
  logic                        seeded_q;
  logic      [NumberWidth-1:0] newest_q;
  logic                        pending_q;
  logic                        pending_seed_q;
  logic                        pending_ahead_q;
  logic      [NumberWidth-1:0] pending_number_q;
  distance_t                   judge_distance;

  assign on_channel = judge_channel == chosen_channel_q;
  assign unseed = resync[chosen_channel_q] || unseed_all;
  assign judge_distance = distance_t'(number - newest_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeded_q         <= 1'b0;
      newest_q         <= '0;
      pending_q        <= 1'b0;
      pending_seed_q   <= 1'b0;
      pending_ahead_q  <= 1'b0;
      pending_number_q <= '0;
    end else begin
      pending_q <= judge && verdict_new && on_channel;
      if (judge && on_channel) begin
        pending_seed_q   <= !seeded_q;
        pending_ahead_q  <= seeded_q && judge_distance > 0;
        pending_number_q <= number;
      end
      seeded_q <= !unseed && (seeded_q || (pending_q && pending_seed_q));
      if (pending_q && (pending_seed_q || pending_ahead_q)) newest_q <= pending_number_q;
    end
  end

  // The window as every verdict so far leaves it, the pending one included
  logic                        window_seeded;
  logic      [NumberWidth-1:0] window_newest;
  distance_t                   chosen_distance;
  logic                        chosen_inside;

  assign window_seeded = seeded_q || (pending_q && pending_seed_q);
  assign window_newest = pending_q && (pending_seed_q || pending_ahead_q) ? pending_number_q :
      newest_q;
  assign chosen_distance = distance_t'(chosen_number_q - window_newest);
  assign chosen_inside = window_seeded && chosen_distance <= 0 &&
      chosen_distance > -distance_t'(Window);

  // Hold the chosen number from its verdict new until it leaves the window, its mark is cleared
  // or its channel is unseeded
  logic chosen_judged;
  logic chosen_cleared;
  logic held_q;

  assign chosen_judged = judge && verdict_new && on_channel && number == chosen_number_q;
  assign chosen_cleared = clear && clear_channel == chosen_channel_q &&
      clear_number == chosen_number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else if (unseed) held_q <= 1'b0;
    else if (chosen_judged) held_q <= 1'b1;
    else if (!chosen_inside || chosen_cleared) held_q <= 1'b0;
  end

  // Each number inside a channel's window is judged new at most once
  kw_fv_assert new_at_most_once (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(chosen_judged && held_q))
  );

  // Every judged sequence beat gets exactly one verdict, which the arbiter proof assumes
  logic [2:0] verdict;

  assign verdict = {verdict_new, verdict_duplicate, verdict_stale};

  kw_fv_assert window_one_verdict (
      .clk   (clk),
      .enable(rst_n),
      .holds ((verdict & (verdict - 1'b1)) == '0 && judge == (verdict != '0))
  );

  // Invariants for the induction
  logic window_shown;
  logic pending_shown;
  logic held_marked;
  logic latest_inside;

  // The window registers hold the followed window
  assign window_shown = seeded_q == u_window.seeded_q[chosen_channel_q] &&
      (!seeded_q || newest_q == u_window.newest_q[chosen_channel_q]);

  kw_fv_assert window_follows_verdicts (
      .clk   (clk),
      .enable(rst_n),
      .holds (window_shown)
  );

  // The registered verdict is the pending one
  assign pending_shown = pending_q == (u_window.verdict_q &&
                                       u_window.channel_q == chosen_channel_q) &&
      (!pending_q || (u_window.number_q == pending_number_q &&
                      u_window.seed_q == pending_seed_q && u_window.ahead_q == pending_ahead_q &&
                      u_window.inside_new_q == !(pending_seed_q || pending_ahead_q)));

  kw_fv_assert window_pending_verdict (
      .clk   (clk),
      .enable(rst_n),
      .holds (pending_shown)
  );

  // A held number inside the window keeps its mark, or its verdict is still pending
  assign held_marked = !(held_q && chosen_inside) ||
      u_window.marks_q[chosen_channel_q][chosen_position] ||
      (pending_q && pending_number_q == chosen_number_q);

  kw_fv_assert window_held_marked (
      .clk   (clk),
      .enable(rst_n),
      .holds (held_marked)
  );

  // The latest number, when judged new, stays inside its window until the next verdict, so a
  // clear never reaches the mark of another number
  distance_t latest_distance;

  assign latest_distance = distance_t'(latest_number_q - window_newest);
  assign latest_inside = !(latest_new_q && latest_channel_q == chosen_channel_q &&
                             window_seeded) ||
      (latest_distance <= 0 && latest_distance > -distance_t'(Window));

  kw_fv_assert window_latest_inside (
      .clk   (clk),
      .enable(rst_n),
      .holds (latest_inside)
  );

  // Follow the chosen number out of the window after its verdict new
  logic left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) left_q <= 1'b0;
    else if (unseed || chosen_judged) left_q <= 1'b0;
    else if (held_q && !chosen_inside) left_q <= 1'b1;
  end

  // Reach a verdict new, a duplicate of the chosen number, and a window wrap: another number
  // judged new at the mark position of the chosen one after it left the window
  kw_fv_cover reach_window_new (
      .clk   (clk),
      .enable(rst_n),
      .holds (chosen_judged)
  );

  kw_fv_cover reach_window_duplicate (
      .clk   (clk),
      .enable(rst_n),
      .holds (judge && verdict_duplicate && on_channel && number == chosen_number_q)
  );

  kw_fv_cover reach_window_wrap (
      .clk(clk),
      .enable(rst_n),
      .holds (judge && verdict_new && on_channel && left_q && number != chosen_number_q &&
               number[MarkWidth-1:0] == chosen_position)
  );

  // Fields of the window that the proof does not read
  logic unused_outputs;
  assign unused_outputs = ^{newer, check_duplicate, check_stale, newest, seeded,
                            lost, lost_channel, lost_count};

endmodule
