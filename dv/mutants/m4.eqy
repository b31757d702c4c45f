# Mutant 4, kw_binner shadow_index, at the comparator index widths of the reduced (6) and shipped (10) builds
[gold]
read_verilog -sv <<EOT
module shadow_index (input logic [12:0] address, output logic [5:0] small_index, output logic [9:0] full_index);
  logic [12:0] offset;
  assign offset = address - 13'h0400;
  assign small_index = offset[5:0];
  assign full_index = offset[9:0];
endmodule
EOT
prep -top shadow_index

[gate]
read_verilog -sv <<EOT
module shadow_index (input logic [12:0] address, output logic [5:0] small_index, output logic [9:0] full_index);
  logic [12:0] offset;
  assign offset = address + 13'h0400;
  assign small_index = offset[5:0];
  assign full_index = offset[9:0];
endmodule
EOT
prep -top shadow_index

[strategy sat]
use sat
depth 1
