// Reset at the first step

module kw_fv_reset (
    input logic clk,
    input logic rst_n
);

  // The initial value is for the solver only, so the first step is always in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

endmodule
