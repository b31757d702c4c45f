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
    shadow_write,
    accept,
    retire,
    m_dec_valid,
    m_dec_data,
    record_due,
    retract_due
);

  `include "kw_types.svh"

  localparam int unsigned CountWidth = 8;
  localparam logic [CountWidth-1:0] CountMax = '1;

  input logic clk;
  input logic rst_n;
  input logic reset_n;

  // Beats at E0
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic s_axis_tlast;
  input logic s_axis_error;

  // Shadow writes, free in this proof
  input shw_t shadow_write;

  // Acceptance and retirement reports
  input acc_t accept;
  input ret_t retire;

  // Port register and the record and retract due in kw_align
  input logic m_dec_valid;
  input logic [RecordWidth-1:0] m_dec_data;
  input logic record_due;
  input logic retract_due;

  kw_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Keep every model copy fixed, which the message proof relaxes
  kw_fv_assume assume_no_shadow_write (
      .clk   (clk),
      .enable(reset_n),
      .holds (!shadow_write.valid)
  );

  // Delay transferred beats to the port edge
  logic [CFG.latency:1] beat_history;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      beat_history <= '0;
    end else begin
      beat_history <= {beat_history[CFG.latency-1:1], s_axis_tvalid && s_axis_tready};
    end
  end

  // Number the frames on s_axis and delay the number of each beat to the port edge
  localparam int unsigned FrameWidth = 8;
  localparam int unsigned RetractDelay = 4;

  logic                                  transfer;
  logic [FrameWidth-1:0]                 frame_q;
  logic [ CFG.latency:1][FrameWidth-1:0] frame_history;
  logic [RetractDelay:1]                 error_history;

  assign transfer = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      frame_q       <= '0;
      frame_history <= '0;
      error_history <= '0;
    end else begin
      if (transfer && s_axis_tlast) frame_q <= frame_q + 1'b1;
      frame_history <= {frame_history[CFG.latency-1:1], frame_q};
      error_history <= {error_history[RetractDelay-1:1], transfer && s_axis_tlast && s_axis_error};
    end
  end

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

  // Check port timing and message accounting
  kw_record_t record;
  logic       outcome_record;
  logic       record_after_beat;
  logic       single_event;
  logic       retire_known;
  logic       accept_below_max;

  assign record = kw_record_t'(m_dec_data);
  assign outcome_record = m_dec_valid && record.kind != KIND_RETRACT;
  assign record_after_beat = !outcome_record || beat_history[CFG.latency];
  assign single_event = !(record_due && retract_due);
  assign retire_known = !retire.retire || count_q[retire.context_id] != '0;
  assign accept_below_max = !accept.accept || count_q[accept.context_id] != CountMax;

  // Remember the frame of the latest record
  logic                  record_seen_q;
  logic [FrameWidth-1:0] record_frame_q;
  logic                  retract_record;
  logic                  retract_due_here;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      record_seen_q  <= 1'b0;
      record_frame_q <= '0;
    end else if (outcome_record) begin
      record_seen_q  <= 1'b1;
      record_frame_q <= frame_history[CFG.latency];
    end
  end

  // A retract exactly when an errored frame already has a record on the port
  assign retract_record = m_dec_valid && record.kind == KIND_RETRACT;
  assign retract_due_here = retract_record == (error_history[RetractDelay] && record_seen_q &&
      record_frame_q == frame_history[RetractDelay]);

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

  // Reach a record and a retract from real frames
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

endmodule

bind kw_top kw_fv_link #(
    .CFG(CFG)
) u_fv_link (
    .clk          (clk),
    .rst_n        (rst_n),
    .reset_n      (reset_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_error (s_axis_tuser[0]),
    .shadow_write (shadow_write),
    .accept       (accept),
    .retire       (retire),
    .m_dec_valid  (m_dec_valid),
    .m_dec_data   (m_dec_data),
    .record_due   (u_align.record_valid),
    .retract_due  (u_align.retract_valid)
);
