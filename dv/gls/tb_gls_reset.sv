// Gate-level reset check

`timescale 1ns / 1ps

module tb_gls_reset;

  // Port widths of the interface, repeated here because Icarus cannot read kw_pkg. The script
  // fails on any port width warning, so a mismatch with the netlist stops the check.
  localparam int DataWidth = 128;
  localparam int BeatBytes = 16;
  localparam int TimestampWidth = 64;
  localparam int RecordWidth = 128;
  localparam int AxilAddrWidth = 18;
  localparam int AxilDataWidth = 32;

  // 360 MHz clock, four edges with rst_n low and 200 idle cycles after it rises
  localparam real HalfPeriod = 1.389;
  localparam int ResetEdges = 4;
  localparam int ReadyEdge = 3;
  localparam int IdleEdges = 200;

  logic                      clk;
  logic                      rst_n;
  logic                      s_axis_tvalid;
  wire                       s_axis_tready;
  logic [     DataWidth-1:0] s_axis_tdata;
  logic [     BeatBytes-1:0] s_axis_tkeep;
  logic                      s_axis_tlast;
  logic [TimestampWidth-1:0] s_axis_tuser;
  logic                      s_axis_b_tvalid;
  wire                       s_axis_b_tready;
  logic [     DataWidth-1:0] s_axis_b_tdata;
  logic [     BeatBytes-1:0] s_axis_b_tkeep;
  logic                      s_axis_b_tlast;
  logic [TimestampWidth-1:0] s_axis_b_tuser;
  wire                       m_dec_valid;
  wire  [   RecordWidth-1:0] m_dec_data;
  wire                       m_log_tvalid;
  logic                      m_log_tready;
  wire  [   RecordWidth-1:0] m_log_tdata;
  wire                       m_log_tlast;
  logic                      s_axil_awvalid;
  wire                       s_axil_awready;
  logic [ AxilAddrWidth-1:0] s_axil_awaddr;
  logic [               2:0] s_axil_awprot;
  logic                      s_axil_wvalid;
  wire                       s_axil_wready;
  logic [ AxilDataWidth-1:0] s_axil_wdata;
  logic [               3:0] s_axil_wstrb;
  wire                       s_axil_bvalid;
  logic                      s_axil_bready;
  wire  [               1:0] s_axil_bresp;
  logic                      s_axil_arvalid;
  wire                       s_axil_arready;
  logic [ AxilAddrWidth-1:0] s_axil_araddr;
  logic [               2:0] s_axil_arprot;
  wire                       s_axil_rvalid;
  logic                      s_axil_rready;
  wire  [ AxilDataWidth-1:0] s_axil_rdata;
  wire  [               1:0] s_axil_rresp;
  wire                       irq;

  // Every valid, ready and response bit
  wire [14:0] controls = {
    s_axis_tready,
    s_axis_b_tready,
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_rvalid,
    m_dec_valid,
    m_log_tvalid,
    irq,
    m_log_tlast,
    s_axil_bresp,
    s_axil_rresp
  };

  kw_top dut (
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

  int errors;
  int unknown_before;
  int checks;
  int edges_high;

  // Count a control output that is unknown or not at its expected value
  task automatic check(input string name, input logic [1:0] value, input int width,
                       input logic [1:0] expected, input bit exact, input string phase);
    logic [1:0] bits;
    string shown;
    bits = width == 1 ? {1'b0, value[0]} : value;
    if (width == 1) shown = $sformatf("%b", bits[0]);
    else shown = $sformatf("%b", bits);
    checks++;
    if ($isunknown(bits)) begin
      errors++;
      if (errors <= 20) $display("gls: %s is %s %s (at %0t)", name, shown, phase, $realtime);
    end else if (exact && bits !== expected) begin
      errors++;
      if (errors <= 20)
        $display("gls: %s is %s %s, where the specification gives %0d (at %0t)", name, shown,
                 phase, expected, $realtime);
    end
  endtask

  // Check every valid, ready and response output
  task automatic check_controls(input bit in_reset, input bit ready_due, input string phase);
    bit ready_known;
    ready_known = in_reset || edges_high >= ReadyEdge;
    check("s_axis_tready", s_axis_tready, 1, ready_due, ready_known, phase);
    check("s_axis_b_tready", s_axis_b_tready, 1, ready_due, ready_known, phase);
    check("s_axil_awready", s_axil_awready, 1, ready_due, ready_known, phase);
    check("s_axil_wready", s_axil_wready, 1, ready_due, ready_known, phase);
    check("s_axil_arready", s_axil_arready, 1, ready_due, ready_known, phase);
    check("s_axil_bvalid", s_axil_bvalid, 1, 2'b00, 1'b1, phase);
    check("s_axil_rvalid", s_axil_rvalid, 1, 2'b00, 1'b1, phase);
    check("m_dec_valid", m_dec_valid, 1, 2'b00, 1'b1, phase);
    check("m_log_tvalid", m_log_tvalid, 1, 2'b00, 1'b1, phase);
    check("irq", irq, 1, 2'b00, 1'b1, phase);
    check("m_log_tlast", m_log_tlast, 1, 2'b00, 1'b0, phase);
    check("s_axil_bresp", s_axil_bresp, 2, 2'b00, 1'b0, phase);
    check("s_axil_rresp", s_axil_rresp, 2, 2'b00, 1'b0, phase);
  endtask

  // Clock from the start, every register and RAM word unknown
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  initial begin
    int x_data;

    $timeformat(-9, 3, " ns", 0);
    errors = 0;
    checks = 0;
    edges_high = 0;

    // Hold every input valid low and every ready high. The data inputs are 0, or unknown with
    // +X_DATA, which a MAC or master may leave while its valid is low.
    x_data = $test$plusargs("X_DATA");
    s_axis_tvalid = 1'b0;
    s_axis_tdata = x_data ? 'x : '0;
    s_axis_tkeep = x_data ? 'x : '0;
    s_axis_tlast = x_data ? 'x : '0;
    s_axis_tuser = x_data ? 'x : '0;
    s_axis_b_tvalid = 1'b0;
    s_axis_b_tdata = x_data ? 'x : '0;
    s_axis_b_tkeep = x_data ? 'x : '0;
    s_axis_b_tlast = x_data ? 'x : '0;
    s_axis_b_tuser = x_data ? 'x : '0;
    m_log_tready = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = x_data ? 'x : '0;
    s_axil_awprot = x_data ? 'x : '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = x_data ? 'x : '0;
    s_axil_wstrb = x_data ? 'x : '0;
    s_axil_bready = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = x_data ? 'x : '0;
    s_axil_arprot = x_data ? 'x : '0;
    s_axil_rready = 1'b1;
    if (x_data) $display("gls: data inputs unknown while their valid is low");
    else $display("gls: data inputs zero while their valid is low");

    // Run two edges before the reset, with rst_n unknown. Some control output must be unknown
    // then, or the netlist did not start from unknown state and the check proves nothing.
    rst_n = 1'bx;
    repeat (2) @(posedge clk);
    #(HalfPeriod / 4);
    unknown_before = 0;
    foreach (controls[i]) if ($isunknown(controls[i])) unknown_before++;
    $display("gls: %0d of %0d control outputs unknown before reset", unknown_before, $bits(controls));
    if (unknown_before == 0) begin
      $display("GLS RESET FAILED, no control output is unknown before reset");
      $finish;
    end

    // Assert rst_n between edges, since it is asynchronous
    #(HalfPeriod / 2);
    rst_n = 1'b0;
    #(HalfPeriod / 4);
    check_controls(1'b1, 1'b0, "as rst_n falls");
    repeat (ResetEdges) begin
      @(negedge clk);
      check_controls(1'b1, 1'b0, "with rst_n low");
    end

    // Release rst_n between edges and count its edges high
    @(posedge clk);
    #(HalfPeriod / 2);
    rst_n = 1'b1;
    $display("gls: rst_n released at %0t", $realtime);
    repeat (IdleEdges) begin
      @(posedge clk);
      edges_high++;
      #(HalfPeriod / 2);
      check_controls(edges_high < ReadyEdge, edges_high >= ReadyEdge,
                     $sformatf("after rising edge %0d with rst_n high", edges_high));
    end

    if ($isunknown(m_dec_data)) $display("gls: note, m_dec_data has unknown bits with m_dec_valid low");
    if ($isunknown(m_log_tdata)) $display("gls: note, m_log_tdata has unknown bits with m_log_tvalid low");
    if (errors == 0) $display("GLS RESET PASSED, %0d checks over %0d edges", checks, IdleEdges);
    else $display("GLS RESET FAILED, %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
