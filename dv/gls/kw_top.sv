// Netlist wrapper for the top-level testbench

`ifndef KW_BUILD
`define KW_BUILD KW_CFG
`endif

// The testbench sets CFG as it does for the RTL. The netlist was synthesized at the build that
// the script passes in KW_BUILD, so CFG is only carried.
/* verilator lint_off UNUSEDPARAM */
module kw_top
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = `KW_BUILD
) (
    input logic clk,
    input logic rst_n,

    // Frames from the MAC of line A
    input  logic                      s_axis_tvalid,
    output logic                      s_axis_tready,
    input  logic [     DataWidth-1:0] s_axis_tdata,
    input  logic [     BeatBytes-1:0] s_axis_tkeep,
    input  logic                      s_axis_tlast,
    input  logic [TimestampWidth-1:0] s_axis_tuser,

    // Frames from the MAC of line B
    input  logic                      s_axis_b_tvalid,
    output logic                      s_axis_b_tready,
    input  logic [     DataWidth-1:0] s_axis_b_tdata,
    input  logic [     BeatBytes-1:0] s_axis_b_tkeep,
    input  logic                      s_axis_b_tlast,
    input  logic [TimestampWidth-1:0] s_axis_b_tuser,

    // Decisions
    output logic                   m_dec_valid,
    output logic [RecordWidth-1:0] m_dec_data,

    // Record log
    output logic                   m_log_tvalid,
    input  logic                   m_log_tready,
    output logic [RecordWidth-1:0] m_log_tdata,
    output logic                   m_log_tlast,

    // Register interface
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [AxilAddrWidth-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [AxilDataWidth-1:0] s_axil_wdata,
    input  logic [              3:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [AxilAddrWidth-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [AxilDataWidth-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

    output logic irq
);
  /* verilator lint_on UNUSEDPARAM */

  kw_top_gate u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_b_tvalid(s_axis_b_tvalid),
      .s_axis_b_tready(s_axis_b_tready),
      .s_axis_b_tdata (s_axis_b_tdata),
      .s_axis_b_tkeep (s_axis_b_tkeep),
      .s_axis_b_tlast (s_axis_b_tlast),
      .s_axis_b_tuser (s_axis_b_tuser),
      .m_dec_valid    (m_dec_valid),
      .m_dec_data     (m_dec_data),
      .m_log_tvalid   (m_log_tvalid),
      .m_log_tready   (m_log_tready),
      .m_log_tdata    (m_log_tdata),
      .m_log_tlast    (m_log_tlast),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .irq            (irq)
  );

endmodule
