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
  localparam int unsigned CrcBits = 32;
  localparam int unsigned InputBits = BeatBits + CrcBits;
  localparam logic [CrcBits-1:0] Polynomial = 32'hEDB8_8320;
  localparam logic [CrcBits-1:0] Preset = 32'hFFFF_FFFF;

  typedef logic [CrcBits-1:0][InputBits-1:0] matrix_t;

  // Fold one beat into the reflected remainder, bit 0 first
  function automatic logic [CrcBits-1:0] crc_fold(logic [CrcBits-1:0] value,
                                                  logic [BeatBits-1:0] data);
    logic [CrcBits-1:0] folded;
    folded = value;
    for (int i = 0; i < BeatBits; i++) begin
      folded = (folded >> 1) ^ ((folded[0] ^ data[i]) ? Polynomial : '0);
    end
    return folded;
  endfunction

  // Tabulate which inputs feed each remainder bit
  function automatic matrix_t crc_matrix();
    matrix_t               matrix;
    logic    [CrcBits-1:0] column;
    for (int k = 0; k < InputBits; k++) begin
      if (k < CrcBits) begin
        column = crc_fold(CrcBits'(1) << k, '0);
      end else begin
        column = crc_fold('0, BeatBits'(1) << (k - CrcBits));
      end
      for (int b = 0; b < CrcBits; b++) begin
        matrix[b][k] = column[b];
      end
    end
    return matrix;
  endfunction

  // The fold is applied through its constant matrix, so that every remainder bit is one balanced
  // XOR tree. Unrolling the bit-serial fold instead gives a chain about forty gates deep.
  localparam matrix_t FoldMatrix = crc_matrix();

  logic [CrcBits-1:0] remainder;
  logic [CrcBits-1:0] remainder_next;

  // Fold the beat
  for (genvar b = 0; b < CrcBits; b++) begin : g_bit
    assign remainder_next[b] = ^(FoldMatrix[b] &{beat_data_i, remainder});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder <= Preset;
    end else if (start_i) begin
      remainder <= Preset;
    end else if (beat_valid_i) begin
      remainder <= remainder_next;
    end
  end

  assign crc_o = ~remainder;

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !beat_valid_i)
  else $error("kw_ctx_crc: beat in the same cycle as the start");

  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_i |-> remainder_next == crc_fold(
      remainder, beat_data_i
  ))
  else $error("kw_ctx_crc: matrix fold disagrees with the bit-serial fold");

endmodule
