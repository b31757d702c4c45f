// Kawau-GBDT port checks

module kw_port_checks
  import kw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      s_axis_tvalid,
    input logic                      s_axis_tready,
    input logic [     DataWidth-1:0] s_axis_tdata,
    input logic                      s_axis_tlast,
    input logic                      s_axis_b_tvalid,
    input logic                      s_axis_b_tready,
    input logic [     DataWidth-1:0] s_axis_b_tdata,
    input logic                      s_axis_b_tlast,

    input logic                   m_dec_valid,
    input logic                   m_log_tvalid,
    input logic                   m_log_tready,
    input logic [RecordWidth-1:0] m_log_tdata,
    input logic                   m_log_tlast,

    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic [AxilAddrWidth-1:0] s_axil_awaddr,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [AxilDataWidth-1:0] s_axil_wdata,
    input logic [              3:0] s_axil_wstrb,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [AxilAddrWidth-1:0] s_axil_araddr,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [AxilDataWidth-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,

    input logic irq
);

  // Internal reset as the block must see it, released at the second rising edge after rst_n rises
  logic [1:0] release_stages;
  logic       in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_stages <= '0;
    else release_stages <= {release_stages[0], 1'b1};
  end

  assign in_reset = !release_stages[1];

  // Skip edge 0, at which the power-on reset is only being applied
  int unsigned edges;

  initial edges = 0;

  always @(posedge clk) begin
    if (edges < 2) edges <= edges + 1;
  end

  // Count handshakes since the last reset
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_count <= aw_count + 1;
      if (s_axil_wvalid && s_axil_wready) w_count <= w_count + 1;
      if (s_axil_bvalid && s_axil_bready) b_count <= b_count + 1;
      if (s_axil_arvalid && s_axil_arready) ar_count <= ar_count + 1;
      if (s_axil_rvalid && s_axil_rready) r_count <= r_count + 1;
    end
  end

  // Every port quiet while the block is in reset
  a_tready_reset :
  assert property (@(posedge clk) (edges > 0 && in_reset) |-> !s_axis_tready)
  else $error("s_axis_tready high while the block is in reset");
  a_b_tready_reset :
  assert property (@(posedge clk) (edges > 0 && in_reset) |-> !s_axis_b_tready)
  else $error("s_axis_b_tready high while the block is in reset");
  a_awready_reset :
  assert property (@(posedge clk) (edges > 0 && in_reset) |-> !s_axil_awready)
  else $error("s_axil_awready high while the block is in reset");
  a_wready_reset :
  assert property (@(posedge clk) (edges > 0 && in_reset) |-> !s_axil_wready)
  else $error("s_axil_wready high while the block is in reset");
  a_arready_reset :
  assert property (@(posedge clk) (edges > 0 && in_reset) |-> !s_axil_arready)
  else $error("s_axil_arready high while the block is in reset");
  a_bvalid_reset :
  assert property (@(posedge clk) (edges > 0 && in_reset) |-> !s_axil_bvalid)
  else $error("s_axil_bvalid high while the block is in reset");
  a_rvalid_reset :
  assert property (@(posedge clk) (edges > 0 && in_reset) |-> !s_axil_rvalid)
  else $error("s_axil_rvalid high while the block is in reset");
  a_dec_reset :
  assert property (@(posedge clk) (edges > 0 && in_reset) |-> !m_dec_valid)
  else $error("m_dec_valid high while the block is in reset");
  a_log_reset :
  assert property (@(posedge clk) (edges > 0 && in_reset) |-> !m_log_tvalid)
  else $error("m_log_tvalid high while the block is in reset");
  a_irq_reset :
  assert property (@(posedge clk) (edges > 0 && in_reset) |-> !irq)
  else $error("irq high while the block is in reset");

  // Slave responses and log records hold until taken
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (in_reset || !rst_n || edges == 0)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("s_axil_bvalid or bresp changed before bready");
  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (in_reset || !rst_n || edges == 0)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp))
  else $error("s_axil_rvalid, rdata or rresp changed before rready");
  a_log_hold :
  assert property (@(posedge clk) disable iff (in_reset || !rst_n || edges == 0)
                   m_log_tvalid && !m_log_tready |=> m_log_tvalid && $stable(m_log_tdata))
  else $error("m_log_tvalid or tdata changed before tready");
  a_log_last :
  assert property (@(posedge clk) disable iff (in_reset || !rst_n || edges == 0) m_log_tvalid |-> m_log_tlast)
  else $error("m_log_tlast low on a log record");

  // Responses only to requests already transferred
  a_b_after_request :
  assert property (@(posedge clk) disable iff (in_reset || !rst_n || edges == 0)
                   s_axil_bvalid |-> b_count < aw_count && b_count < w_count)
  else $error("write response before its address and data were transferred");
  a_r_after_request :
  assert property (@(posedge clk) disable iff (in_reset || !rst_n || edges == 0) s_axil_rvalid |-> r_count < ar_count)
  else $error("read data before its address was transferred");

  // Testbench requests hold until taken
  a_aw_hold :
  assert property (@(posedge clk) disable iff (in_reset || !rst_n || edges == 0)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
  else $error("testbench dropped or changed awvalid before awready");
  a_w_hold :
  assert property (@(posedge clk) disable iff (in_reset || !rst_n || edges == 0)
                   s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb))
  else $error("testbench dropped or changed wvalid before wready");
  a_ar_hold :
  assert property (@(posedge clk) disable iff (in_reset || !rst_n || edges == 0)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
  else $error("testbench dropped or changed arvalid before arready");
  a_stream_hold :
  assert property (@(posedge clk) disable iff (in_reset || !rst_n || edges == 0)
                   s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(s_axis_tdata) && $stable(s_axis_tlast))
  else $error("testbench dropped or changed s_axis_tvalid before tready");
  a_b_stream_hold :
  assert property (@(posedge clk) disable iff (in_reset || !rst_n || edges == 0)
                   s_axis_b_tvalid && !s_axis_b_tready |=> s_axis_b_tvalid && $stable(s_axis_b_tdata) && $stable(s_axis_b_tlast))
  else $error("testbench dropped or changed s_axis_b_tvalid before tready");

endmodule
