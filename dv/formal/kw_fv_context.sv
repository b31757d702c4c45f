// Context controller proof harness

module kw_fv_context
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG
) (
    clk,
    rst_n,
    reset_n,
    context_state,
    shadow_write,
    accept,
    retire,
    controller_state,
    inflight_even,
    inflight_odd
);

  `include "kw_types.svh"

  localparam int unsigned CountWidth = 8;
  localparam logic [CountWidth-1:0] CountMax = '1;

  input logic clk;
  input logic rst_n;
  input logic reset_n;

  // Outputs of kw_ctx
  input ctxs_t context_state;
  input shw_t shadow_write;

  // Acceptance and retirement reports, free in this proof
  input acc_t accept;
  input ret_t retire;

  // State and in-flight counts inside kw_ctx
  input kw_ctx_state_e controller_state;
  input logic [CountWidth-1:0] inflight_even;
  input logic [CountWidth-1:0] inflight_odd;

  kw_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Count each context's messages from the reports
  logic [1:0][CountWidth-1:0] count_q;
  logic                       active_q;

  for (genvar c = 0; c < 2; c++) begin : g_count
    logic add;
    logic remove;

    assign add = accept.accept && accept.context_id == 1'(c);
    assign remove = retire.retire && retire.context_id == 1'(c);

    always_ff @(posedge clk or negedge reset_n) begin
      if (!reset_n) begin
        count_q[c] <= '0;
      end else begin
        count_q[c] <= count_q[c] + CountWidth'(add) - CountWidth'(remove);
      end
    end
  end

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= context_state.active;
    end
  end

  // Reports as kw_msgsplit and kw_align make them
  logic accept_active;
  logic accept_room;
  logic retire_accepted;

  assign accept_active = !accept.accept || accept.context_id == active_q;
  assign accept_room = !accept.accept || count_q[accept.context_id] != CountMax;
  assign retire_accepted = !retire.retire || count_q[retire.context_id] != '0;

  kw_fv_assume assume_accept_active (
      .clk   (clk),
      .enable(reset_n),
      .holds (accept_active)
  );

  kw_fv_assume assume_accept_room (
      .clk   (clk),
      .enable(reset_n),
      .holds (accept_room)
  );

  kw_fv_assume assume_retire_accepted (
      .clk   (clk),
      .enable(reset_n),
      .holds (retire_accepted)
  );

  // Shadow writes reach only the inactive copy, and only once it has drained
  logic counts_match;
  logic drained_outside_drain;
  logic write_inactive;
  logic write_drained;

  assign counts_match = inflight_even == count_q[0] && inflight_odd == count_q[1];
  assign drained_outside_drain = controller_state == CTX_DRAINING ||
      ((controller_state == CTX_IDLE || controller_state == CTX_SCANNING) &&
       count_q[!context_state.active] == '0);
  assign write_inactive = !shadow_write.valid || shadow_write.copy != context_state.active;
  assign write_drained = !shadow_write.valid || count_q[shadow_write.copy] == '0;

  kw_fv_assert inflight_counts (
      .clk   (clk),
      .enable(reset_n),
      .holds (counts_match)
  );

  kw_fv_assert old_context_drained (
      .clk   (clk),
      .enable(reset_n),
      .holds (drained_outside_drain)
  );

  kw_fv_assert shadow_write_inactive (
      .clk   (clk),
      .enable(reset_n),
      .holds (write_inactive)
  );

  kw_fv_assert shadow_write_drained (
      .clk   (clk),
      .enable(reset_n),
      .holds (write_drained)
  );

  // Reach a shadow write
  kw_fv_cover reach_shadow_write (
      .clk   (clk),
      .enable(reset_n),
      .holds (shadow_write.valid)
  );

endmodule

bind kw_top kw_fv_context #(
    .CFG(CFG)
) u_fv_context (
    .clk             (clk),
    .rst_n           (rst_n),
    .reset_n         (reset_n),
    .context_state   (context_state),
    .shadow_write    (shadow_write),
    .accept          (accept),
    .retire          (retire),
    .controller_state(u_ctx.state),
    .inflight_even   (u_ctx.inflight[0]),
    .inflight_odd    (u_ctx.inflight[1])
);
