// Message structure proof harness

module kw_fv_messages
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG
) (
    clk,
    rst_n,
    reset_n,
    context_state,
    shadow_write,
    message_map,
    slot_extract
);

  `include "kw_types.svh"

  input logic clk;
  input logic rst_n;
  input logic reset_n;

  // Context controller outputs, free in this proof
  input ctxs_t context_state;
  input shw_t shadow_write;

  // Message map at E1 and slot at E2
  input split_t message_map;
  input slot_t slot_extract;

  kw_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Track the open message at E1
  logic split_open_q;
  logic split_context_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      split_open_q    <= 1'b0;
      split_context_q <= 1'b0;
    end else if (message_map.valid) begin
      split_open_q <= !message_map.last;
      if (message_map.first) split_context_q <= message_map.context_id;
    end
  end

  // Track the open message at E2
  logic                     open_q;
  logic                     outcome_seen_q;
  logic                     open_context_q;
  logic [SequenceWidth-1:0] open_sequence_q;
  logic [     TagWidth-1:0] open_tag_q;
  logic                     open_swap_q;
  logic                     open_no_model_q;
  logic                     open_unknown_q;
  logic                     outcome_any_q;
  logic [SequenceWidth-1:0] outcome_sequence_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      open_q             <= 1'b0;
      outcome_seen_q     <= 1'b0;
      open_context_q     <= 1'b0;
      open_sequence_q    <= '0;
      open_tag_q         <= '0;
      open_swap_q        <= 1'b0;
      open_no_model_q    <= 1'b0;
      open_unknown_q     <= 1'b0;
      outcome_any_q      <= 1'b0;
      outcome_sequence_q <= '0;
    end else begin
      if (slot_extract.valid) begin
        open_q <= !slot_extract.last;
        outcome_seen_q <= !slot_extract.last &&
            (slot_extract.outcome || (outcome_seen_q && !slot_extract.first));
        if (slot_extract.first) begin
          open_context_q  <= slot_extract.context_id;
          open_sequence_q <= slot_extract.message_sequence;
          open_tag_q      <= slot_extract.tag;
          open_swap_q     <= slot_extract.swap;
          open_no_model_q <= slot_extract.no_model;
          open_unknown_q  <= slot_extract.unknown_type;
        end
      end
      if (slot_extract.valid && slot_extract.outcome) begin
        outcome_any_q      <= 1'b1;
        outcome_sequence_q <= slot_extract.message_sequence;
      end
    end
  end

  // Shadow writes reach only a copy that no open message uses, as the context proof shows
  logic shadow_idle_copy;

  assign shadow_idle_copy = !shadow_write.valid || (shadow_write.copy != context_state.active &&
      !(split_open_q && split_context_q == shadow_write.copy) &&
      !(message_map.valid && message_map.context_id == shadow_write.copy) &&
      !(open_q && open_context_q == shadow_write.copy));

  kw_fv_assume assume_shadow_idle_copy (
      .clk   (clk),
      .enable(reset_n),
      .holds (shadow_idle_copy)
  );

  // A message map slot after the first belongs to an open message
  logic split_after_accept;

  assign split_after_accept = !message_map.valid || message_map.first || split_open_q;

  kw_fv_assert split_slot_after_accept (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_after_accept)
  );

  // Well-formed slot stream, assumed by the pipeline harness
  logic first_opens;
  logic same_message;
  logic one_outcome;
  logic outcome_by_last;
  logic outcome_sequence_steps;

  assign first_opens = !slot_extract.valid || slot_extract.first == !open_q;
  assign same_message = !slot_extract.valid || slot_extract.first ||
      (slot_extract.message_sequence == open_sequence_q &&
       slot_extract.context_id == open_context_q &&
       slot_extract.tag == open_tag_q &&
       slot_extract.swap == open_swap_q &&
       slot_extract.no_model == open_no_model_q &&
       slot_extract.unknown_type == open_unknown_q);
  assign one_outcome = !(slot_extract.valid && slot_extract.outcome && !slot_extract.first &&
      outcome_seen_q);
  assign outcome_by_last = !(slot_extract.valid && slot_extract.last) || slot_extract.outcome ||
      (!slot_extract.first && outcome_seen_q);
  assign outcome_sequence_steps = !(slot_extract.valid && slot_extract.outcome && outcome_any_q) ||
      slot_extract.message_sequence == outcome_sequence_q + 1'b1;

  kw_fv_assert first_slot_opens (
      .clk   (clk),
      .enable(reset_n),
      .holds (first_opens)
  );

  kw_fv_assert slots_share_message (
      .clk   (clk),
      .enable(reset_n),
      .holds (same_message)
  );

  kw_fv_assert one_outcome_per_message (
      .clk   (clk),
      .enable(reset_n),
      .holds (one_outcome)
  );

  kw_fv_assert outcome_by_last_slot (
      .clk   (clk),
      .enable(reset_n),
      .holds (outcome_by_last)
  );

  kw_fv_assert outcome_sequence_step (
      .clk   (clk),
      .enable(reset_n),
      .holds (outcome_sequence_steps)
  );

  // Reach a flagged outcome and the outcome of a second message
  kw_fv_cover reach_flagged (
      .clk   (clk),
      .enable(reset_n),
      .holds (slot_extract.valid && slot_extract.outcome && !slot_extract.trigger)
  );

  kw_fv_cover reach_second_outcome (
      .clk   (clk),
      .enable(reset_n),
      .holds (slot_extract.valid && slot_extract.outcome && outcome_any_q)
  );

endmodule

bind kw_top kw_fv_messages #(
    .CFG(CFG)
) u_fv_messages (
    .clk          (clk),
    .rst_n        (rst_n),
    .reset_n      (reset_n),
    .context_state(context_state),
    .shadow_write (shadow_write),
    .message_map  (message_map),
    .slot_extract (slot_extract)
);
