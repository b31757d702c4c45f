// Proof cover point

module kw_fv_cover (
    input logic clk,
    input logic enable,
    input logic holds
);

  always_ff @(posedge clk) begin
    if (enable) cover (holds);
  end

endmodule
