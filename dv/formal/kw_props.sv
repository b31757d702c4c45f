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
    line_enable,
    ingress_first,
    ingress_live,
    ingress_start,
    ingress_end_count,
    ingress_tag,
    frame_status,
    context_state,
    context_request,
    context_response,
    shadow_write,
    readback_request,
    readback_late,
    accept,
    retire,
    controller_state,
    inflight_even,
    inflight_odd,
    shadow_read_stage,
    fetch_active,
    fetch_group,
    scan_start,
    request_scan,
    scan_flight,
    beat_valid,
    scan_done,
    cam_commit,
    cam_commit_copies,
    split_phase,
    split_lookup,
    split_offset,
    message_map,
    trigger_finish,
    trigger_enable,
    type_unknown,
    slot_extract,
    slot_instcam,
    slot_state,
    slot_feature,
    slot_binner,
    slot_leaf,
    slot_tree,
    feature_context,
    map_context,
    lane_context,
    tree_slot,
    m_dec_valid,
    m_dec_data,
    count_align,
    record_due,
    retract_due,
    align_errored,
    align_sent,
    align_error_valid,
    align_error_tag
);

  `include "kw_types.svh"

  // Each property reads only a few fields of the structs and of the record.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned CountWidth = 8;
  localparam logic [CountWidth-1:0] CountMax = '1;
  localparam int unsigned SettleCycles = 11;
  localparam int unsigned Tags = 1 << TagWidth;
  localparam logic [1:0] PhaseIdle = 2'd0;
  localparam logic [1:0] PhaseMessage = 2'd2;
  localparam int unsigned MessageOffsetWidth = DescOffsetWidth + 1;
  localparam logic [MessageOffsetWidth-1:0] MaxOffset = '1;
  localparam logic [MessageOffsetWidth-1:0] LastFinish =
      MessageOffsetWidth'((1 << DescOffsetWidth) - 1 + 7);
  localparam int unsigned LateStages = ReadbackLatency - 1;
  localparam int unsigned ResponseCycles = ReadbackLatency + 2;
  localparam int unsigned ShadowWriteEdges = 2;
  localparam int unsigned AgeWidth = 4;
  localparam int unsigned LastGroup = ImageWords / 4 - 1;

  input logic clk;
  input logic reset_n;

  // Beats at E0
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic s_axis_tlast;
  input logic [TimestampWidth-1:0] s_axis_tuser;

  // Line enables
  input logic [Lines-1:0] line_enable;

  // Frame position and tag inside kw_ingress, and its frame status
  input logic ingress_first;
  input logic ingress_live;
  input logic ingress_start;
  input logic [$clog2(BeatBytes):0] ingress_end_count;
  input logic [TagWidth-1:0] ingress_tag;
  input frame_t frame_status;

  // Context controller
  input ctxs_t context_state;
  input regq_t context_request;
  input regd_t context_response;
  input shw_t shadow_write;
  input rbq_t readback_request;
  input rbq_t readback_late;
  input acc_t accept;
  input ret_t retire;
  input kw_ctx_state_e controller_state;
  input logic [CountWidth-1:0] inflight_even;
  input logic [CountWidth-1:0] inflight_odd;
  input logic [ReadbackLatency:0] shadow_read_stage;
  input logic fetch_active;
  input logic [ImageAddrWidth-3:0] fetch_group;
  input logic scan_start;
  input logic request_scan;
  input logic [ReadbackLatency-1:0] scan_flight;
  input logic beat_valid;
  input logic scan_done;

  // CAM commit and its copies
  input commit_t cam_commit;
  input commit_copies_t cam_commit_copies;

  // Delineation state of kw_msgsplit and its message map at E1
  input logic [1:0] split_phase;
  input logic split_lookup;
  input logic [MessageOffsetWidth-1:0] split_offset;
  input split_t message_map;

  // Type entry of the E1 slot in kw_extract
  input logic [MessageOffsetWidth-1:0] trigger_finish;
  input logic trigger_enable;
  input logic type_unknown;

  // Slot at every stage, E2 to E8
  input slot_t slot_extract;
  input slot_t slot_instcam;
  input slot_t slot_state;
  input slot_t slot_feature;
  input slot_t slot_binner;
  input slot_t slot_leaf;
  input slot_t slot_tree;
  input logic feature_context;
  input context_copies_t map_context;
  input context_copies_t lane_context;
  input tslot_bus_t tree_slot;

  // Port register and counter events at E9
  input logic m_dec_valid;
  input logic [RecordWidth-1:0] m_dec_data;
  input cnt_align_t count_align;
  input logic record_due;
  input logic retract_due;

  // Frame table of kw_align
  input logic [Tags-1:0] align_errored;
  input logic [Tags-1:0] align_sent;
  input logic align_error_valid;
  input logic [TagWidth-1:0] align_error_tag;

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

  // The checks that follow frames from s_axis to the merged stream and the port hold while only
  // line A has been enabled since reset, because line A then passes straight through.
  logic line_a_only_q;
  logic port_settled;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) line_a_only_q <= 1'b1;
    else if (line_enable != Lines'(1)) line_a_only_q <= 1'b0;
  end

  assign port_settled = settled && line_a_only_q;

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

  // Track the trigger descriptor and latest slot offset of the open message at E1 and E2
  function automatic logic [MessageOffsetWidth-1:0] next_offset(
      input logic [MessageOffsetWidth-1:0] offset);
    return offset > MaxOffset - MessageOffsetWidth'(BeatBytes) ? MaxOffset :
        offset + MessageOffsetWidth'(BeatBytes);
  endfunction

  logic [MessageOffsetWidth-1:0] split_offset_q;
  logic [MessageOffsetWidth-1:0] split_finish_q;
  logic                          split_enable_q;
  logic                          split_unknown_q;
  logic                          in_message_q;
  logic [MessageOffsetWidth-1:0] slot_offset_q;
  logic [MessageOffsetWidth-1:0] slot_finish_q;
  logic                          slot_enable_q;
  logic [MessageOffsetWidth-1:0] open_offset_q;
  logic [MessageOffsetWidth-1:0] open_finish_q;
  logic                          open_enable_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      split_offset_q  <= '0;
      split_finish_q  <= '0;
      split_enable_q  <= 1'b0;
      split_unknown_q <= 1'b0;
      in_message_q    <= 1'b0;
      slot_offset_q   <= '0;
      slot_finish_q   <= '0;
      slot_enable_q   <= 1'b0;
      open_offset_q   <= '0;
      open_finish_q   <= '0;
      open_enable_q   <= 1'b0;
    end else begin
      if (message_map.valid) split_offset_q <= message_map.offset;
      if (message_map.valid && message_map.first) begin
        split_finish_q  <= trigger_finish;
        split_enable_q  <= trigger_enable;
        split_unknown_q <= type_unknown;
      end
      in_message_q  <= split_phase == PhaseMessage && !split_lookup;
      slot_offset_q <= message_map.offset;
      slot_finish_q <= trigger_finish;
      slot_enable_q <= trigger_enable;
      if (slot_extract.valid) open_offset_q <= slot_offset_q;
      if (slot_extract.valid && slot_extract.first) begin
        open_finish_q <= slot_finish_q;
        open_enable_q <= slot_enable_q;
      end
    end
  end

  logic                        open_trigger;
  logic [MessageOffsetWidth:0] open_window_end;
  logic [   SequenceWidth-1:0] pending;

  assign open_trigger = !open_slot_q.no_model && !open_slot_q.unknown_type && open_enable_q;
  assign open_window_end = {1'b0, open_offset_q} + (MessageOffsetWidth + 1)'(BeatBytes);
  assign pending = SequenceWidth'(message_map.first) + SequenceWidth'(slot_extract.first) +
      SequenceWidth'(open_q && !outcome_seen_q);

  // Every message in flight is open at E1, or has its last slot in a stage or in retirement
  function automatic logic [CountWidth-1:0] last_of(input slot_t slot, input logic context_id);
    return CountWidth'(slot.valid && slot.last && slot.context_id == context_id);
  endfunction

  logic [1:0][CountWidth-1:0] flight;

  for (genvar c = 0; c < 2; c++) begin : g_flight
    assign flight[c] = CountWidth'(split_open_q && split_context_q == 1'(c)) + last_of(
        slot_extract, 1'(c)
    ) + last_of(
        slot_instcam, 1'(c)
    ) + last_of(
        slot_state, 1'(c)
    ) + last_of(
        slot_feature, 1'(c)
    ) + last_of(
        slot_binner, 1'(c)
    ) + last_of(
        slot_leaf, 1'(c)
    ) + last_of(
        slot_tree, 1'(c)
    ) + CountWidth'(retire.retire && retire.context_id == 1'(c));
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

  // Track the open register request of kw_ctx and its age
  logic                request_open_q;
  logic [AgeWidth-1:0] request_age_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      request_open_q <= 1'b0;
      request_age_q  <= '0;
    end else if (context_request.valid) begin
      request_open_q <= 1'b1;
      request_age_q  <= AgeWidth'(1);
    end else if (context_response.valid) begin
      request_open_q <= 1'b0;
    end else if (request_open_q && request_age_q != '1) begin
      request_age_q <= request_age_q + 1'b1;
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

  // Count the frames started on s_axis and delay their first beats to the port edge
  logic                                  transfer;
  logic                                  first_beat;
  logic                                  in_frame_q;
  logic [FrameWidth-1:0]                 started_q;
  logic [ CFG.latency:1]                 first_history;
  logic [           2:1][FrameWidth-1:0] started_history;
  logic                                  frame_recorded_q;
  logic [FrameWidth-1:0]                 align_frame;

  assign transfer   = s_axis_tvalid && s_axis_tready;
  assign first_beat = transfer && !in_frame_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      in_frame_q       <= 1'b0;
      started_q        <= '0;
      first_history    <= '0;
      started_history  <= '0;
      frame_recorded_q <= 1'b0;
    end else begin
      if (transfer) in_frame_q <= !s_axis_tlast;
      if (first_beat) started_q <= started_q + 1'b1;
      first_history   <= {first_history[CFG.latency-1:1], first_beat};
      started_history <= {started_history[1], started_q};
      if (first_history[CFG.latency]) frame_recorded_q <= outcome_record;
      else if (outcome_record) frame_recorded_q <= 1'b1;
    end
  end

  // Frame whose first beat kw_align has seen last
  assign align_frame = started_history[2] - 1'b1;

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
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) outcome_record |-> $past(
      s_axis_tvalid && s_axis_tready, CFG.latency
  ))
  else $error("kw_props: a record left without a beat transferred L cycles before");

  a_retract_at_e4 :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) retract_record |-> $past(
      s_axis_tvalid && s_axis_tready && s_axis_tlast && s_axis_tuser[0], 4
  ))
  else $error("kw_props: a retract not 4 cycles after an errored last beat");

  a_retract_when_sent :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) retract_record == ($past(
      s_axis_tvalid && s_axis_tready && s_axis_tlast && s_axis_tuser[0], 4
  ) && record_seen_q && record_frame_q == frame_history[4]))
  else $error("kw_props: a retract missing, or without a record of its errored frame");

  a_one_port_event :
  assert property (@(posedge clk) disable iff (!reset_n) !(record_due && retract_due))
  else $error("kw_props: a record and a retract due at one edge");

  // Frame tags from the beat to the port
  a_ingress_first_beat :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) ingress_first == !$past(
      in_frame_q
  ))
  else $error("kw_props: kw_ingress expects a first beat inside a frame, or none outside");

  a_ingress_tag_per_frame :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) ingress_tag == TagWidth'($past(
      started_q
  )) - 1'b1)
  else $error("kw_props: kw_ingress tag does not count the frames");

  a_ingress_payload_in_frame :
  assert property (@(posedge clk) disable iff (!reset_n)
      ingress_first |-> !ingress_live && !ingress_start)
  else $error("kw_props: kw_ingress has a live payload outside a frame");

  a_frame_status_pulses :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) frame_status.start == $past(
      first_beat, 2
  ) && frame_status.finish == $past(
      transfer && s_axis_tlast, 2
  ) && frame_status.fcs_error == $past(
      transfer && s_axis_tlast && s_axis_tuser[0], 2
  ))
  else $error("kw_props: frame status not 2 cycles after its beat");

  a_frame_status_tag :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) $past(
      started_q
  ) != '0 |-> frame_status.tag == TagWidth'($past(
      started_q
  )) - 1'b1)
  else $error("kw_props: frame status tag is not the tag of the latest frame");

  a_split_inside_payload :
  assert property (@(posedge clk) disable iff (!reset_n || !line_a_only_q)
      split_phase != PhaseIdle || split_lookup |-> ingress_live)
  else $error("kw_props: kw_msgsplit holds a header or message outside a live payload");

  a_split_message_tag :
  assert property (@(posedge clk) disable iff (!reset_n || !line_a_only_q)
      split_phase == PhaseMessage && !split_lookup |-> message_map.tag == ingress_tag)
  else $error("kw_props: an open message has another tag than its frame");

  a_map_tag_of_beat :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) message_map.valid |-> $past(
      transfer, 2
  ) && message_map.tag == TagWidth'($past(
      frame_q, 2
  )))
  else $error("kw_props: an E1 slot without the tag of its beat's frame");

  a_extract_tag_of_beat :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) slot_extract.valid |-> $past(
      transfer, 3
  ) && slot_extract.tag == TagWidth'($past(
      frame_q, 3
  )))
  else $error("kw_props: an E2 slot without the tag of its beat's frame");

  a_instcam_tag_of_beat :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) slot_instcam.valid |-> $past(
      transfer, 4
  ) && slot_instcam.tag == TagWidth'($past(
      frame_q, 4
  )))
  else $error("kw_props: an E3 slot without the tag of its beat's frame");

  a_state_tag_of_beat :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) slot_state.valid |-> $past(
      transfer, 5
  ) && slot_state.tag == TagWidth'($past(
      frame_q, 5
  )))
  else $error("kw_props: an E4 slot without the tag of its beat's frame");

  a_feature_tag_of_beat :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) slot_feature.valid |-> $past(
      transfer, 6
  ) && slot_feature.tag == TagWidth'($past(
      frame_q, 6
  )))
  else $error("kw_props: an E5 slot without the tag of its beat's frame");

  a_binner_tag_of_beat :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) slot_binner.valid |-> $past(
      transfer, 7
  ) && slot_binner.tag == TagWidth'($past(
      frame_q, 7
  )))
  else $error("kw_props: an E6 slot without the tag of its beat's frame");

  a_leaf_tag_of_beat :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) slot_leaf.valid |-> $past(
      transfer, 8
  ) && slot_leaf.tag == TagWidth'($past(
      frame_q, 8
  )))
  else $error("kw_props: an E7 slot without the tag of its beat's frame");

  a_tree_tag_of_beat :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) slot_tree.valid |-> $past(
      transfer, 9
  ) && slot_tree.tag == TagWidth'($past(
      frame_q, 9
  )))
  else $error("kw_props: an E8 slot without the tag of its beat's frame");

  // Frame table of kw_align
  a_align_error_marked :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled)
      align_error_valid |-> align_errored[align_error_tag] && align_error_tag == TagWidth'($past(
      frame_q, 3
  )))
  else $error("kw_props: an errored frame not marked in kw_align");

  a_align_sent_when_old :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled)
      started_history[2] != '0 && align_sent[TagWidth'(align_frame)] |->
      first_history[CFG.latency-1:3] == '0)
  else $error("kw_props: kw_align marks a record of a frame younger than L");

  a_align_sent_after_start :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled)
      started_history[2] == '0 |-> align_sent == '0)
  else $error("kw_props: kw_align marks a record before the first frame");

  a_align_sent_recorded :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled)
      started_history[2] != '0 && first_history[CFG.latency-1:3] == '0 |->
      align_sent[TagWidth'(align_frame)] == (outcome_record ||
                                            (!first_history[CFG.latency] && frame_recorded_q)))
  else $error("kw_props: kw_align record mark differs from the records on the port");

  // Message structure
  a_ingress_end_in_beat :
  assert property (@(posedge clk) disable iff (!reset_n) ingress_end_count <= ($clog2(
      BeatBytes
  ) + 1)'(BeatBytes))
  else $error("kw_props: kw_ingress payload end past the beat");

  a_finish_written :
  assert property (@(posedge clk) disable iff (!reset_n)
      message_map.valid && !message_map.no_model && !type_unknown && trigger_enable |->
      trigger_finish <= LastFinish)
  else $error("kw_props: a trigger descriptor ends past any offset a shadow write stores");

  a_open_follows_split :
  assert property (@(posedge clk) disable iff (!reset_n)
      split_open_q == (slot_extract.valid ? !slot_extract.last : open_q) &&
      split_offset_q == (slot_extract.valid ? slot_offset_q : open_offset_q))
  else $error("kw_props: the open message at E2 is not the one at E1 a cycle before");

  a_open_matches_split :
  assert property (@(posedge clk) disable iff (!reset_n)
      !message_map.first && !slot_extract.first |->
      open_slot_q.message_sequence == message_map.message_sequence &&
      open_slot_q.context_id == message_map.context_id && open_slot_q.tag == message_map.tag &&
      open_slot_q.swap == message_map.swap && open_slot_q.no_model == message_map.no_model &&
      open_slot_q.unknown_type == (!message_map.no_model && split_unknown_q) &&
      open_finish_q == split_finish_q && open_enable_q == split_enable_q)
  else $error("kw_props: the E2 message differs from the E1 message");

  a_split_entry_held :
  assert property (@(posedge clk) disable iff (!reset_n) in_message_q |->
      trigger_finish == split_finish_q && trigger_enable == split_enable_q &&
      type_unknown == split_unknown_q)
  else $error("kw_props: the type entry changed inside a message");

  a_split_offset_steps :
  assert property (@(posedge clk) disable iff (!reset_n) message_map.valid && !message_map.first |->
      message_map.offset == next_offset(
      split_offset_q
  ))
  else $error("kw_props: a slot offset does not follow the message's previous slot");

  a_split_offset_next :
  assert property (@(posedge clk) disable iff (!reset_n)
      split_phase == PhaseMessage && !split_lookup |->
      split_offset == next_offset(
      message_map.valid ? message_map.offset : split_offset_q
  ))
  else $error("kw_props: kw_msgsplit offset does not follow the message's latest slot");

  a_open_trigger_place :
  assert property (@(posedge clk) disable iff (!reset_n) open_q |-> (outcome_seen_q ?
      open_trigger && {1'b0, open_finish_q} < open_window_end :
      !open_trigger || {1'b0, open_finish_q} >= open_window_end))
  else $error("kw_props: the trigger of an open message is on the wrong side of its latest slot");

  a_outcome_pending :
  assert property (@(posedge clk) disable iff (!reset_n) outcome_any_q ?
      accept.next_sequence - 1'b1 - outcome_sequence_q == pending :
      accept.next_sequence == pending)
  else $error("kw_props: accepted messages without an outcome are not the newest ones");

  a_open_sequence_latest :
  assert property (@(posedge clk) disable iff (!reset_n) open_q |->
      open_slot_q.message_sequence == accept.next_sequence - 1'b1 -
      SequenceWidth'(message_map.first))
  else $error("kw_props: the open E2 message is not the newest accepted");

  // Messages in flight
  a_split_open_message :
  assert property (@(posedge clk) disable iff (!reset_n)
      (message_map.valid ? !message_map.last : split_open_q) ==
      (split_phase == PhaseMessage && !split_lookup))
  else $error("kw_props: the open message at E1 differs from the state of kw_msgsplit");

  a_split_context_held :
  assert property (@(posedge clk) disable iff (!reset_n)
      message_map.first || message_map.context_id == split_context_q)
  else $error("kw_props: a later slot at E1 has another context than its message");

  a_count_in_flight :
  assert property (@(posedge clk) disable iff (!reset_n) count_q == flight)
  else $error("kw_props: messages in flight are not open at E1 or in a stage");

  // Front end
  a_slot_three_after_beat :
  assert property (@(posedge clk) disable iff (!reset_n || !port_settled) slot_extract.valid |-> $past(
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

  for (genvar g = 0; g < ComparatorCopies; g++) begin : g_comparator_copy
    a_map_context_at_state :
    assert property (@(posedge clk) disable iff (!reset_n)
        slot_state.valid |-> map_context[g] == slot_state.context_id)
    else $error("kw_props: map context copy %0d differs from the E4 slot", g);

    a_lane_context_at_feature :
    assert property (@(posedge clk) disable iff (!reset_n)
        slot_feature.valid |-> lane_context[g] == slot_feature.context_id)
    else $error("kw_props: lane context copy %0d differs from the E5 slot", g);
  end

  for (genvar t = 0; t < CFG.trees; t++) begin : g_tree_copy
    a_tree_slot_at_binner :
    assert property (@(posedge clk) disable iff (!reset_n)
        tree_slot[t].valid == slot_binner.valid && tree_slot[t].first == slot_binner.first &&
        tree_slot[t].parity == slot_binner.parity &&
        tree_slot[t].context_id == slot_binner.context_id)
    else $error("kw_props: slot copy of tree %0d differs from the E6 slot", t);
  end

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

  // Register access, readback and scan of kw_ctx
  a_response_after_request :
  assert property (@(posedge clk) disable iff (!reset_n) context_response.valid |-> request_open_q)
  else $error("kw_props: kw_ctx response without an open request");

  a_response_in_time :
  assert property (@(posedge clk) disable iff (!reset_n)
      request_open_q |-> request_age_q <= AgeWidth'(ResponseCycles))
  else $error("kw_props: kw_ctx request open longer than %0d cycles", ResponseCycles);

  a_shadow_read_in_stage :
  assert property (@(posedge clk) disable iff (!reset_n)
      shadow_read_stage == (request_open_q && !context_response.valid ?
      (ReadbackLatency + 1)'(1) << (request_age_q - 1'b1) : '0))
  else $error("kw_props: a shadow read is not in the stage of its age");

  a_readback_late_delay :
  assert property (@(posedge clk) disable iff (!reset_n || !settled) readback_late == $past(
      readback_request, LateStages
  ))
  else
    $error(
        "kw_props: the late readback request is not the request of %0d cycles before", LateStages
    );

  a_readback_after_shadow_write :
  assert property (@(posedge clk) disable iff (!reset_n)
      shadow_write.valid |-> !readback_request.valid [* ShadowWriteEdges])
  else $error("kw_props: readback request within %0d cycles of a shadow write", ShadowWriteEdges);

  a_scan_only_while_scanning :
  assert property (@(posedge clk) disable iff (!reset_n) controller_state != CTX_SCANNING |->
      !scan_start && !fetch_active && !request_scan && scan_flight == '0 && !beat_valid &&
      !scan_done)
  else $error("kw_props: scan activity outside SCANNING");

  a_fetch_while_scanning :
  assert property (@(posedge clk) disable iff (!reset_n) fetch_active |->
      controller_state == CTX_SCANNING && fetch_group <= (ImageAddrWidth - 2)'(LastGroup))
  else $error("kw_props: scan fetch outside SCANNING or past the last group");

  for (genvar g = 0; g < InstrumentCopies; g++) begin : g_commit_copy
    a_commit_copies_agree :
    assert property (@(posedge clk) disable iff (!reset_n) cam_commit_copies[g] == cam_commit)
    else $error("kw_props: CAM commit copy %0d differs from the commit", g);
  end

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
    .clk              (clk),
    .reset_n          (reset_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tlast     (s_axis_tlast),
    .s_axis_tuser     (s_axis_tuser),
    .line_enable      (arbiter_config.enable),
    .ingress_first    (u_ingress_a.first_q),
    .ingress_live     (u_ingress_a.live_q),
    .ingress_start    (u_ingress_a.start_q),
    .ingress_end_count(u_ingress_a.end_count_q),
    .ingress_tag      (u_ingress_a.tag_q),
    .frame_status     (frame_status),
    .context_state    (context_state),
    .context_request  (context_request),
    .context_response (context_response),
    .shadow_write     (shadow_write),
    .readback_request (readback_request),
    .readback_late    (readback_late),
    .accept           (accept),
    .retire           (retire),
    .controller_state (u_ctx.state),
    .inflight_even    (u_ctx.inflight[0]),
    .inflight_odd     (u_ctx.inflight[1]),
    .shadow_read_stage(u_ctx.shadow_read_stage),
    .fetch_active     (u_ctx.fetch_active),
    .fetch_group      (u_ctx.fetch_group),
    .scan_start       (u_ctx.scan_start),
    .request_scan     (u_ctx.request_scan),
    .scan_flight      (u_ctx.scan_flight),
    .beat_valid       (u_ctx.beat_valid),
    .scan_done        (u_ctx.scan_done),
    .cam_commit       (cam_commit),
    .cam_commit_copies(cam_commit_copies),
    .split_phase      (u_msgsplit.phase_q),
    .split_lookup     (u_msgsplit.lookup_q),
    .split_offset     (u_msgsplit.offset_q),
    .message_map      (message_map),
    .trigger_finish   (u_extract.trigger_desc.finish),
    .trigger_enable   (u_extract.trigger_desc.enable),
    .type_unknown     (u_extract.slot_entry.unknown),
    .slot_extract     (slot_extract),
    .slot_instcam     (slot_instcam),
    .slot_state       (slot_state),
    .slot_feature     (slot_feature),
    .slot_binner      (slot_binner),
    .slot_leaf        (u_tree.slot_leaf_q),
    .slot_tree        (slot_tree),
    .feature_context  (u_feature.context_e3),
    .map_context      (map_context),
    .lane_context     (lane_context),
    .tree_slot        (tree_slot),
    .m_dec_valid      (m_dec_valid),
    .m_dec_data       (m_dec_data),
    .count_align      (count_align),
    .record_due       (u_align.record_valid),
    .retract_due      (u_align.retract_valid),
    .align_errored    (u_align.errored_q),
    .align_sent       (u_align.sent_q),
    .align_error_valid(u_align.error_valid_q),
    .align_error_tag  (u_align.error_tag_q)
);
