// Front end to port proof harness

module kw_fv_link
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
    ingress_first,
    ingress_live,
    ingress_start,
    ingress_end_count,
    ingress_tag,
    frame_status,
    split_phase,
    split_lookup,
    message_map,
    accept,
    slot_extract,
    slot_instcam,
    slot_state,
    slot_feature,
    slot_binner,
    slot_leaf,
    slot_tree,
    retire,
    m_dec_valid,
    m_dec_data,
    record_due,
    retract_due,
    align_errored,
    align_sent,
    align_error_valid,
    align_error_tag,
    cam_commit,
    cam_commit_copies
);

  `include "kw_types.svh"

  localparam int unsigned Tags = 1 << TagWidth;
  localparam int unsigned CountWidth = 8;
  localparam logic [CountWidth-1:0] CountMax = '1;
  localparam int unsigned FrameWidth = 8;
  localparam int unsigned AgeWidth = 4;
  localparam int unsigned SplitDelay = 2;
  localparam int unsigned ExtractDelay = 3;
  localparam int unsigned TreeDelay = 9;
  localparam int unsigned AlignDelay = 3;
  localparam int unsigned RetractDelay = 4;
  localparam int unsigned FrameDelay = CFG.latency + 1;
  localparam int unsigned SentAge = CFG.latency - AlignDelay;
  localparam logic [1:0] PhaseIdle = 2'd0;
  localparam logic [1:0] PhaseMessage = 2'd2;

  input logic clk;
  input logic rst_n;
  input logic reset_n;

  // Beats at E0
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic s_axis_tlast;
  input logic s_axis_error;

  // Frame position and tag inside kw_ingress, and its frame status
  input logic ingress_first;
  input logic ingress_live;
  input logic ingress_start;
  input logic [$clog2(BeatBytes):0] ingress_end_count;
  input logic [TagWidth-1:0] ingress_tag;
  input frame_t frame_status;

  // Delineation state of kw_msgsplit, its message map at E1 and its acceptance report
  input logic [1:0] split_phase;
  input logic split_lookup;
  input split_t message_map;
  input acc_t accept;

  // Slot at every stage, E2 to E8, and retirement
  input slot_t slot_extract;
  input slot_t slot_instcam;
  input slot_t slot_state;
  input slot_t slot_feature;
  input slot_t slot_binner;
  input slot_t slot_leaf;
  input slot_t slot_tree;
  input ret_t retire;

  // Port register, the record and retract due in kw_align, and its frame table
  input logic m_dec_valid;
  input logic [RecordWidth-1:0] m_dec_data;
  input logic record_due;
  input logic retract_due;
  input logic [Tags-1:0] align_errored;
  input logic [Tags-1:0] align_sent;
  input logic align_error_valid;
  input logic [TagWidth-1:0] align_error_tag;

  // CAM commit and its copies, free in this proof
  input commit_t cam_commit;
  input commit_copies_t cam_commit_copies;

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

  // Number the frames on s_axis by their first beat
  logic                  transfer;
  logic                  first_beat;
  logic                  in_frame_q;
  logic                  started_any_q;
  logic [FrameWidth-1:0] started_q;
  logic [FrameWidth-1:0] beat_frame;

  assign transfer   = s_axis_tvalid && s_axis_tready;
  assign first_beat = transfer && !in_frame_q;
  assign beat_frame = started_q + FrameWidth'(first_beat) - 1'b1;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      in_frame_q    <= 1'b0;
      started_any_q <= 1'b0;
      started_q     <= '0;
    end else begin
      if (transfer) in_frame_q <= !s_axis_tlast;
      if (first_beat) begin
        started_any_q <= 1'b1;
        started_q     <= started_q + 1'b1;
      end
    end
  end

  // Delay the beats and their frame numbers to the port edge and one edge past it
  logic [  FrameDelay:1]                 beat_history;
  logic [  FrameDelay:1][FrameWidth-1:0] frame_history;
  logic [ CFG.latency:1]                 first_history;
  logic [RetractDelay:1]                 last_history;
  logic [RetractDelay:1]                 error_history;
  logic [  SplitDelay:1]                 in_frame_history;
  logic [  SplitDelay:1]                 started_any_history;
  logic [  SplitDelay:1][FrameWidth-1:0] started_history;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      beat_history        <= '0;
      frame_history       <= '0;
      first_history       <= '0;
      last_history        <= '0;
      error_history       <= '0;
      in_frame_history    <= '0;
      started_any_history <= '0;
      started_history     <= '0;
    end else begin
      beat_history <= {beat_history[FrameDelay-1:1], transfer};
      frame_history <= {frame_history[FrameDelay-1:1], beat_frame};
      first_history <= {first_history[CFG.latency-1:1], first_beat};
      last_history <= {last_history[RetractDelay-1:1], transfer && s_axis_tlast};
      error_history <= {error_history[RetractDelay-1:1], transfer && s_axis_tlast && s_axis_error};
      in_frame_history <= {in_frame_history[SplitDelay-1:1], in_frame_q};
      started_any_history <= {started_any_history[SplitDelay-1:1], started_any_q};
      started_history <= {started_history[SplitDelay-1:1], started_q};
    end
  end

  // Keep the frame count at zero and the history empty until the first frame
  logic count_from_reset;

  assign count_from_reset = started_any_q || (started_q == '0 && !in_frame_q && beat_history == '0);

  kw_fv_assert frames_counted (
      .clk   (clk),
      .enable(reset_n),
      .holds (count_from_reset)
  );

  // Count the cycles since the latest first beat that kw_align has seen
  logic [AgeWidth-1:0] align_age_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      align_age_q <= '1;
    end else if (first_history[SplitDelay]) begin
      align_age_q <= '0;
    end else if (align_age_q != '1) begin
      align_age_q <= align_age_q + 1'b1;
    end
  end

  // The next beat of kw_ingress is a first beat exactly outside a frame, its tag counts frames,
  // and its payload end lies inside a beat
  logic ingress_position;
  logic ingress_tag_count;
  logic ingress_open;
  logic end_in_beat;

  assign ingress_position = ingress_first == !in_frame_history[1];
  assign ingress_tag_count = ingress_tag == TagWidth'(started_history[1]) - 1'b1;
  assign ingress_open = (!ingress_live && !ingress_start) || !ingress_first;
  assign end_in_beat = ingress_end_count <= ($clog2(BeatBytes) + 1)'(BeatBytes);

  kw_fv_assert ingress_first_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (ingress_position)
  );

  kw_fv_assert ingress_tag_per_frame (
      .clk   (clk),
      .enable(reset_n),
      .holds (ingress_tag_count)
  );

  kw_fv_assert ingress_end_in_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (end_in_beat)
  );

  kw_fv_assert ingress_payload_in_frame (
      .clk   (clk),
      .enable(reset_n),
      .holds (ingress_open)
  );

  // Frame status two cycles after each beat, with the tag of the latest frame
  logic frame_pulses;
  logic frame_tag;

  assign frame_pulses = frame_status.start == first_history[SplitDelay] &&
      frame_status.finish == last_history[SplitDelay] &&
      frame_status.fcs_error == error_history[SplitDelay];
  assign frame_tag = started_any_history[1] ?
      frame_status.tag == TagWidth'(started_history[1]) - 1'b1 : frame_status.tag == '0;

  kw_fv_assert frame_status_pulses (
      .clk   (clk),
      .enable(reset_n),
      .holds (frame_pulses)
  );

  kw_fv_assert frame_status_tag (
      .clk   (clk),
      .enable(reset_n),
      .holds (frame_tag)
  );

  // An open header or message lies inside a live payload, and a message keeps its frame's tag
  logic split_live;
  logic split_tag;

  assign split_live = (split_phase == PhaseIdle && !split_lookup) || ingress_live;
  assign split_tag  = split_phase != PhaseMessage || split_lookup || message_map.tag == ingress_tag;

  kw_fv_assert split_inside_payload (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_live)
  );

  kw_fv_assert split_message_tag (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_tag)
  );

  // Every slot carries the tag of the frame of its beat
  function automatic logic slot_of_beat(input logic valid, input logic [TagWidth-1:0] tag,
                                        input logic beat, input logic [FrameWidth-1:0] frame);
    return !valid || (beat && tag == TagWidth'(frame));
  endfunction

  logic map_frame;
  logic extract_frame;
  logic instcam_frame;
  logic state_frame;
  logic feature_frame;
  logic binner_frame;
  logic leaf_frame;
  logic tree_frame;

  assign map_frame = slot_of_beat(
      message_map.valid, message_map.tag, beat_history[SplitDelay], frame_history[SplitDelay]
  );
  assign extract_frame = slot_of_beat(
      slot_extract.valid, slot_extract.tag, beat_history[ExtractDelay], frame_history[ExtractDelay]
  );
  assign instcam_frame = slot_of_beat(
      slot_instcam.valid,
      slot_instcam.tag,
      beat_history[ExtractDelay+1],
      frame_history[ExtractDelay+1]
  );
  assign state_frame = slot_of_beat(
      slot_state.valid, slot_state.tag, beat_history[ExtractDelay+2], frame_history[ExtractDelay+2]
  );
  assign feature_frame = slot_of_beat(
      slot_feature.valid,
      slot_feature.tag,
      beat_history[ExtractDelay+3],
      frame_history[ExtractDelay+3]
  );
  assign binner_frame = slot_of_beat(
      slot_binner.valid,
      slot_binner.tag,
      beat_history[ExtractDelay+4],
      frame_history[ExtractDelay+4]
  );
  assign leaf_frame = slot_of_beat(
      slot_leaf.valid, slot_leaf.tag, beat_history[ExtractDelay+5], frame_history[ExtractDelay+5]
  );
  assign tree_frame = slot_of_beat(
      slot_tree.valid, slot_tree.tag, beat_history[TreeDelay], frame_history[TreeDelay]
  );

  kw_fv_assert map_tag_of_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (map_frame)
  );

  kw_fv_assert extract_tag_of_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (extract_frame)
  );

  kw_fv_assert instcam_tag_of_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (instcam_frame)
  );

  kw_fv_assert state_tag_of_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (state_frame)
  );

  kw_fv_assert feature_tag_of_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (feature_frame)
  );

  kw_fv_assert binner_tag_of_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (binner_frame)
  );

  kw_fv_assert leaf_tag_of_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (leaf_frame)
  );

  kw_fv_assert tree_tag_of_beat (
      .clk   (clk),
      .enable(reset_n),
      .holds (tree_frame)
  );

  // Port records
  kw_record_t record;
  logic       outcome_record;
  logic       retract_record;

  assign record = kw_record_t'(m_dec_data);
  assign outcome_record = m_dec_valid && record.kind != KIND_RETRACT;
  assign retract_record = m_dec_valid && record.kind == KIND_RETRACT;

  // Remember whether the frame of the beat L cycles back has a record on the port
  logic frame_recorded_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      frame_recorded_q <= 1'b0;
    end else if (first_history[CFG.latency]) begin
      frame_recorded_q <= outcome_record;
    end else if (outcome_record) begin
      frame_recorded_q <= 1'b1;
    end
  end

  // The frame table of kw_align marks an errored frame, and a frame sends only once it is old
  logic [FrameWidth-1:0] align_frame;
  logic                  align_any;
  logic                  align_frame_sent;
  logic                  error_marked;
  logic                  sent_when_old;
  logic                  sent_after_start;
  logic                  sent_recorded;

  assign align_frame = started_history[SplitDelay] - 1'b1;
  assign align_any = started_any_history[SplitDelay];
  assign align_frame_sent = align_sent[TagWidth'(align_frame)];
  assign error_marked = !align_error_valid || (align_errored[align_error_tag] &&
      align_error_tag == TagWidth'(frame_history[AlignDelay]));
  assign sent_when_old = !align_any || !align_frame_sent || align_age_q >= AgeWidth'(SentAge);
  assign sent_after_start = align_any || align_sent == '0;
  assign sent_recorded = !align_any || align_age_q < AgeWidth'(SentAge) ||
      align_frame_sent == (outcome_record ||
                           (align_age_q != AgeWidth'(SentAge) && frame_recorded_q));

  kw_fv_assert align_error_marked (
      .clk   (clk),
      .enable(reset_n),
      .holds (error_marked)
  );

  kw_fv_assert align_sent_when_old (
      .clk   (clk),
      .enable(reset_n),
      .holds (sent_when_old)
  );

  kw_fv_assert align_sent_after_start (
      .clk   (clk),
      .enable(reset_n),
      .holds (sent_after_start)
  );

  kw_fv_assert align_sent_recorded (
      .clk   (clk),
      .enable(reset_n),
      .holds (sent_recorded)
  );

  // Track the open message at E1
  logic split_open_q;
  logic split_context_q;
  logic split_open_next;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      split_open_q    <= 1'b0;
      split_context_q <= 1'b0;
    end else if (message_map.valid) begin
      split_open_q <= !message_map.last;
      if (message_map.first) split_context_q <= message_map.context_id;
    end
  end

  assign split_open_next = message_map.valid ? !message_map.last : split_open_q;

  // A message stays open at E1 exactly while kw_msgsplit is inside it, with its context
  logic split_in_message;
  logic split_context;

  assign split_in_message = split_open_next == (split_phase == PhaseMessage && !split_lookup);
  assign split_context = message_map.first || message_map.context_id == split_context_q;

  kw_fv_assert split_open_message (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_in_message)
  );

  kw_fv_assert split_context_held (
      .clk   (clk),
      .enable(reset_n),
      .holds (split_context)
  );

  // Count each context's messages from the reports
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

  // Every message in flight is open at E1, or has its last slot in a stage or in retirement
  function automatic logic [CountWidth-1:0] last_of(input slot_t slot, input logic context_id);
    return CountWidth'(slot.valid && slot.last && slot.context_id == context_id);
  endfunction

  logic [1:0][CountWidth-1:0] flight;
  logic                       flight_counts;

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

  assign flight_counts = count_q == flight;

  kw_fv_assert count_in_flight (
      .clk   (clk),
      .enable(reset_n),
      .holds (flight_counts)
  );

  // Check port timing and message accounting
  logic record_after_beat;
  logic single_event;
  logic retire_known;
  logic accept_below_max;

  assign record_after_beat = !outcome_record || beat_history[CFG.latency];
  assign single_event = !(record_due && retract_due);
  assign retire_known = !retire.retire || count_q[retire.context_id] != '0;
  assign accept_below_max = !accept.accept || count_q[accept.context_id] != CountMax;

  // A retract exactly when an errored frame already has a record on the port
  logic retract_due_here;

  assign retract_due_here = retract_record == (error_history[RetractDelay] &&
      frame_history[FrameDelay] == frame_history[RetractDelay] && frame_recorded_q);

  kw_fv_assert retract_when_sent (
      .clk   (clk),
      .enable(reset_n),
      .holds (retract_due_here)
  );

  kw_fv_assert latency_port (
      .clk   (clk),
      .enable(reset_n),
      .holds (record_after_beat)
  );

  kw_fv_assert one_port_event (
      .clk   (clk),
      .enable(reset_n),
      .holds (single_event)
  );

  kw_fv_assert retire_accepted (
      .clk   (clk),
      .enable(reset_n),
      .holds (retire_known)
  );

  kw_fv_assert accept_room (
      .clk   (clk),
      .enable(reset_n),
      .holds (accept_below_max)
  );

  // Reach a record, a retract, and a record of the errored frame on the edge before its retract
  logic outcome_record_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) outcome_record_q <= 1'b0;
    else outcome_record_q <= outcome_record;
  end

  kw_fv_cover reach_port_record (
      .clk   (clk),
      .enable(reset_n),
      .holds (outcome_record)
  );

  kw_fv_cover reach_port_retract (
      .clk   (clk),
      .enable(reset_n),
      .holds (retract_record)
  );

  kw_fv_cover reach_record_before_retract (
      .clk   (clk),
      .enable(reset_n),
      .holds (retract_record && outcome_record_q)
  );

endmodule

bind kw_top kw_fv_link #(
    .CFG(CFG)
) u_fv_link (
    .clk              (clk),
    .rst_n            (rst_n),
    .reset_n          (reset_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tlast     (s_axis_tlast),
    .s_axis_error     (s_axis_tuser[0]),
    .ingress_first    (u_ingress_a.first_q),
    .ingress_live     (u_ingress_a.live_q),
    .ingress_start    (u_ingress_a.start_q),
    .ingress_end_count(u_ingress_a.end_count_q),
    .ingress_tag      (u_ingress_a.tag_q),
    .frame_status     (frame_status),
    .split_phase      (u_msgsplit.phase_q),
    .split_lookup     (u_msgsplit.lookup_q),
    .message_map      (message_map),
    .accept           (accept),
    .slot_extract     (slot_extract),
    .slot_instcam     (slot_instcam),
    .slot_state       (slot_state),
    .slot_feature     (slot_feature),
    .slot_binner      (slot_binner),
    .slot_leaf        (u_tree.slot_leaf_q),
    .slot_tree        (slot_tree),
    .retire           (retire),
    .m_dec_valid      (m_dec_valid),
    .m_dec_data       (m_dec_data),
    .record_due       (u_align.record_valid),
    .retract_due      (u_align.retract_valid),
    .align_errored    (u_align.errored_q),
    .align_sent       (u_align.sent_q),
    .align_error_valid(u_align.error_valid_q),
    .align_error_tag  (u_align.error_tag_q),
    .cam_commit       (cam_commit),
    .cam_commit_copies(cam_commit_copies)
);
