// Message structure proof harness

module kw_fv_messages
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG
) (
    clk,
    rst_n,
    reset_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
    context_state,
    shadow_write,
    ingress_first,
    ingress_live,
    ingress_start,
    ingress_end_count,
    split_phase,
    split_lookup,
    split_offset,
    message_map,
    accept,
    trigger_finish,
    trigger_enable,
    type_unknown,
    slot_extract
);

  `include "kw_types.svh"

  localparam int unsigned MessageOffsetWidth = DescOffsetWidth + 1;
  localparam logic [MessageOffsetWidth-1:0] MaxOffset = '1;
  localparam logic [MessageOffsetWidth-1:0] LastFinish =
      MessageOffsetWidth'((1 << DescOffsetWidth) - 1 + 7);
  localparam logic [1:0] PhaseIdle = 2'd0;
  localparam logic [1:0] PhaseMessage = 2'd2;

  input logic clk;
  input logic rst_n;
  input logic reset_n;

  // Beats at E0
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic s_axis_tlast;

  // Context controller outputs, free in this proof
  input ctxs_t context_state;
  input shw_t shadow_write;

  // Frame position inside kw_ingress
  input logic ingress_first;
  input logic ingress_live;
  input logic ingress_start;
  input logic [$clog2(BeatBytes):0] ingress_end_count;

  // Delineation state of kw_msgsplit, its message map at E1 and its acceptance report
  input logic [1:0] split_phase;
  input logic split_lookup;
  input logic [MessageOffsetWidth-1:0] split_offset;
  input split_t message_map;
  input acc_t accept;

  // Type entry of the E1 slot in kw_extract, and the slot at E2
  input logic [MessageOffsetWidth-1:0] trigger_finish;
  input logic trigger_enable;
  input logic type_unknown;
  input slot_t slot_extract;

  kw_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  function automatic logic [MessageOffsetWidth-1:0] next_offset(
      input logic [MessageOffsetWidth-1:0] offset);
    return offset > MaxOffset - MessageOffsetWidth'(BeatBytes) ? MaxOffset :
        offset + MessageOffsetWidth'(BeatBytes);
  endfunction

  // Take trigger ends that a shadow write can store, an 8-bit offset plus at most 7
  logic finish_written;

  assign finish_written = !message_map.valid || message_map.no_model || type_unknown ||
      !trigger_enable || trigger_finish <= LastFinish;

  kw_fv_assume assume_finish_written (
      .clk   (clk),
      .enable(reset_n),
      .holds (finish_written)
  );

  // Track the open message at E1 with its trigger descriptor and the offset of its latest slot
  logic                          split_open_q;
  logic                          split_context_q;
  logic [     SequenceWidth-1:0] split_sequence_q;
  logic                          split_seen_q;
  logic [MessageOffsetWidth-1:0] split_offset_q;
  logic [MessageOffsetWidth-1:0] split_finish_q;
  logic                          split_enable_q;
  logic                          split_unknown_q;
  logic                          in_message_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      split_open_q     <= 1'b0;
      split_context_q  <= 1'b0;
      split_sequence_q <= '0;
      split_seen_q     <= 1'b0;
      split_offset_q   <= '0;
      split_finish_q   <= '0;
      split_enable_q   <= 1'b0;
      split_unknown_q  <= 1'b0;
      in_message_q     <= 1'b0;
    end else begin
      if (message_map.valid) begin
        split_open_q   <= !message_map.last;
        split_offset_q <= message_map.offset;
        if (message_map.first) begin
          split_context_q  <= message_map.context_id;
          split_sequence_q <= message_map.message_sequence;
          split_seen_q     <= 1'b1;
          split_finish_q   <= trigger_finish;
          split_enable_q   <= trigger_enable;
          split_unknown_q  <= type_unknown;
        end
      end
      in_message_q <= split_phase == PhaseMessage && !split_lookup;
    end
  end

  // Delay the offset and trigger descriptor of each E1 slot to E2
  logic [MessageOffsetWidth-1:0] slot_offset_q;
  logic [MessageOffsetWidth-1:0] slot_finish_q;
  logic                          slot_enable_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      slot_offset_q <= '0;
      slot_finish_q <= '0;
      slot_enable_q <= 1'b0;
    end else begin
      slot_offset_q <= message_map.offset;
      slot_finish_q <= trigger_finish;
      slot_enable_q <= trigger_enable;
    end
  end

  // Track the open message at E2
  logic                          open_q;
  logic                          outcome_seen_q;
  logic                          open_context_q;
  logic [     SequenceWidth-1:0] open_sequence_q;
  logic [          TagWidth-1:0] open_tag_q;
  logic                          open_swap_q;
  logic                          open_no_model_q;
  logic                          open_unknown_q;
  logic                          outcome_any_q;
  logic [     SequenceWidth-1:0] outcome_sequence_q;
  logic [MessageOffsetWidth-1:0] open_offset_q;
  logic [MessageOffsetWidth-1:0] open_finish_q;
  logic                          open_enable_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      open_offset_q <= '0;
      open_finish_q <= '0;
      open_enable_q <= 1'b0;
    end else if (slot_extract.valid) begin
      open_offset_q <= slot_offset_q;
      if (slot_extract.first) begin
        open_finish_q <= slot_finish_q;
        open_enable_q <= slot_enable_q;
      end
    end
  end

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

  // Keep the payload inside its frame and its end inside a beat, and an open header or message
  // inside the payload
  logic ingress_open;
  logic split_live;
  logic end_in_beat;

  assign ingress_open = (!ingress_live && !ingress_start) || !ingress_first;
  assign split_live   = (split_phase == PhaseIdle && !split_lookup) || ingress_live;
  assign end_in_beat  = ingress_end_count <= ($clog2(BeatBytes) + 1)'(BeatBytes);

  kw_fv_assert ingress_payload_in_frame (
      .clk   (clk),
      .enable(reset_n),
      .holds (ingress_open)
  );

  kw_fv_assert ingress_end_in_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (end_in_beat)
  );

  kw_fv_assert split_inside_payload (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_live)
  );

  // A message stays open at E1 exactly while kw_msgsplit is inside it, and at E2 one cycle later
  logic split_open_next;
  logic split_in_message;
  logic split_context;
  logic open_after_split;

  assign split_open_next = message_map.valid ? !message_map.last : split_open_q;
  assign split_in_message = split_open_next == (split_phase == PhaseMessage && !split_lookup);
  assign split_context = message_map.first || !split_seen_q ||
      (message_map.context_id == split_context_q &&
       message_map.message_sequence == split_sequence_q);
  assign open_after_split = split_open_q == (slot_extract.valid ? !slot_extract.last : open_q) &&
      split_offset_q == (slot_extract.valid ? slot_offset_q : open_offset_q);

  kw_fv_assert split_open_message (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_in_message)
  );

  kw_fv_assert split_keeps_context (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_context)
  );

  kw_fv_assert open_follows_split (
      .clk   (clk),
      .enable(reset_n),
      .holds (open_after_split)
  );

  // The E2 message has the fields of the E1 message while neither stage starts another
  logic open_same;

  assign open_same = message_map.first || slot_extract.first ||
      (open_sequence_q == message_map.message_sequence &&
       open_context_q == message_map.context_id && open_tag_q == message_map.tag &&
       open_swap_q == message_map.swap && open_no_model_q == message_map.no_model &&
       open_unknown_q == (!message_map.no_model && split_unknown_q) &&
       open_finish_q == split_finish_q && open_enable_q == split_enable_q);

  kw_fv_assert open_matches_split (
      .clk   (clk),
      .enable(reset_n),
      .holds (open_same)
  );

  // A message keeps its type entry, and its slots step through it a beat at a time
  logic entry_held;
  logic split_offset_step;
  logic split_offset_ahead;

  assign entry_held = !in_message_q || (trigger_finish == split_finish_q &&
      trigger_enable == split_enable_q && type_unknown == split_unknown_q);
  assign split_offset_step = !message_map.valid || message_map.first ||
      message_map.offset == next_offset(
      split_offset_q
  );
  assign split_offset_ahead = split_phase != PhaseMessage || split_lookup ||
      split_offset == next_offset(
      message_map.valid ? message_map.offset : split_offset_q
  );

  kw_fv_assert split_entry_held (
      .clk   (clk),
      .enable(reset_n),
      .holds (entry_held)
  );

  kw_fv_assert split_offset_steps (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_offset_step)
  );

  kw_fv_assert split_offset_next (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_offset_ahead)
  );

  // Place the trigger of an open message past its latest slot until its outcome, and not after
  logic                        open_trigger;
  logic [MessageOffsetWidth:0] open_window_end;
  logic                        trigger_ahead;

  assign open_trigger = !open_no_model_q && !open_unknown_q && open_enable_q;
  assign open_window_end = {1'b0, open_offset_q} + (MessageOffsetWidth + 1)'(BeatBytes);
  assign trigger_ahead = !open_q || (outcome_seen_q ?
      open_trigger && {1'b0, open_finish_q} < open_window_end :
      !open_trigger || {1'b0, open_finish_q} >= open_window_end);

  kw_fv_assert open_trigger_place (
      .clk   (clk),
      .enable(reset_n),
      .holds (trigger_ahead)
  );

  // Every accepted message without an outcome is new at E1, new at E2, or open at E2
  logic [SequenceWidth-1:0] pending;
  logic                     pending_count;
  logic                     open_sequence;
  logic                     split_sequence;

  assign pending = SequenceWidth'(message_map.first) + SequenceWidth'(slot_extract.first) +
      SequenceWidth'(open_q && !outcome_seen_q);
  assign pending_count = outcome_any_q ?
      accept.next_sequence - 1'b1 - outcome_sequence_q == pending :
      accept.next_sequence == pending;
  assign open_sequence = !open_q ||
      open_sequence_q == accept.next_sequence - 1'b1 - SequenceWidth'(message_map.first);
  assign split_sequence = message_map.valid && message_map.first ?
      accept.next_sequence == message_map.message_sequence + 1'b1 :
      !split_seen_q || accept.next_sequence == split_sequence_q + 1'b1;

  kw_fv_assert outcome_pending (
      .clk   (clk),
      .enable(reset_n),
      .holds (pending_count)
  );

  kw_fv_assert open_sequence_latest (
      .clk   (clk),
      .enable(reset_n),
      .holds (open_sequence)
  );

  kw_fv_assert next_sequence_in_step (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_sequence)
  );

  // Reach a flagged outcome, a trigger after the first slot and the outcome of a second message
  kw_fv_cover reach_flagged (
      .clk   (clk),
      .enable(reset_n),
      .holds (slot_extract.valid && slot_extract.outcome && !slot_extract.trigger)
  );

  kw_fv_cover reach_later_trigger (
      .clk   (clk),
      .enable(reset_n),
      .holds (slot_extract.valid && slot_extract.trigger && !slot_extract.first)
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
    .clk              (clk),
    .rst_n            (rst_n),
    .reset_n          (reset_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tlast     (s_axis_tlast),
    .context_state    (context_state),
    .shadow_write     (shadow_write),
    .ingress_first    (u_ingress_a.first_q),
    .ingress_live     (u_ingress_a.live_q),
    .ingress_start    (u_ingress_a.start_q),
    .ingress_end_count(u_ingress_a.end_count_q),
    .split_phase      (u_msgsplit.phase_q),
    .split_lookup     (u_msgsplit.lookup_q),
    .split_offset     (u_msgsplit.offset_q),
    .message_map      (message_map),
    .accept           (accept),
    .trigger_finish   (u_extract.trigger_desc.finish),
    .trigger_enable   (u_extract.trigger_desc.enable),
    .type_unknown     (u_extract.slot_entry.unknown),
    .slot_extract     (slot_extract)
);
