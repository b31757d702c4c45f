// Records, drops, retracts and log

module kw_align
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type slot_t = logic,
    parameter type score_t = logic,
    parameter type frame_t = logic,
    parameter type ret_t = logic,
    parameter type cnt_align_t = logic
) (
    input logic clk,
    input logic rst_n,

    input slot_t  slot_i,
    input score_t score_i,
    input frame_t frame_i,

    output logic                   m_dec_valid,
    output logic [RecordWidth-1:0] m_dec_data,

    output logic                   m_log_tvalid,
    input  logic                   m_log_tready,
    output logic [RecordWidth-1:0] m_log_tdata,
    output logic                   m_log_tlast,

    output ret_t       retire_o,
    output cnt_align_t count_o
);

  // Edges from the trigger beat to the record transfer without padding
  localparam int unsigned NativeDepth = 10;
  localparam int unsigned PadDepth = (CFG.latency > NativeDepth) ? CFG.latency - NativeDepth : 0;
  localparam int unsigned Tags = 1 << TagWidth;
  localparam int unsigned SequenceHalf = 1 << (SequenceWidth - 1);

  typedef logic [RecordWidth-1:0] record_word_t;

  typedef enum logic [2:0] {
    OUTCOME_NONE,
    OUTCOME_FCS,
    OUTCOME_NO_MODEL,
    OUTCOME_UNKNOWN_TYPE,
    OUTCOME_NO_KEY,
    OUTCOME_CAM_MISS,
    OUTCOME_FLAGGED,
    OUTCOME_DECISION
  } outcome_e;

  if (NativeDepth > CFG.latency) begin : g_latency_check
    $fatal(
        1, "kw_align: native depth %0d exceeds the configured latency %0d", NativeDepth, CFG.latency
    );
  end

  // Pad the scoring pipeline to the configured latency
  slot_t  slot_due;
  score_t score_due;

  if (PadDepth == 0) begin : g_no_pad
    assign slot_due  = slot_i;
    assign score_due = score_i;
  end else begin : g_pad
    slot_t  [PadDepth-1:0] pad_slot_q;
    score_t [PadDepth-1:0] pad_score_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pad_slot_q  <= '0;
        pad_score_q <= '0;
      end else begin
        pad_slot_q[0]  <= slot_i;
        pad_score_q[0] <= score_i;
        for (int i = 1; i < PadDepth; i++) begin
          pad_slot_q[i]  <= pad_slot_q[i-1];
          pad_score_q[i] <= pad_score_q[i-1];
        end
      end
    end

    assign slot_due  = pad_slot_q[PadDepth-1];
    assign score_due = pad_score_q[PadDepth-1];
  end

  // Frame table per tag
  logic [Tags-1:0]                     errored_q;
  logic [Tags-1:0]                     sent_q;
  logic [Tags-1:0][ SequenceWidth-1:0] first_sequence_q;
  logic [Tags-1:0][ SequenceWidth-1:0] last_sequence_q;
  logic [Tags-1:0][TimestampWidth-1:0] timestamp_q;
  logic                                record_taken;

  for (genvar g = 0; g < Tags; g++) begin : g_tag
    logic frame_start;
    logic frame_error;
    logic record_of_tag;

    assign frame_start   = frame_i.start && frame_i.tag == TagWidth'(g);
    assign frame_error   = frame_i.finish && frame_i.fcs_error && frame_i.tag == TagWidth'(g);
    assign record_of_tag = record_taken && slot_due.tag == TagWidth'(g);

    // A one-beat frame starts and finishes in the same beat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        errored_q[g] <= 1'b0;
      end else if (frame_start) begin
        errored_q[g] <= frame_error;
      end else if (frame_error) begin
        errored_q[g] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_q[g]           <= 1'b0;
        first_sequence_q[g] <= '0;
        last_sequence_q[g]  <= '0;
      end else if (frame_start) begin
        sent_q[g] <= 1'b0;
      end else if (record_of_tag) begin
        sent_q[g]          <= 1'b1;
        last_sequence_q[g] <= slot_due.message_sequence;
        if (!sent_q[g]) begin
          first_sequence_q[g] <= slot_due.message_sequence;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timestamp_q[g] <= '0;
      end else if (frame_start) begin
        timestamp_q[g] <= frame_i.timestamp;
      end
    end
  end

  // Register the FCS error of a frame
  logic                error_valid_q;
  logic [TagWidth-1:0] error_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
      error_tag_q   <= '0;
    end else begin
      error_valid_q <= frame_i.finish && frame_i.fcs_error;
      error_tag_q   <= frame_i.tag;
    end
  end

  // Classify the outcome of the slot due now
  outcome_e   outcome;
  kw_action_e action;

  always_comb begin
    if (!(slot_due.valid && slot_due.outcome)) begin
      outcome = OUTCOME_NONE;
    end else if (errored_q[slot_due.tag]) begin
      outcome = OUTCOME_FCS;
    end else if (slot_due.no_model) begin
      outcome = OUTCOME_NO_MODEL;
    end else if (slot_due.unknown_type) begin
      outcome = OUTCOME_UNKNOWN_TYPE;
    end else if (!slot_due.key_seen) begin
      outcome = OUTCOME_NO_KEY;
    end else if (!slot_due.hit) begin
      outcome = OUTCOME_CAM_MISS;
    end else if (!slot_due.trigger) begin
      outcome = OUTCOME_FLAGGED;
    end else begin
      outcome = OUTCOME_DECISION;
    end
  end

  assign action = score_due.buy ? ACTION_BUY : score_due.sell ? ACTION_SELL : ACTION_PASS;

  // Build the outcome record
  logic       record_valid;
  kw_record_t outcome_record;

  assign record_valid = outcome == OUTCOME_FLAGGED || outcome == OUTCOME_DECISION;

  always_comb begin
    outcome_record                  = '0;
    outcome_record.timestamp        = timestamp_q[slot_due.tag];
    outcome_record.message_sequence = slot_due.message_sequence;
    outcome_record.instrument       = 8'(slot_due.instrument);
    outcome_record.context_id       = slot_due.context_id;
    if (outcome == OUTCOME_DECISION) begin
      outcome_record.score  = score_due.score;
      outcome_record.action = action;
      outcome_record.kind   = KIND_DECISION;
    end else begin
      outcome_record.action = ACTION_PASS;
      outcome_record.kind   = KIND_FLAGGED;
    end
  end

  // Build the retract record of an errored frame
  logic                           retract_valid;
  logic       [SequenceWidth-1:0] retract_span;
  kw_record_t                     retract_record;

  assign retract_valid = error_valid_q && sent_q[error_tag_q];
  assign retract_span  = last_sequence_q[error_tag_q] - first_sequence_q[error_tag_q] + 1'b1;

  always_comb begin
    retract_record                  = '0;
    retract_record.timestamp        = timestamp_q[error_tag_q];
    retract_record.message_sequence = first_sequence_q[error_tag_q];
    retract_record.instrument       = retract_span[7:0];
    retract_record.action           = ACTION_PASS;
    retract_record.kind             = KIND_RETRACT;
  end

  // The retract owns its edge, and only a suppressed outcome of the same frame can be due there
  assign record_taken = record_valid && !retract_valid;

  // Load the port register at E9
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_dec_valid <= 1'b0;
      m_dec_data  <= '0;
    end else begin
      m_dec_valid <= retract_valid || record_valid;
      if (retract_valid) begin
        m_dec_data <= retract_record;
      end else if (record_valid) begin
        m_dec_data <= outcome_record;
      end
    end
  end

  // Copy each transferred record to the log
  logic log_drop;

  kw_log_fifo #(
      .CFG   (CFG),
      .data_t(record_word_t)
  ) u_log_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .push_i  (m_dec_valid),
      .data_i  (m_dec_data),
      .drop_o  (log_drop),
      .m_tvalid(m_log_tvalid),
      .m_tready(m_log_tready),
      .m_tdata (m_log_tdata)
  );

  assign m_log_tlast = 1'b1;

  // Retire every message at its last slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_o <= '0;
    end else begin
      retire_o.retire     <= slot_due.valid && slot_due.last;
      retire_o.context_id <= slot_due.context_id;
    end
  end

  // Count events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_o <= '0;
    end else begin
      count_o.pass         <= outcome == OUTCOME_DECISION && action == ACTION_PASS;
      count_o.buy          <= outcome == OUTCOME_DECISION && action == ACTION_BUY;
      count_o.sell         <= outcome == OUTCOME_DECISION && action == ACTION_SELL;
      count_o.flagged      <= outcome == OUTCOME_FLAGGED;
      count_o.no_model     <= outcome == OUTCOME_NO_MODEL;
      count_o.unknown_type <= outcome == OUTCOME_UNKNOWN_TYPE;
      count_o.no_key       <= outcome == OUTCOME_NO_KEY;
      count_o.cam_miss     <= outcome == OUTCOME_CAM_MISS;
      count_o.fcs          <= outcome == OUTCOME_FCS;
      count_o.retract      <= retract_valid;
      count_o.log_drop     <= log_drop;
    end
  end

  // Collect the fields this unit leaves unread
  logic unused_inputs;

  assign unused_inputs = ^{slot_due, score_due};

  // Sequence of the latest outcome record, kept for the assertions
  logic                     seen_record_q;
  logic [SequenceWidth-1:0] seen_sequence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_record_q   <= 1'b0;
      seen_sequence_q <= '0;
    end else if (record_taken) begin
      seen_record_q   <= 1'b1;
      seen_sequence_q <= slot_due.message_sequence;
    end
  end

  // Assertions
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) !(retract_valid && record_valid))
  else $error("kw_align: a record and a retract are due at one edge");

  a_sequence_order :
  assert property (@(posedge clk) disable iff (!rst_n) record_taken && seen_record_q |->
      slot_due.message_sequence - seen_sequence_q != '0 &&
      slot_due.message_sequence - seen_sequence_q < SequenceWidth'(SequenceHalf))
  else $error("kw_align: record sequence out of order");

  a_retract_span :
  assert property (@(posedge clk) disable iff (!rst_n) retract_valid |->
      retract_span != '0 && retract_span <= SequenceWidth'(CFG.messages))
  else $error("kw_align: retract span out of range");

  a_retract_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) retract_valid |->
      seen_record_q &&
      seen_sequence_q - last_sequence_q[error_tag_q] < SequenceWidth'(SequenceHalf))
  else $error("kw_align: retract covers a record that never left");

  // From the second edge of a reset, because a power-on reset only reaches the flops at the first
  a_port_held_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_dec_valid)
  else $error("kw_align: m_dec_valid high in reset");

endmodule
