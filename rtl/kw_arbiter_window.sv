// Sequence windows of the arbiter

module kw_arbiter_window
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter int unsigned Checks = 1,
    localparam int unsigned NumberWidth = 32,
    localparam int unsigned ChannelWidth = kw_idx_w(CFG.filters)
) (
    input logic clk,
    input logic rst_n,

    // Number of the frame in the merged stream, this cycle
    input logic [NumberWidth-1:0] number_i,

    // Verdict on the sequence beat in the merged stream
    input  logic                    judge_i,
    input  logic                    judge_early_i,
    input  logic [ChannelWidth-1:0] judge_channel_i,
    output logic                    verdict_new_o,
    output logic                    verdict_duplicate_o,
    output logic                    verdict_stale_o,
    output logic                    verdict_early_bad_o,

    // Mark of an accepted copy that ended with an FCS error
    input logic                    clear_i,
    input logic [ChannelWidth-1:0] clear_channel_i,
    input logic [ NumberWidth-1:0] clear_number_i,

    // Resynchronization
    input logic [CFG.filters-1:0] resync_i,
    input logic                   unseed_all_i,

    // Newer-than-newest test of each line's sequence beat at its port
    input  logic [Lines-1:0]                   probe_i,
    input  logic [Lines-1:0][ChannelWidth-1:0] probe_channel_i,
    input  logic [Lines-1:0][ NumberWidth-1:0] probe_number_i,
    output logic [Lines-1:0]                   newer_o,

    // Waiting copies tested against the window as it stands after this edge
    input  logic [Checks-1:0]                   check_i,
    input  logic [Checks-1:0][ChannelWidth-1:0] check_channel_i,
    input  logic [Checks-1:0][ NumberWidth-1:0] check_number_i,
    output logic [Checks-1:0]                   check_duplicate_o,
    output logic [Checks-1:0]                   check_stale_o,

    output logic [CFG.filters-1:0][NumberWidth-1:0] newest_o,
    output logic [CFG.filters-1:0]                  seeded_o,

    // Numbers that left a window unmarked
    output logic                    lost_o,
    output logic [ChannelWidth-1:0] lost_channel_o,
    output logic [ NumberWidth-1:0] lost_count_o
);

  localparam int unsigned Window = CFG.sequence_window;
  localparam int unsigned MarkWidth = kw_idx_w(Window);
  localparam int unsigned SpanWidth = MarkWidth + 1;

  typedef logic signed [NumberWidth-1:0] distance_t;

  if (Window != (1 << MarkWidth) || Window < 2) begin : g_window_check
    $fatal(1, "kw_arbiter_window: sequence_window %0d must be a power of two", Window);
  end

  // Window state per channel: newest number, marks indexed by number modulo the window
  logic      [CFG.filters-1:0][NumberWidth-1:0] newest_q;
  logic      [CFG.filters-1:0][     Window-1:0] marks_q;
  logic      [CFG.filters-1:0]                  seeded_q;

  // Candidate verdict of every channel
  distance_t [CFG.filters-1:0]                  distance;
  logic      [CFG.filters-1:0]                  candidate_new;
  logic      [CFG.filters-1:0]                  candidate_duplicate;
  logic      [CFG.filters-1:0]                  candidate_new_q;
  logic      [CFG.filters-1:0]                  candidate_duplicate_q;
  logic      [  MarkWidth-1:0]                  position;

  assign position = number_i[MarkWidth-1:0];

  for (genvar c = 0; c < CFG.filters; c++) begin : g_candidate
    logic ahead;
    logic in_window;

    assign distance[c] = distance_t'(number_i - newest_q[c]);
    assign ahead = distance[c] > 0;
    assign in_window = distance[c] > -distance_t'(Window);
    assign candidate_new[c] = ahead || (in_window && !marks_q[c][position]);
    assign candidate_duplicate[c] = !ahead && in_window && marks_q[c][position];
  end

  // Keep the candidates of the previous cycle for a number completed a beat early
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_new_q       <= '0;
      candidate_duplicate_q <= '0;
    end else begin
      candidate_new_q       <= candidate_new;
      candidate_duplicate_q <= candidate_duplicate;
    end
  end

  // Select the verdict of the judged channel
  logic seeded;
  logic selected_new;
  logic selected_duplicate;

  assign seeded = seeded_q[judge_channel_i];
  assign selected_new = judge_early_i ? candidate_new_q[judge_channel_i] :
      candidate_new[judge_channel_i];
  assign selected_duplicate = judge_early_i ? candidate_duplicate_q[judge_channel_i] :
      candidate_duplicate[judge_channel_i];

  assign verdict_new_o = judge_i && (!seeded || selected_new);
  assign verdict_duplicate_o = judge_i && seeded && selected_duplicate;
  assign verdict_stale_o = judge_i && seeded && !selected_new && !selected_duplicate;

  // Duplicate or stale verdict of a number completed a beat early, for the verdict of the merged
  // beat in this cycle. Take it from the registered candidates alone, because through the select
  // above the timing analysis would follow the number of this cycle's beat into the compares.
  assign verdict_early_bad_o = judge_i && judge_early_i && seeded &&
      !candidate_new_q[judge_channel_i];

  // Register the verdict at its edge
  logic                         verdict_q;
  logic                         seed_q;
  logic                         ahead_q;
  logic                         inside_new_q;
  logic      [ChannelWidth-1:0] channel_q;
  logic      [ NumberWidth-1:0] number_q;
  distance_t                    distance_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q    <= 1'b0;
      seed_q       <= 1'b0;
      ahead_q      <= 1'b0;
      inside_new_q <= 1'b0;
      channel_q    <= '0;
      number_q     <= '0;
      distance_q   <= '0;
    end else begin
      verdict_q    <= verdict_new_o;
      seed_q       <= verdict_new_o && !seeded;
      ahead_q      <= verdict_new_o && seeded && distance[judge_channel_i] > 0;
      inside_new_q <= verdict_new_o && seeded && !(distance[judge_channel_i] > 0);
      if (judge_i) begin
        channel_q  <= judge_channel_i;
        number_q   <= number_i;
        distance_q <= distance[judge_channel_i];
      end
    end
  end

  // Marks that fall out of the window when the newest number advances
  logic [MarkWidth-1:0] distance_low;
  logic [SpanWidth-1:0] span;
  logic [MarkWidth-1:0] leaving_base;
  logic [   Window-1:0] leaving;
  logic [   Window-1:0] mark_of_number;
  logic [   Window-1:0] clear_mark;

  // Copy the low distance bits to an unsigned net first. The Yosys slang front end sign-extends
  // a part-select of a signed variable, which would widen the span and shift the base.
  assign distance_low = distance_q[MarkWidth-1:0];
  assign span = distance_q >= distance_t'(Window) ? SpanWidth'(Window) : SpanWidth'(distance_low);
  assign leaving_base = number_q[MarkWidth-1:0] - distance_low + 1'b1;
  assign mark_of_number = Window'(1) << number_q[MarkWidth-1:0];
  assign clear_mark = Window'(1) << clear_number_i[MarkWidth-1:0];

  for (genvar p = 0; p < Window; p++) begin : g_leaving
    logic [MarkWidth-1:0] age;

    assign age = MarkWidth'(p) - leaving_base;
    assign leaving[p] = SpanWidth'(age) < span;
  end

  // Apply the verdict a cycle after its edge, then a mark clear, then a resync. A copy that ends
  // with an FCS error at its own sequence beat has its verdict and its clear at one edge.
  logic [CFG.filters-1:0][NumberWidth-1:0] newest_next;
  logic [CFG.filters-1:0][     Window-1:0] marks_next;
  logic [CFG.filters-1:0]                  seeded_next;

  for (genvar c = 0; c < CFG.filters; c++) begin : g_window
    logic              apply;
    logic              clear;
    logic              resync;
    logic [Window-1:0] marks_applied;

    assign apply  = verdict_q && channel_q == ChannelWidth'(c);
    assign clear  = clear_i && clear_channel_i == ChannelWidth'(c);
    assign resync = resync_i[c] || unseed_all_i;

    always_comb begin
      marks_applied = marks_q[c];
      if (apply && seed_q) marks_applied = '1;
      else if (apply && ahead_q) marks_applied = (marks_q[c] & ~leaving) | mark_of_number;
      else if (apply && inside_new_q) marks_applied = marks_q[c] | mark_of_number;
    end

    assign marks_next[c]  = clear ? marks_applied & ~clear_mark : marks_applied;
    assign newest_next[c] = apply && (seed_q || ahead_q) ? number_q : newest_q[c];
    assign seeded_next[c] = !resync && (seeded_q[c] || (apply && seed_q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        newest_q[c] <= '0;
        marks_q[c]  <= '0;
        seeded_q[c] <= 1'b0;
      end else begin
        newest_q[c] <= newest_next[c];
        marks_q[c]  <= marks_next[c];
        seeded_q[c] <= seeded_next[c];
      end
    end
  end

  // Test waiting copies against the window of the next cycle. It holds the verdicts up to this
  // edge and the clears of last beats merged one edge before, without the verdict being taken now.
  for (genvar i = 0; i < Checks; i++) begin : g_check
    distance_t                 check_distance;
    logic                      check_seeded;
    logic                      check_marked;
    logic      [MarkWidth-1:0] check_position;

    assign check_position = check_number_i[i][MarkWidth-1:0];
    assign check_distance = distance_t'(check_number_i[i] - newest_next[check_channel_i[i]]);
    assign check_seeded = check_i[i] && seeded_next[check_channel_i[i]];
    assign check_marked = marks_next[check_channel_i[i]][check_position];
    assign check_duplicate_o[i] = check_seeded && !(check_distance > 0) &&
        check_distance > -distance_t'(Window) && check_marked;
    assign check_stale_o[i] = check_seeded && !(check_distance > -distance_t'(Window));
  end

  assign newest_o = newest_q;
  assign seeded_o = seeded_q;

  // Count the unmarked numbers that left, and those skipped past the window
  logic                    lost_q;
  logic [ChannelWidth-1:0] lost_channel_q;
  logic [      Window-1:0] lost_marks_q;
  logic [ NumberWidth-1:0] skipped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q         <= 1'b0;
      lost_channel_q <= '0;
      lost_marks_q   <= '0;
      skipped_q      <= '0;
    end else begin
      lost_q <= verdict_q && ahead_q;
      if (verdict_q && ahead_q) begin
        lost_channel_q <= channel_q;
        lost_marks_q <= ~marks_q[channel_q] & leaving;
        skipped_q      <= distance_q > distance_t'(Window) ?
            NumberWidth'(distance_q - distance_t'(Window)) : '0;
      end
    end
  end

  logic [SpanWidth-1:0] lost_marks;

  kw_count_ones #(
      .WIDTH      (Window),
      .COUNT_WIDTH(SpanWidth)
  ) u_lost_marks (
      .bits_i (lost_marks_q),
      .count_o(lost_marks)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_o         <= 1'b0;
      lost_channel_o <= '0;
      lost_count_o   <= '0;
    end else begin
      lost_o         <= lost_q;
      lost_channel_o <= lost_channel_q;
      lost_count_o   <= skipped_q + NumberWidth'(lost_marks);
    end
  end

  // Only the mark position of a cleared number is used
  logic unused_clear;
  assign unused_clear = ^clear_number_i[NumberWidth-1:MarkWidth];

  // Newer-than-newest test for the lead
  for (genvar l = 0; l < Lines; l++) begin : g_probe
    distance_t probe_distance;

    assign probe_distance = distance_t'(probe_number_i[l] - newest_q[probe_channel_i[l]]);
    assign newer_o[l] = probe_i[l] && (!seeded_q[probe_channel_i[l]] || probe_distance > 0);
  end

  // Assertions
  property p_one_verdict_kind;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {verdict_new_o, verdict_duplicate_o, verdict_stale_o}
    ) && (judge_i == (verdict_new_o || verdict_duplicate_o || verdict_stale_o));
  endproperty
  a_one_verdict_kind :
  assert property (p_one_verdict_kind);

  property p_early_bad_agrees;
    @(posedge clk) disable iff (!rst_n)
      verdict_early_bad_o == (judge_early_i && (verdict_duplicate_o || verdict_stale_o));
  endproperty
  a_early_bad_agrees :
  assert property (p_early_bad_agrees);

  property p_check_one_kind;
    @(posedge clk) disable iff (!rst_n) (check_duplicate_o & check_stale_o) == '0;
  endproperty
  a_check_one_kind :
  assert property (p_check_one_kind);

  property p_verdicts_apart;
    @(posedge clk) disable iff (!rst_n) judge_i |=> !judge_i;
  endproperty
  a_verdicts_apart :
  assert property (p_verdicts_apart);

  property p_new_at_most_once;
    @(posedge clk) disable iff (!rst_n)
      verdict_q && inside_new_q |-> !marks_q[channel_q][number_q[MarkWidth-1:0]];
  endproperty
  a_new_at_most_once :
  assert property (p_new_at_most_once);

  logic                    applied_q;
  logic [ChannelWidth-1:0] applied_channel_q;
  logic [   MarkWidth-1:0] applied_position_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q          <= 1'b0;
      applied_channel_q  <= '0;
      applied_position_q <= '0;
    end else begin
      applied_q          <= verdict_q && (seed_q || ahead_q) && !clear_i;
      applied_channel_q  <= channel_q;
      applied_position_q <= number_q[MarkWidth-1:0];
    end
  end

  property p_newest_marked;
    @(posedge clk) disable iff (!rst_n)
      applied_q |-> marks_q[applied_channel_q][applied_position_q];
  endproperty
  a_newest_marked :
  assert property (p_newest_marked);

  property p_clear_of_judged;
    @(posedge clk) disable iff (!rst_n)
      clear_i && verdict_q |-> channel_q == clear_channel_i && number_q == clear_number_i;
  endproperty
  a_clear_of_judged :
  assert property (p_clear_of_judged);

  property p_advance_forward;
    @(posedge clk) disable iff (!rst_n) verdict_q && ahead_q |-> distance_q > 0;
  endproperty
  a_advance_forward :
  assert property (p_advance_forward);

endmodule
