// Proof assertion

module kw_fv_assert (
    input logic clk,
    input logic enable,
    input logic holds
);

  always_ff @(posedge clk) begin
    if (enable) assert (holds);
  end

endmodule
