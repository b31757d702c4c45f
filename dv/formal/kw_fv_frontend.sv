// Front-end proof harness

module kw_fv_frontend
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG
) (
    clk,
    rst_n,
    reset_n,
    s_axis_tvalid,
    s_axis_tready,
    context_state,
    message_map,
    accept,
    slot_extract
);

  `include "kw_types.svh"

  input logic clk;
  input logic rst_n;
  input logic reset_n;

  // Beats at E0
  input logic s_axis_tvalid;
  input logic s_axis_tready;

  // Context state, free in this proof
  input ctxs_t context_state;

  // Message map and acceptance report at E1, slot at E2
  input split_t message_map;
  input acc_t accept;
  input slot_t slot_extract;

  localparam int unsigned SlotDelay = 3;

  kw_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Delay transferred beats to E2
  logic [SlotDelay:1] beat_history;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      beat_history <= '0;
    end else begin
      beat_history <= {beat_history[SlotDelay-1:1], s_axis_tvalid && s_axis_tready};
    end
  end

  // Sample the active context at the acceptance edge
  logic active_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= context_state.active;
    end
  end

  // Track the open message at E1
  logic                     split_open_q;
  logic                     split_context_q;
  logic [SequenceWidth-1:0] split_sequence_q;
  logic                     split_seen_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      split_open_q     <= 1'b0;
      split_context_q  <= 1'b0;
      split_sequence_q <= '0;
      split_seen_q     <= 1'b0;
    end else if (message_map.valid) begin
      split_open_q <= !message_map.last;
      if (message_map.first) begin
        split_context_q  <= message_map.context_id;
        split_sequence_q <= message_map.message_sequence;
        split_seen_q     <= 1'b1;
      end
    end
  end

  // Register the message map for the E2 comparison
  split_t split_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) split_q <= '0;
    else split_q <= message_map;
  end

  // Acceptance takes the active context and the next sequence number
  logic accept_context;
  logic split_context;
  logic split_same_message;
  logic split_sequence_steps;

  assign accept_context = !accept.accept || accept.context_id == active_q;
  assign split_context = !(message_map.valid && message_map.first) ||
      message_map.context_id == active_q;
  assign split_same_message = message_map.first || !split_seen_q ||
      (message_map.context_id == split_context_q &&
       message_map.message_sequence == split_sequence_q);
  assign split_sequence_steps = !(message_map.valid && message_map.first && split_seen_q) ||
      message_map.message_sequence == split_sequence_q + 1'b1;

  // Keep the next sequence number in step with the last accepted message
  logic next_sequence_tracks;

  assign next_sequence_tracks = message_map.valid && message_map.first ?
      accept.next_sequence == message_map.message_sequence + 1'b1 :
      !split_seen_q || accept.next_sequence == split_sequence_q + 1'b1;

  kw_fv_assert next_sequence_in_step (
      .clk   (clk),
      .enable(reset_n),
      .holds (next_sequence_tracks)
  );

  // The acceptance report is the first slot of the message map
  logic accept_first;

  assign accept_first = accept.accept == (message_map.valid && message_map.first) &&
      (!accept.accept || accept.context_id == message_map.context_id);

  kw_fv_assert accept_is_first_slot (
      .clk   (clk),
      .enable(reset_n),
      .holds (accept_first)
  );

  kw_fv_assert accept_takes_active (
      .clk   (clk),
      .enable(reset_n),
      .holds (accept_context)
  );

  kw_fv_assert first_slot_takes_active (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_context)
  );

  kw_fv_assert split_keeps_context (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_same_message)
  );

  kw_fv_assert split_sequence_step (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_sequence_steps)
  );

  // The E2 slot is the E1 message map one cycle on, from a beat transferred at E0
  logic slot_from_beat;
  logic slot_from_split;

  assign slot_from_beat = !slot_extract.valid || beat_history[SlotDelay];
  assign slot_from_split = slot_extract.valid == split_q.valid && (!slot_extract.valid ||
      (slot_extract.first == split_q.first && slot_extract.last == split_q.last &&
       slot_extract.context_id == split_q.context_id &&
       slot_extract.message_sequence == split_q.message_sequence &&
       slot_extract.parity == split_q.parity && slot_extract.tag == split_q.tag &&
       slot_extract.swap == split_q.swap && slot_extract.no_model == split_q.no_model));

  kw_fv_assert slot_three_after_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (slot_from_beat)
  );

  kw_fv_assert slot_carries_split (
      .clk   (clk),
      .enable(reset_n),
      .holds (slot_from_split)
  );

  // Marks only on valid slots, a trigger is an outcome, parity is sequence bit 0
  logic marks_need_slot;
  logic split_parity;
  logic parity_of_sequence;

  assign marks_need_slot = (slot_extract.valid || !(slot_extract.first || slot_extract.last ||
      slot_extract.outcome || slot_extract.trigger)) && (!slot_extract.trigger || slot_extract.outcome);
  assign split_parity = message_map.parity == message_map.message_sequence[0];
  assign parity_of_sequence = !slot_extract.valid ||
      slot_extract.parity == slot_extract.message_sequence[0];

  kw_fv_assert marks_on_valid_slots (
      .clk   (clk),
      .enable(reset_n),
      .holds (marks_need_slot)
  );

  kw_fv_assert split_parity_is_sequence_bit (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_parity)
  );

  kw_fv_assert parity_is_sequence_bit (
      .clk   (clk),
      .enable(reset_n),
      .holds (parity_of_sequence)
  );

  // Reach a triggered outcome and a message of context 1
  kw_fv_cover reach_trigger (
      .clk   (clk),
      .enable(reset_n),
      .holds (slot_extract.valid && slot_extract.outcome && slot_extract.trigger)
  );

  kw_fv_cover reach_context_one (
      .clk   (clk),
      .enable(reset_n),
      .holds (message_map.valid && message_map.first && message_map.context_id)
  );

endmodule

bind kw_top kw_fv_frontend #(
    .CFG(CFG)
) u_fv_frontend (
    .clk          (clk),
    .rst_n        (rst_n),
    .reset_n      (reset_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .context_state(context_state),
    .message_map  (message_map),
    .accept       (accept),
    .slot_extract (slot_extract)
);
