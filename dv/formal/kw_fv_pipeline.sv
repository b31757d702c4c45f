// Slot pipeline proof harness

module kw_fv_pipeline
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
    s_axis_error,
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
    retire,
    record_due,
    retract_due,
    cam_commit,
    cam_commit_copies
);

  `include "kw_types.svh"

  input logic clk;
  input logic rst_n;
  input logic reset_n;

  // Beats at E0
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic s_axis_tlast;
  input logic s_axis_error;

  // Slot at every stage, E2 to E8
  input slot_t slot_extract;
  input slot_t slot_instcam;
  input slot_t slot_state;
  input slot_t slot_feature;
  input slot_t slot_binner;
  input slot_t slot_leaf;
  input slot_t slot_tree;

  // Context select of kw_feature at E3, its context copies for kw_binner at E4 and E5, and the
  // per-tree copies of the E6 slot for kw_node and kw_tree
  input logic feature_context;
  input context_copies_t map_context;
  input context_copies_t lane_context;
  input tslot_bus_t tree_slot;

  // Port register, counter events and retirement at E9
  input logic m_dec_valid;
  input logic [RecordWidth-1:0] m_dec_data;
  input cnt_align_t count_align;
  input ret_t retire;

  // Record and retract due in kw_align
  input logic record_due;
  input logic retract_due;

  // CAM commit and its copies, free in this proof
  input commit_t cam_commit;
  input commit_copies_t cam_commit_copies;

  localparam int unsigned PortDelay = 7;
  localparam int unsigned RetractDelay = 4;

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

  function automatic logic same_slot(input control_t stage, input control_t expected);
    return stage.valid == expected.valid && (!stage.valid || stage == expected);
  endfunction

  kw_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Take every commit copy equal to the commit, as the context proof shows
  for (genvar g = 0; g < InstrumentCopies; g++) begin : g_commit_copy
    kw_fv_assume assume_commit_copy (
        .clk   (clk),
        .enable(reset_n),
        .holds (cam_commit_copies[g] == cam_commit)
    );
  end

  // Delay the E2 slot to every later stage
  control_t [PortDelay:0] history;

  assign history[0] = control_of(slot_extract);

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      history[PortDelay:1] <= '0;
    end else begin
      history[PortDelay:1] <= history[PortDelay-1:0];
    end
  end

  // Delay errored last beats to the retract edge
  logic [RetractDelay:1] error_history;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      error_history <= '0;
    end else begin
      error_history <= {
        error_history[RetractDelay-1:1],
        s_axis_tvalid && s_axis_tready && s_axis_tlast && s_axis_error
      };
    end
  end

  // Track the open message at E2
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
        if (slot_extract.first) open_slot_q <= history[0];
      end
      if (slot_extract.valid && slot_extract.outcome) begin
        outcome_any_q      <= 1'b1;
        outcome_sequence_q <= slot_extract.message_sequence;
      end
    end
  end

  // Well-formed slot stream, asserted by the frontend and messages harnesses
  logic marks_need_slot;
  logic first_opens;
  logic same_message;
  logic parity_of_sequence;
  logic one_outcome;
  logic outcome_by_last;
  logic outcome_sequence_steps;
  logic one_port_event;

  assign marks_need_slot = (slot_extract.valid || !(slot_extract.first || slot_extract.last ||
      slot_extract.outcome || slot_extract.trigger)) && (!slot_extract.trigger || slot_extract.outcome);
  assign first_opens = !slot_extract.valid || slot_extract.first == !open_q;
  assign same_message = !slot_extract.valid || slot_extract.first ||
      (slot_extract.message_sequence == open_slot_q.message_sequence &&
       slot_extract.context_id == open_slot_q.context_id &&
       slot_extract.tag == open_slot_q.tag &&
       slot_extract.swap == open_slot_q.swap &&
       slot_extract.no_model == open_slot_q.no_model &&
       slot_extract.unknown_type == open_slot_q.unknown_type);
  assign parity_of_sequence = !slot_extract.valid ||
      slot_extract.parity == slot_extract.message_sequence[0];
  assign one_outcome = !(slot_extract.valid && slot_extract.outcome && !slot_extract.first &&
      outcome_seen_q);
  assign outcome_by_last = !(slot_extract.valid && slot_extract.last) || slot_extract.outcome ||
      (!slot_extract.first && outcome_seen_q);
  assign outcome_sequence_steps = !(slot_extract.valid && slot_extract.outcome && outcome_any_q) ||
      slot_extract.message_sequence == outcome_sequence_q + 1'b1;
  assign one_port_event = !(record_due && retract_due);

  kw_fv_assume assume_marks_need_slot (
      .clk   (clk),
      .enable(reset_n),
      .holds (marks_need_slot)
  );

  kw_fv_assume assume_first_opens (
      .clk   (clk),
      .enable(reset_n),
      .holds (first_opens)
  );

  kw_fv_assume assume_same_message (
      .clk   (clk),
      .enable(reset_n),
      .holds (same_message)
  );

  kw_fv_assume assume_parity_of_sequence (
      .clk   (clk),
      .enable(reset_n),
      .holds (parity_of_sequence)
  );

  kw_fv_assume assume_one_outcome (
      .clk   (clk),
      .enable(reset_n),
      .holds (one_outcome)
  );

  kw_fv_assume assume_outcome_by_last (
      .clk   (clk),
      .enable(reset_n),
      .holds (outcome_by_last)
  );

  kw_fv_assume assume_outcome_sequence_steps (
      .clk   (clk),
      .enable(reset_n),
      .holds (outcome_sequence_steps)
  );

  kw_fv_assume assume_one_port_event (
      .clk   (clk),
      .enable(reset_n),
      .holds (one_port_event)
  );

  // Every stage carries the E2 slot unchanged
  logic stage_instcam;
  logic stage_state;
  logic stage_feature;
  logic stage_binner;
  logic stage_leaf;
  logic stage_tree;
  logic feature_select;

  assign stage_instcam = same_slot(control_of(slot_instcam), history[1]);
  assign stage_state = same_slot(control_of(slot_state), history[2]);
  assign stage_feature = same_slot(control_of(slot_feature), history[3]);
  assign stage_binner = same_slot(control_of(slot_binner), history[4]);
  assign stage_leaf = same_slot(control_of(slot_leaf), history[5]);
  assign stage_tree = same_slot(control_of(slot_tree), history[6]);
  assign feature_select = !slot_instcam.valid || feature_context == slot_instcam.context_id;

  kw_fv_assert slot_at_instcam (
      .clk   (clk),
      .enable(reset_n),
      .holds (stage_instcam)
  );

  kw_fv_assert slot_at_state (
      .clk   (clk),
      .enable(reset_n),
      .holds (stage_state)
  );

  kw_fv_assert slot_at_feature (
      .clk   (clk),
      .enable(reset_n),
      .holds (stage_feature)
  );

  kw_fv_assert slot_at_binner (
      .clk   (clk),
      .enable(reset_n),
      .holds (stage_binner)
  );

  kw_fv_assert slot_at_leaves (
      .clk   (clk),
      .enable(reset_n),
      .holds (stage_leaf)
  );

  kw_fv_assert slot_at_sum (
      .clk   (clk),
      .enable(reset_n),
      .holds (stage_tree)
  );

  kw_fv_assert feature_context_select (
      .clk   (clk),
      .enable(reset_n),
      .holds (feature_select)
  );

  // Every context copy and per-tree slot copy carries the context of the slot at its edge
  for (genvar g = 0; g < ComparatorCopies; g++) begin : g_comparator_copy
    kw_fv_assert map_context_at_state (
        .clk   (clk),
        .enable(reset_n),
        .holds (!slot_state.valid || map_context[g] == slot_state.context_id)
    );

    kw_fv_assert lane_context_at_feature (
        .clk   (clk),
        .enable(reset_n),
        .holds (!slot_feature.valid || lane_context[g] == slot_feature.context_id)
    );
  end

  for (genvar t = 0; t < CFG.trees; t++) begin : g_tree_copy
    kw_fv_assert tree_slot_at_binner (
        .clk(clk),
        .enable(reset_n),
        .holds (tree_slot[t].valid == slot_binner.valid && tree_slot[t].first == slot_binner.first &&
                tree_slot[t].parity == slot_binner.parity &&
                tree_slot[t].context_id == slot_binner.context_id)
    );
  end

  // Port events at E9
  kw_record_t       record;
  logic             outcome_record;
  logic             retract_record;
  logic       [2:0] drops;
  logic       [2:0] events;
  control_t         due;
  logic             due_outcome;

  assign record = kw_record_t'(m_dec_data);
  assign outcome_record = m_dec_valid && record.kind != KIND_RETRACT;
  assign retract_record = m_dec_valid && record.kind == KIND_RETRACT;
  assign drops = 3'(count_align.no_model) + 3'(count_align.unknown_type) +
      3'(count_align.no_key) + 3'(count_align.cam_miss) + 3'(count_align.fcs);
  assign events = drops + 3'(outcome_record);
  assign due = history[PortDelay];
  assign due_outcome = due.valid && due.outcome;

  // Resolve every outcome event at E9 and nothing else
  logic record_latency;
  logic outcome_resolved;
  logic port_quiet;
  logic record_context;
  logic retract_latency;

  assign record_latency = !outcome_record ||
      (due_outcome && record.message_sequence == due.message_sequence);
  assign outcome_resolved = !due_outcome || events == 3'd1;
  assign port_quiet = due_outcome || events == '0;
  assign record_context = !outcome_record || record.context_id == due.context_id;
  assign retract_latency = !retract_record || error_history[RetractDelay];

  // Retire every message with its last slot, at the record edge
  logic retire_last;

  assign retire_last = retire.retire == (due.valid && due.last) &&
      (!retire.retire || retire.context_id == due.context_id);

  kw_fv_assert retire_with_last_slot (
      .clk   (clk),
      .enable(reset_n),
      .holds (retire_last)
  );

  kw_fv_assert latency_record (
      .clk   (clk),
      .enable(reset_n),
      .holds (record_latency)
  );

  kw_fv_assert latency_outcome (
      .clk   (clk),
      .enable(reset_n),
      .holds (outcome_resolved)
  );

  kw_fv_assert latency_nothing_else (
      .clk   (clk),
      .enable(reset_n),
      .holds (port_quiet)
  );

  kw_fv_assert record_context_id (
      .clk   (clk),
      .enable(reset_n),
      .holds (record_context)
  );

  kw_fv_assert retract_at_e4 (
      .clk   (clk),
      .enable(reset_n),
      .holds (retract_latency)
  );

  // Resolved outcomes leave in sequence order, one per sequence number
  logic [SequenceWidth-1:0] tree_sequence_q;
  logic [SequenceWidth-1:0] resolved_sequence;
  logic                     resolved_any_q;
  logic [SequenceWidth-1:0] resolved_sequence_q;
  logic                     resolved_order;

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

  assign resolved_sequence = outcome_record ? record.message_sequence : tree_sequence_q;
  assign resolved_order = events == '0 || !resolved_any_q ||
      resolved_sequence == resolved_sequence_q + 1'b1;

  kw_fv_assert sequence_order (
      .clk   (clk),
      .enable(reset_n),
      .holds (resolved_order)
  );

  // Keep the latest resolved sequence in step with the latest E2 outcome
  logic [PortDelay:1]                    outcome_any_history;
  logic [PortDelay:1][SequenceWidth-1:0] outcome_sequence_history;
  logic                                  resolved_tracks_outcome;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      outcome_any_history      <= '0;
      outcome_sequence_history <= '0;
    end else begin
      outcome_any_history      <= {outcome_any_history[PortDelay-1:1], outcome_any_q};
      outcome_sequence_history <= {outcome_sequence_history[PortDelay-1:1], outcome_sequence_q};
    end
  end

  assign resolved_tracks_outcome = resolved_any_q == outcome_any_history[PortDelay] &&
      (!resolved_any_q || resolved_sequence_q == outcome_sequence_history[PortDelay]);

  kw_fv_assert sequence_in_step (
      .clk   (clk),
      .enable(reset_n),
      .holds (resolved_tracks_outcome)
  );

  // Reach every kind of port event
  kw_fv_cover reach_record (
      .clk   (clk),
      .enable(reset_n),
      .holds (outcome_record)
  );

  kw_fv_cover reach_record_context_one (
      .clk   (clk),
      .enable(reset_n),
      .holds (outcome_record && record.context_id)
  );

  kw_fv_cover reach_drop (
      .clk   (clk),
      .enable(reset_n),
      .holds (drops != 0)
  );

  kw_fv_cover reach_retract (
      .clk   (clk),
      .enable(reset_n),
      .holds (retract_record)
  );

  logic unused_fields;
  assign unused_fields = ^{slot_extract, slot_tree};

endmodule

bind kw_top kw_fv_pipeline #(
    .CFG(CFG)
) u_fv_pipeline (
    .clk              (clk),
    .rst_n            (rst_n),
    .reset_n          (reset_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tlast     (s_axis_tlast),
    .s_axis_error     (s_axis_tuser[0]),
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
    .retire           (retire),
    .record_due       (u_align.record_valid),
    .retract_due      (u_align.retract_valid),
    .cam_commit       (cam_commit),
    .cam_commit_copies(cam_commit_copies)
);
