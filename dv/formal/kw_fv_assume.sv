// Proof assumption

module kw_fv_assume (
    input logic clk,
    input logic enable,
    input logic holds
);

  always_ff @(posedge clk) begin
    if (enable) assume (holds);
  end

endmodule
