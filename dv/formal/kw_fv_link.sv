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

  // Records L cycles after their beat, one port event per edge, retirements of accepted messages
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
      .holds (m_dec_valid && record.kind == KIND_RETRACT)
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
    .shadow_write (shadow_write),
    .accept       (accept),
    .retire       (retire),
    .m_dec_valid  (m_dec_valid),
    .m_dec_data   (m_dec_data),
    .record_due   (u_align.record_valid),
    .retract_due  (u_align.retract_valid)
);
