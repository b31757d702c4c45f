// Top-level properties

module kw_props
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG
) (
    clk,
    reset_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
    s_axis_tuser,
    context_state,
    shadow_write,
    accept,
    retire,
    controller_state,
    inflight_even,
    inflight_odd,
    message_map,
    slot_extract,
    slot_instcam,
    slot_state,
    slot_feature,
    slot_binner,
    slot_leaf,
    slot_tree,
    feature_context,
    m_dec_valid,
    m_dec_data,
    count_align,
    record_due,
    retract_due
);

  `include "kw_types.svh"

  // Each property reads only a few fields of the structs and of the record.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned CountWidth = 8;
  localparam logic [CountWidth-1:0] CountMax = '1;
  localparam int unsigned SettleCycles = 11;

  input logic clk;
  input logic reset_n;

  // Beats at E0
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic s_axis_tlast;
  input logic [TimestampWidth-1:0] s_axis_tuser;

  // Context controller
  input ctxs_t context_state;
  input shw_t shadow_write;
  input acc_t accept;
  input ret_t retire;
  input kw_ctx_state_e controller_state;
  input logic [CountWidth-1:0] inflight_even;
  input logic [CountWidth-1:0] inflight_odd;

  // Message map at E1 and the slot at every stage, E2 to E8
  input split_t message_map;
  input slot_t slot_extract;
  input slot_t slot_instcam;
  input slot_t slot_state;
  input slot_t slot_feature;
  input slot_t slot_binner;
  input slot_t slot_leaf;
  input slot_t slot_tree;
  input logic feature_context;

  // Port register and counter events at E9
  input logic m_dec_valid;
  input logic [RecordWidth-1:0] m_dec_data;
  input cnt_align_t count_align;
  input logic record_due;
  input logic retract_due;

  // Slot fields that every stage passes on unchanged
  typedef struct packed {
    logic                     valid;
    logic                     first;
    logic                     last;
    logic                     outcome;
    logic                     trigger;
    logic [SequenceWidth-1:0] message_sequence;
    logic                     context_id;
    logic                     parity;
    logic [TagWidth-1:0]      tag;
    logic                     swap;
    logic                     no_model;
    logic                     unknown_type;
  } control_t;

  function automatic control_t control_of(input slot_t slot);
    control_t control;
    control.valid            = slot.valid;
    control.first            = slot.first;
    control.last             = slot.last;
    control.outcome          = slot.outcome;
    control.trigger          = slot.trigger;
    control.message_sequence = slot.message_sequence;
    control.context_id       = slot.context_id;
    control.parity           = slot.parity;
    control.tag              = slot.tag;
    control.swap             = slot.swap;
    control.no_model         = slot.no_model;
    control.unknown_type     = slot.unknown_type;
    return control;
  endfunction

  // Count cycles since reset, so that no history reaches back into it
  logic [3:0] settle_q;
  logic       settled;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) settle_q <= '0;
    else if (!settled) settle_q <= settle_q + 1'b1;
  end

  assign settled = settle_q == 4'(SettleCycles);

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

  // Track the open message and the latest outcome at E2
  logic                         open_q;
  logic                         outcome_seen_q;
  control_t                     open_slot_q;
  logic                         outcome_any_q;
  logic     [SequenceWidth-1:0] outcome_sequence_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      open_q             <= 1'b0;
      outcome_seen_q     <= 1'b0;
      open_slot_q        <= '0;
      outcome_any_q      <= 1'b0;
      outcome_sequence_q <= '0;
    end else begin
      if (slot_extract.valid) begin
        open_q <= !slot_extract.last;
        outcome_seen_q <= !slot_extract.last &&
            (slot_extract.outcome || (outcome_seen_q && !slot_extract.first));
        if (slot_extract.first) open_slot_q <= control_of(slot_extract);
      end
      if (slot_extract.valid && slot_extract.outcome) begin
        outcome_any_q      <= 1'b1;
        outcome_sequence_q <= slot_extract.message_sequence;
      end
    end
  end

  // Count each context's messages from the acceptance and retirement reports
  logic [1:0][CountWidth-1:0] count_q;

  for (genvar c = 0; c < 2; c++) begin : g_count
    logic add;
    logic remove;

    assign add = accept.accept && accept.context_id == 1'(c);
    assign remove = retire.retire && retire.context_id == 1'(c);

    always_ff @(posedge clk or negedge reset_n) begin
      if (!reset_n) count_q[c] <= '0;
      else count_q[c] <= count_q[c] + CountWidth'(add) - CountWidth'(remove);
    end
  end

  // Port events at E9
  kw_record_t                     record;
  logic                           outcome_record;
  logic                           retract_record;
  logic       [              2:0] events;
  logic       [SequenceWidth-1:0] tree_sequence_q;
  logic       [SequenceWidth-1:0] resolved_sequence;
  logic                           resolved_any_q;
  logic       [SequenceWidth-1:0] resolved_sequence_q;

  assign record = kw_record_t'(m_dec_data);
  assign outcome_record = m_dec_valid && record.kind != KIND_RETRACT;
  assign retract_record = m_dec_valid && record.kind == KIND_RETRACT;
  assign events = 3'(count_align.no_model) + 3'(count_align.unknown_type) +
      3'(count_align.no_key) + 3'(count_align.cam_miss) + 3'(count_align.fcs) + 3'(outcome_record);
  assign resolved_sequence = outcome_record ? record.message_sequence : tree_sequence_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      tree_sequence_q     <= '0;
      resolved_any_q      <= 1'b0;
      resolved_sequence_q <= '0;
    end else begin
      tree_sequence_q <= slot_tree.message_sequence;
      if (events != '0) begin
        resolved_any_q      <= 1'b1;
        resolved_sequence_q <= resolved_sequence;
      end
    end
  end

  // Number the frames on s_axis and delay the number of each beat to the port edge
  localparam int unsigned FrameWidth = 32;

  logic [FrameWidth-1:0] frame_q;
  logic [CFG.latency:1][FrameWidth-1:0] frame_history;
  logic record_seen_q;
  logic [FrameWidth-1:0] record_frame_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      frame_q        <= '0;
      frame_history  <= '0;
      record_seen_q  <= 1'b0;
      record_frame_q <= '0;
    end else begin
      if (s_axis_tvalid && s_axis_tready && s_axis_tlast) frame_q <= frame_q + 1'b1;
      frame_history <= {frame_history[CFG.latency-1:1], frame_q};
      if (outcome_record) begin
        record_seen_q  <= 1'b1;
        record_frame_q <= frame_history[CFG.latency];
      end
    end
  end

  // Fixed latency
  a_latency_outcome :
  assert property (@(posedge clk) disable iff (!reset_n)
                   slot_extract.valid && slot_extract.outcome |-> ##7 events == 3'd1)
  else $error("kw_props: an outcome event did not resolve exactly 7 cycles after E2");

  a_latency_record :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) outcome_record |-> $past(
      slot_extract.valid && slot_extract.outcome, 7
  ) && record.message_sequence == $past(
      slot_extract.message_sequence, 7
  ))
  else $error("kw_props: a record left without its outcome event 7 cycles before");

  a_latency_nothing_else :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) events != '0 |-> $past(
      slot_extract.valid && slot_extract.outcome, 7
  ))
  else $error("kw_props: a record or drop without an outcome event");

  a_latency_port :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) outcome_record |-> $past(
      s_axis_tvalid && s_axis_tready, CFG.latency
  ))
  else $error("kw_props: a record left without a beat transferred L cycles before");

  a_retract_at_e4 :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) retract_record |-> $past(
      s_axis_tvalid && s_axis_tready && s_axis_tlast && s_axis_tuser[0], 4
  ))
  else $error("kw_props: a retract not 4 cycles after an errored last beat");

  a_retract_when_sent :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) retract_record == ($past(
      s_axis_tvalid && s_axis_tready && s_axis_tlast && s_axis_tuser[0], 4
  ) && record_seen_q && record_frame_q == frame_history[4]))
  else $error("kw_props: a retract missing, or without a record of its errored frame");

  a_one_port_event :
  assert property (@(posedge clk) disable iff (!reset_n) !(record_due && retract_due))
  else $error("kw_props: a record and a retract due at one edge");

  // Front end
  a_slot_three_after_beat :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) slot_extract.valid |-> $past(
      s_axis_tvalid && s_axis_tready, 3
  ))
  else $error("kw_props: an E2 slot without a beat 3 cycles before");

  a_slot_carries_split :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) slot_extract.valid == $past(
      message_map.valid
  ) && (!slot_extract.valid || (slot_extract.first == $past(
      message_map.first
  ) && slot_extract.last == $past(
      message_map.last
  ) && slot_extract.context_id == $past(
      message_map.context_id
  ) && slot_extract.message_sequence == $past(
      message_map.message_sequence
  ) && slot_extract.parity == $past(
      message_map.parity
  ) && slot_extract.tag == $past(
      message_map.tag
  ) && slot_extract.swap == $past(
      message_map.swap
  ) && slot_extract.no_model == $past(
      message_map.no_model
  ))))
  else $error("kw_props: the E2 slot differs from the message map");

  a_marks_on_valid_slots :
  assert property (@(posedge clk) disable iff (!reset_n)
      (slot_extract.first || slot_extract.last || slot_extract.outcome || slot_extract.trigger) |->
      slot_extract.valid && (!slot_extract.trigger || slot_extract.outcome))
  else $error("kw_props: slot marks without a valid slot");

  a_first_slot_opens :
  assert property (@(posedge clk) disable iff (!reset_n)
      slot_extract.valid |-> slot_extract.first == !open_q)
  else $error("kw_props: first marker does not match the open message");

  a_slots_share_message :
  assert property (@(posedge clk) disable iff (!reset_n)
      slot_extract.valid && !slot_extract.first |->
      slot_extract.message_sequence == open_slot_q.message_sequence &&
      slot_extract.context_id == open_slot_q.context_id &&
      slot_extract.tag == open_slot_q.tag && slot_extract.swap == open_slot_q.swap &&
      slot_extract.no_model == open_slot_q.no_model &&
      slot_extract.unknown_type == open_slot_q.unknown_type)
  else $error("kw_props: a slot differs from its message's first slot");

  a_parity_is_sequence_bit :
  assert property (@(posedge clk) disable iff (!reset_n)
      slot_extract.valid |-> slot_extract.parity == slot_extract.message_sequence[0])
  else $error("kw_props: slot parity is not sequence bit 0");

  a_one_outcome_per_message :
  assert property (@(posedge clk) disable iff (!reset_n)
      slot_extract.valid && slot_extract.outcome && !slot_extract.first |-> !outcome_seen_q)
  else $error("kw_props: a second outcome in one message");

  a_outcome_by_last_slot :
  assert property (@(posedge clk) disable iff (!reset_n) slot_extract.valid && slot_extract.last |->
      slot_extract.outcome || (!slot_extract.first && outcome_seen_q))
  else $error("kw_props: a message ended without an outcome");

  a_outcome_sequence_step :
  assert property (@(posedge clk) disable iff (!reset_n)
      slot_extract.valid && slot_extract.outcome && outcome_any_q |->
      slot_extract.message_sequence == outcome_sequence_q + 1'b1)
  else $error("kw_props: outcome events skip or repeat a sequence number");

  // Context fixed at acceptance
  a_accept_takes_active :
  assert property (@(posedge clk) disable iff (!reset_n || !settled)
      accept.accept |-> accept.context_id == $past(
      context_state.active
  ))
  else $error("kw_props: acceptance report with another context");

  a_first_slot_takes_active :
  assert property (@(posedge clk) disable iff (!reset_n || !settled)
      message_map.valid && message_map.first |->
      message_map.context_id == $past(
      context_state.active
  ))
  else $error("kw_props: a message did not take the active context at acceptance");

  a_accept_is_first_slot :
  assert property (@(posedge clk) disable iff (!reset_n)
      accept.accept == (message_map.valid && message_map.first) &&
      (!accept.accept || accept.context_id == message_map.context_id))
  else $error("kw_props: acceptance report differs from the first slot");

  a_next_sequence_in_step :
  assert property (@(posedge clk) disable iff (!reset_n) message_map.valid && message_map.first ?
      accept.next_sequence == message_map.message_sequence + 1'b1 :
      !split_seen_q || accept.next_sequence == split_sequence_q + 1'b1)
  else $error("kw_props: next sequence number out of step with the last acceptance");

  a_split_keeps_context :
  assert property (@(posedge clk) disable iff (!reset_n)
      !message_map.first && split_seen_q |->
      message_map.context_id == split_context_q &&
      message_map.message_sequence == split_sequence_q)
  else $error("kw_props: a message changed context or sequence after acceptance");

  a_split_slot_after_accept :
  assert property (@(posedge clk) disable iff (!reset_n)
      message_map.valid && !message_map.first |-> split_open_q)
  else $error("kw_props: a message map slot outside an accepted message");

  a_split_parity_is_sequence_bit :
  assert property (@(posedge clk) disable iff (!reset_n)
      message_map.parity == message_map.message_sequence[0])
  else $error("kw_props: message map parity is not sequence bit 0");

  a_split_sequence_step :
  assert property (@(posedge clk) disable iff (!reset_n)
      message_map.valid && message_map.first && split_seen_q |->
      message_map.message_sequence == split_sequence_q + 1'b1)
  else $error("kw_props: accepted messages skip or repeat a sequence number");

  a_slot_at_instcam :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) slot_instcam.valid == $past(
      slot_extract.valid, 1
  ) && (!slot_instcam.valid || control_of(
      slot_instcam
  ) == $past(
      control_of(slot_extract), 1
  )))
  else $error("kw_props: kw_instcam changed the slot");

  a_slot_at_state :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) slot_state.valid == $past(
      slot_extract.valid, 2
  ) && (!slot_state.valid || control_of(
      slot_state
  ) == $past(
      control_of(slot_extract), 2
  )))
  else $error("kw_props: kw_state changed the slot");

  a_slot_at_feature :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) slot_feature.valid == $past(
      slot_extract.valid, 3
  ) && (!slot_feature.valid || control_of(
      slot_feature
  ) == $past(
      control_of(slot_extract), 3
  )))
  else $error("kw_props: kw_feature changed the slot");

  a_slot_at_binner :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) slot_binner.valid == $past(
      slot_extract.valid, 4
  ) && (!slot_binner.valid || control_of(
      slot_binner
  ) == $past(
      control_of(slot_extract), 4
  )))
  else $error("kw_props: kw_binner changed the slot");

  a_slot_at_leaves :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) slot_leaf.valid == $past(
      slot_extract.valid, 5
  ) && (!slot_leaf.valid || control_of(
      slot_leaf
  ) == $past(
      control_of(slot_extract), 5
  )))
  else $error("kw_props: kw_tree changed the slot at E7");

  a_slot_at_sum :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) slot_tree.valid == $past(
      slot_extract.valid, 6
  ) && (!slot_tree.valid || control_of(
      slot_tree
  ) == $past(
      control_of(slot_extract), 6
  )))
  else $error("kw_props: kw_tree changed the slot at E8");

  a_feature_context_select :
  assert property (@(posedge clk) disable iff (!reset_n)
      slot_instcam.valid |-> feature_context == slot_instcam.context_id)
  else $error("kw_props: kw_feature selects another context at E3");

  a_record_context_id :
  assert property (@(posedge clk) disable iff (!reset_n || !settled)
      outcome_record |-> record.context_id == $past(
      slot_extract.context_id, 7
  ))
  else $error("kw_props: a record carries another context than its message");

  a_retire_with_last_slot :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) retire.retire == $past(
      slot_extract.valid && slot_extract.last, 7
  ) && (!retire.retire || retire.context_id == $past(
      slot_extract.context_id, 7
  )))
  else $error("kw_props: a retirement not 7 cycles after the message's last slot at E2");

  // Ordering
  a_sequence_order :
  assert property (@(posedge clk) disable iff (!reset_n) events != '0 && resolved_any_q |->
      resolved_sequence == resolved_sequence_q + 1'b1)
  else $error("kw_props: outcomes resolved out of sequence order");

  a_sequence_in_step :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) resolved_any_q == $past(
      outcome_any_q, 7
  ) && (!resolved_any_q || resolved_sequence_q == $past(
      outcome_sequence_q, 7
  )))
  else $error("kw_props: latest resolved sequence out of step with the latest outcome");

  // Shadow writes and message accounting
  a_accept_room :
  assert property (@(posedge clk) disable iff (!reset_n)
      accept.accept |-> count_q[accept.context_id] != CountMax)
  else $error("kw_props: too many messages in flight");

  a_retire_accepted :
  assert property (@(posedge clk) disable iff (!reset_n)
      retire.retire |-> count_q[retire.context_id] != '0)
  else $error("kw_props: a retirement without an accepted message");

  a_inflight_counts :
  assert property (@(posedge clk) disable iff (!reset_n)
      inflight_even == count_q[0] && inflight_odd == count_q[1])
  else $error("kw_props: kw_ctx in-flight counts differ from the reports");

  a_old_context_drained :
  assert property (@(posedge clk) disable iff (!reset_n) controller_state == CTX_DRAINING ||
      ((controller_state == CTX_IDLE || controller_state == CTX_SCANNING) &&
       count_q[!context_state.active] == '0))
  else $error("kw_props: the inactive context has messages in flight outside draining");

  a_shadow_write_inactive :
  assert property (@(posedge clk) disable iff (!reset_n)
      shadow_write.valid |-> shadow_write.copy != context_state.active)
  else $error("kw_props: shadow write to the active copy");

  a_shadow_write_drained :
  assert property (@(posedge clk) disable iff (!reset_n)
      shadow_write.valid |-> count_q[shadow_write.copy] == '0)
  else $error("kw_props: shadow write to a copy with messages in flight");

  a_shadow_write_idle_copy :
  assert property (@(posedge clk) disable iff (!reset_n) shadow_write.valid |->
      !(split_open_q && split_context_q == shadow_write.copy) &&
      !(message_map.valid && message_map.context_id == shadow_write.copy) &&
      !(open_q && open_slot_q.context_id == shadow_write.copy))
  else $error("kw_props: shadow write to the copy of an open message");

  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind kw_top kw_props #(
    .CFG(CFG)
) u_props (
    .clk             (clk),
    .reset_n         (reset_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tlast    (s_axis_tlast),
    .s_axis_tuser    (s_axis_tuser),
    .context_state   (context_state),
    .shadow_write    (shadow_write),
    .accept          (accept),
    .retire          (retire),
    .controller_state(u_ctx.state),
    .inflight_even   (u_ctx.inflight[0]),
    .inflight_odd    (u_ctx.inflight[1]),
    .message_map     (message_map),
    .slot_extract    (slot_extract),
    .slot_instcam    (slot_instcam),
    .slot_state      (slot_state),
    .slot_feature    (slot_feature),
    .slot_binner     (slot_binner),
    .slot_leaf       (u_tree.slot_leaf_q),
    .slot_tree       (slot_tree),
    .feature_context (u_feature.context_e3),
    .m_dec_valid     (m_dec_valid),
    .m_dec_data      (m_dec_data),
    .count_align     (count_align),
    .record_due      (u_align.record_valid),
    .retract_due     (u_align.retract_valid)
);
