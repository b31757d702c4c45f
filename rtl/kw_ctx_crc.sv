// Image CRC-32

module kw_ctx_crc
  import kw_pkg::*;
#(
    // The configuration is not needed here. It is kept so that every unit has the same parameter list.
    /* verilator lint_off UNUSEDPARAM */
    parameter kw_cfg_t CFG = KW_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         start_i,
    input  logic         beat_valid_i,
    input  logic [127:0] beat_data_i,
    output logic [ 31:0] crc_o
);

  localparam int unsigned BeatBits = 128;
  localparam logic [31:0] Polynomial = 32'hEDB8_8320;
  localparam logic [31:0] Preset = 32'hFFFF_FFFF;

  logic [31:0] remainder;

  // Fold one beat into the reflected remainder, bit 0 first
  function automatic logic [31:0] crc_fold(logic [31:0] value, logic [BeatBits-1:0] data);
    logic [31:0] folded;
    folded = value;
    for (int i = 0; i < BeatBits; i++) begin
      folded = (folded >> 1) ^ ((folded[0] ^ data[i]) ? Polynomial : 32'h0);
    end
    return folded;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder <= Preset;
    end else if (start_i) begin
      remainder <= Preset;
    end else if (beat_valid_i) begin
      remainder <= crc_fold(remainder, beat_data_i);
    end
  end

  assign crc_o = ~remainder;

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !beat_valid_i)
  else $error("kw_ctx_crc: beat in the same cycle as the start");

endmodule
