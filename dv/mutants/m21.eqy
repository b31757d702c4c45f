# Mutant 21, kw_state rule lookup guard, with the 4-bit type index of 16 types
[gold]
read_verilog -sv <<EOT
module rule_guard (input logic [3:0] type_index, output logic known);
  assign known = {28'd0, type_index} < 32'd16;
endmodule
EOT
prep -top rule_guard

[gate]
read_verilog -sv <<EOT
module rule_guard (input logic [3:0] type_index, output logic known);
  assign known = {28'd0, type_index} <= 32'd16;
endmodule
EOT
prep -top rule_guard

[strategy sat]
use sat
depth 1
