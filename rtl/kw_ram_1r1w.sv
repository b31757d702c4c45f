// Two-port RAM wrapper

module kw_ram_1r1w
  import kw_pkg::*;
#(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic                       read_enable_i,
    input  logic [kw_idx_w(DEPTH)-1:0] read_address_i,
    output logic [          WIDTH-1:0] read_data_o,

    input logic                       write_enable_i,
    input logic [kw_idx_w(DEPTH)-1:0] write_address_i,
    input logic [          WIDTH-1:0] write_data_i
);

`ifndef KW_RAM_MACRO

  // Behavioral array, read before write on one address
  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable_i) begin
      memory[write_address_i] <= write_data_i;
    end
    if (read_enable_i) begin
      read_data_o <= memory[read_address_i];
    end
  end

`else

  // Tiles of fakeregfile_128x64
  localparam int unsigned TileDepth = 128;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileAddressWidth = 7;
  localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int unsigned RowWidth = kw_idx_w(Rows);
  localparam int unsigned PaddedWidth = Columns * TileWidth;
  localparam int unsigned PaddedAddressWidth = TileAddressWidth + RowWidth;

  logic [PaddedAddressWidth-1:0]                  read_address_padded;
  logic [PaddedAddressWidth-1:0]                  write_address_padded;
  logic [  TileAddressWidth-1:0]                  read_tile_address;
  logic [  TileAddressWidth-1:0]                  write_tile_address;
  logic [          RowWidth-1:0]                  read_row;
  logic [          RowWidth-1:0]                  write_row;
  logic [          RowWidth-1:0]                  read_row_q;
  logic [       PaddedWidth-1:0]                  write_data_padded;
  logic [              Rows-1:0][PaddedWidth-1:0] row_data;

  // Split the address into row and tile address
  assign read_address_padded = PaddedAddressWidth'(read_address_i);
  assign write_address_padded = PaddedAddressWidth'(write_address_i);
  assign read_tile_address = read_address_padded[TileAddressWidth-1:0];
  assign write_tile_address = write_address_padded[TileAddressWidth-1:0];
  assign read_row = read_address_padded[PaddedAddressWidth-1:TileAddressWidth];
  assign write_row = write_address_padded[PaddedAddressWidth-1:TileAddressWidth];
  assign write_data_padded = PaddedWidth'(write_data_i);

  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeregfile_128x64 u_tile (
          .rclk     (clk),
          .ren_in   (read_enable_i && read_row == RowWidth'(r)),
          .raddr_in (read_tile_address),
          .rdata_out(row_data[r][c*TileWidth+:TileWidth]),
          .wclk     (clk),
          .wen_in   (write_enable_i && write_row == RowWidth'(r)),
          .waddr_in (write_tile_address),
          .wdata_in (write_data_padded[c*TileWidth+:TileWidth]),
          .wmask_in ({TileWidth{1'b1}})
      );
    end
  end

  // Remember the row of the last read for the output select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_q <= '0;
    end else if (read_enable_i) begin
      read_row_q <= read_row;
    end
  end

  assign read_data_o = row_data[read_row_q][WIDTH-1:0];

`endif

  // Assertions
  property p_read_in_range;
    @(posedge clk) disable iff (!rst_n) read_enable_i |-> 32'(read_address_i) < DEPTH;
  endproperty
  a_read_in_range :
  assert property (p_read_in_range)
  else $error("read address %0d beyond depth %0d", read_address_i, DEPTH);

  property p_write_in_range;
    @(posedge clk) disable iff (!rst_n) write_enable_i |-> 32'(write_address_i) < DEPTH;
  endproperty
  a_write_in_range :
  assert property (p_write_in_range)
  else $error("write address %0d beyond depth %0d", write_address_i, DEPTH);

endmodule
