// Record log FIFO

module kw_log_fifo
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type data_t = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic  push_i,
    input  data_t data_i,
    output logic  drop_o,

    output logic  m_tvalid,
    input  logic  m_tready,
    output data_t m_tdata
);

  localparam int unsigned Depth = CFG.log_depth;
  localparam int unsigned PointerWidth = kw_idx_w(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [PointerWidth-1:0] pointer_t;

  function automatic pointer_t advance(pointer_t pointer);
    return (pointer == PointerWidth'(Depth - 1)) ? '0 : pointer + 1'b1;
  endfunction

  pointer_t                  write_pointer_q;
  pointer_t                  read_pointer_q;
  logic     [CountWidth-1:0] count_q;
  logic                      full;
  logic                      write_enable;
  logic                      read_enable;

  // A push into a full FIFO is dropped even when a pop frees an entry at the same edge
  assign full = count_q == CountWidth'(Depth);
  assign write_enable = push_i && !full;
  assign read_enable = m_tvalid && m_tready;
  assign drop_o = push_i && full;

  // Entries
  data_t [Depth-1:0] entry;

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    data_t entry_q;

    always_ff @(posedge clk) begin
      if (write_enable && write_pointer_q == PointerWidth'(i)) begin
        entry_q <= data_i;
      end
    end

    assign entry[i] = entry_q;
  end

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (write_enable) begin
        write_pointer_q <= advance(write_pointer_q);
      end
      if (read_enable) begin
        read_pointer_q <= advance(read_pointer_q);
      end
      count_q <= count_q + CountWidth'(write_enable) - CountWidth'(read_enable);
    end
  end

  assign m_tvalid = count_q != '0;
  assign m_tdata  = entry[read_pointer_q];

  // Assertions
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(Depth))
  else $error("kw_log_fifo: occupancy above depth");

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_enable |-> count_q < CountWidth'(Depth))
  else $error("kw_log_fifo: write into a full FIFO");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> count_q != '0)
  else $error("kw_log_fifo: read from an empty FIFO");

  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, write_pointer_q} < (PointerWidth + 1)'(Depth) &&
      {1'b0, read_pointer_q} < (PointerWidth + 1)'(Depth))
  else $error("kw_log_fifo: pointer out of range");

  a_pointer_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q == '0 || count_q == CountWidth'(Depth)) == (write_pointer_q == read_pointer_q))
  else $error("kw_log_fifo: pointers disagree with the occupancy");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=>
      m_tvalid && $stable(
      m_tdata
  ))
  else $error("kw_log_fifo: m_tvalid dropped or m_tdata changed before m_tready");

endmodule
