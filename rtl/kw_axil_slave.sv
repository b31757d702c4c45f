// AXI4-Lite slave port

module kw_axil_slave
  import kw_pkg::*;
#(
    // The configuration is not needed here. It is kept so that every unit has the same parameter list.
    /* verilator lint_off UNUSEDPARAM */
    parameter kw_cfg_t CFG = KW_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter type regq_t = logic,
    parameter type regd_t = logic
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [AxilAddrWidth-1:0] s_axil_awaddr,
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
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [AxilDataWidth-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

    // Register access
    output regq_t request_o,
    input  regd_t response_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlaveError = 2'b10;

  // Held requests
  logic                     aw_full;
  logic [AxilAddrWidth-1:0] aw_address;
  logic                     w_full;
  logic [AxilDataWidth-1:0] w_data;
  logic                     w_whole;
  logic                     ar_full;
  logic [AxilAddrWidth-1:0] ar_address;

  // Request in progress
  logic                     busy;
  logic                     busy_write;

  logic                     aw_take;
  logic                     w_take;
  logic                     ar_take;
  logic                     write_ready;
  logic                     read_ready;
  logic                     start_write;
  logic                     start_read;
  logic                     reject_write;
  logic                     aw_full_next;
  logic                     w_full_next;
  logic                     ar_full_next;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;

  // Pick the next request, write first
  assign write_ready = aw_full && w_full && !s_axil_bvalid;
  assign read_ready = ar_full && !s_axil_rvalid;
  assign start_write = !busy && write_ready && w_whole;
  assign reject_write = !busy && write_ready && !w_whole;
  assign start_read = !busy && !write_ready && read_ready;

  assign aw_full_next = aw_take || (aw_full && !start_write && !reject_write);
  assign w_full_next = w_take || (w_full && !start_write && !reject_write);
  assign ar_full_next = ar_take || (ar_full && !start_read);

  // Capture address and data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full        <= 1'b0;
      aw_address     <= '0;
      w_full         <= 1'b0;
      w_data         <= '0;
      w_whole        <= 1'b0;
      ar_full        <= 1'b0;
      ar_address     <= '0;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      s_axil_arready <= 1'b0;
    end else begin
      aw_full        <= aw_full_next;
      w_full         <= w_full_next;
      ar_full        <= ar_full_next;
      s_axil_awready <= !aw_full_next;
      s_axil_wready  <= !w_full_next;
      s_axil_arready <= !ar_full_next;
      if (aw_take) begin
        aw_address <= s_axil_awaddr;
      end
      if (w_take) begin
        w_data  <= s_axil_wdata;
        w_whole <= (s_axil_wstrb == 4'hF);
      end
      if (ar_take) begin
        ar_address <= s_axil_araddr;
      end
    end
  end

  // Start one request at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_o  <= '0;
      busy       <= 1'b0;
      busy_write <= 1'b0;
    end else begin
      request_o.valid <= 1'b0;
      if (start_write) begin
        request_o.valid   <= 1'b1;
        request_o.write   <= 1'b1;
        request_o.address <= aw_address;
        request_o.data    <= w_data;
        busy              <= 1'b1;
        busy_write        <= 1'b1;
      end else if (start_read) begin
        request_o.valid   <= 1'b1;
        request_o.write   <= 1'b0;
        request_o.address <= ar_address;
        request_o.data    <= '0;
        busy              <= 1'b1;
        busy_write        <= 1'b0;
      end else if (busy && response_i.valid) begin
        busy <= 1'b0;
      end
    end
  end

  // Write response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RespOkay;
    end else if (reject_write) begin
      // A partial write is refused here and never reaches the registers.
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= RespSlaveError;
    end else if (busy && busy_write && response_i.valid) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= response_i.error ? RespSlaveError : RespOkay;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // Read response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RespOkay;
      s_axil_rdata  <= '0;
    end else if (busy && !busy_write && response_i.valid) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rresp  <= response_i.error ? RespSlaveError : RespOkay;
      s_axil_rdata  <= response_i.error ? '0 : response_i.data;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  // Assertions
  logic write_open;
  logic read_open;

  // Track accepted transactions for the response checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      read_open  <= 1'b0;
    end else begin
      if (start_write || reject_write) begin
        write_open <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        write_open <= 1'b0;
      end
      if (start_read) begin
        read_open <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        read_open <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("kw_axil_slave: awvalid dropped or awaddr changed before awready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_wvalid && !s_axil_wready
                   |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("kw_axil_slave: wvalid dropped or wdata changed before wready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("kw_axil_slave: arvalid dropped or araddr changed before arready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("kw_axil_slave: bvalid dropped or bresp changed before bready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready
                   |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ))
  else $error("kw_axil_slave: rvalid dropped or rdata changed before rready");

  // Each holding register is a one-entry queue, open only while it is empty
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready |-> !aw_full)
  else $error("kw_axil_slave: awready high while a write address is held");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wready |-> !w_full)
  else $error("kw_axil_slave: wready high while a write data is held");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |-> !ar_full)
  else $error("kw_axil_slave: arready high while a read address is held");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> write_open)
  else $error("kw_axil_slave: write response without a write");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> read_open)
  else $error("kw_axil_slave: read response without a read");

  assert property (@(posedge clk) disable iff (!rst_n) (start_write || reject_write) |-> !write_open)
  else $error("kw_axil_slave: second write before the first response");

  assert property (@(posedge clk) disable iff (!rst_n) start_read |-> !read_open)
  else $error("kw_axil_slave: second read before the first response");

  assert property (@(posedge clk) disable iff (!rst_n) response_i.valid |-> busy)
  else $error("kw_axil_slave: register response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) request_o.valid |-> busy)
  else $error("kw_axil_slave: request started while idle");

  assert property (@(posedge clk) disable iff (!rst_n) busy && !response_i.valid |=> busy)
  else $error("kw_axil_slave: request dropped before its response");

endmodule
