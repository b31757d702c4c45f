// Datagram sequence number at a line port

module kw_arbiter_sequence
  import kw_pkg::*;
#(
    localparam int unsigned NumberWidth = 32
) (
    input logic clk,
    input logic rst_n,

    // Beat fields of the line in their capture cycle
    input logic                 valid_i,
    input logic                 first_i,
    input logic [DataWidth-1:0] data_i,
    input logic                 start_i,
    input logic [          3:0] start_position_i,

    // Sequence field setting, sampled with the first beat
    input logic [7:0] offset_i,
    input logic       wide_i,
    input logic       big_endian_i,

    output logic [NumberWidth-1:0] number_o,
    output logic                   sequence_o,
    output logic                   early_o,
    output logic                   passed_o
);

  localparam int unsigned NumberBytes = NumberWidth / 8;
  localparam int unsigned PositionWidth = $clog2(BeatBytes);
  localparam int unsigned RelativeWidth = 10;

  typedef logic signed [RelativeWidth-1:0] relative_t;

  // Payload offsets of the compared bytes and of the field's last byte
  relative_t [NumberBytes-1:0] byte_offset_q;
  relative_t                   last_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_offset_q <= '0;
      last_offset_q <= '0;
    end else if (valid_i && first_i) begin
      for (int j = 0; j < NumberBytes; j++) begin
        if (big_endian_i) begin
          byte_offset_q[j] <= relative_t'(offset_i) + (wide_i ? relative_t'(7 - j) :
              relative_t'(3 - j));
        end else begin
          byte_offset_q[j] <= relative_t'(offset_i) + relative_t'(j);
        end
      end
      last_offset_q <= relative_t'(offset_i) + (wide_i ? relative_t'(7) : relative_t'(3));
    end
  end

  // Position of each byte relative to the current beat
  logic                        started_q;
  relative_t [NumberBytes-1:0] byte_relative_q;
  relative_t                   last_relative_q;
  relative_t [NumberBytes-1:0] byte_relative;
  relative_t                   last_relative;
  logic                        live;

  assign live = valid_i && !first_i && (started_q || start_i);

  always_comb begin
    for (int j = 0; j < NumberBytes; j++) begin
      byte_relative[j] = started_q ? byte_relative_q[j] :
          byte_offset_q[j] + relative_t'(start_position_i);
    end
    last_relative = started_q ? last_relative_q : last_offset_q + relative_t'(start_position_i);
  end

  // Pick the bytes that land in this beat
  logic [NumberBytes-1:0]      byte_here;
  logic [NumberBytes-1:0][7:0] byte_value;
  logic                        last_here;

  for (genvar j = 0; j < NumberBytes; j++) begin : g_byte
    logic [PositionWidth-1:0] position;

    // Take the byte position through an unsigned net, because the Yosys slang front end
    // sign-extends a part-select of a signed variable
    assign position = byte_relative[j][PositionWidth-1:0];
    assign byte_here[j] = live && byte_relative[j] >= 0 &&
        byte_relative[j] < relative_t'(BeatBytes);
    assign byte_value[j] = data_i[8*position+:8];
  end

  assign last_here = live && last_relative >= 0 && last_relative < relative_t'(BeatBytes);

  // Hold the bytes seen so far
  logic [NumberBytes-1:0][7:0] byte_q;
  logic                        complete_q;
  logic                        passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q       <= 1'b0;
      byte_relative_q <= '0;
      last_relative_q <= '0;
      byte_q          <= '0;
      complete_q      <= 1'b0;
      passed_q        <= 1'b0;
    end else if (valid_i) begin
      if (first_i) begin
        started_q  <= 1'b0;
        complete_q <= 1'b0;
        passed_q   <= 1'b0;
      end else begin
        started_q <= started_q || start_i;
        for (int j = 0; j < NumberBytes; j++) begin
          byte_relative_q[j] <= byte_relative[j] - relative_t'(BeatBytes);
          if (byte_here[j]) byte_q[j] <= byte_value[j];
        end
        last_relative_q <= last_relative - relative_t'(BeatBytes);
        complete_q      <= complete_q || last_here;
        passed_q        <= passed_q || sequence_o;
      end
    end
  end

  for (genvar j = 0; j < NumberBytes; j++) begin : g_number
    assign number_o[8*j+:8] = byte_here[j] ? byte_value[j] : byte_q[j];
  end

  // The sequence beat is the later of the last byte's beat and the beat after the payload start
  assign sequence_o = live && started_q && !passed_q && (complete_q || last_here);
  assign early_o = complete_q;
  assign passed_o = passed_q;

  // Assertions
  // Bytes seen in this frame, for the completeness check only
  logic [NumberBytes-1:0] byte_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) byte_seen_q <= '0;
    else if (valid_i) byte_seen_q <= first_i ? '0 : byte_seen_q | byte_here;
  end

  property p_one_sequence_beat;
    @(posedge clk) disable iff (!rst_n) sequence_o |-> !passed_q;
  endproperty
  a_one_sequence_beat :
  assert property (p_one_sequence_beat);

  property p_sequence_after_start;
    @(posedge clk) disable iff (!rst_n) sequence_o |-> started_q && !start_i;
  endproperty
  a_sequence_after_start :
  assert property (p_sequence_after_start);

  property p_complete_at_sequence;
    @(posedge clk) disable iff (!rst_n) sequence_o |-> &(byte_here | byte_seen_q);
  endproperty
  a_complete_at_sequence :
  assert property (p_complete_at_sequence);

endmodule
