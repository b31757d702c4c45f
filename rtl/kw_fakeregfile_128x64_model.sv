// Simulation model of the fakeregfile_128x64 macro

// Synthesis reads the macro as a black box and leaves this file out, so the model
// only exists when the tiled RAM build is simulated.
`ifdef KW_RAM_MACRO

// The module takes the macro's name, not the file's.
/* verilator lint_off DECLFILENAME */
// verilog_lint: waive module-filename
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,

    input logic        wclk,
    input logic        wen_in,
    input logic [ 6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);
  /* verilator lint_on DECLFILENAME */

  localparam int unsigned Words = 128;

  logic [63:0] storage[Words];

  // Write the bits selected by the mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Register the read; a read of the address being written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule

`endif
