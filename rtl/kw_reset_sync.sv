// Reset synchronizer

module kw_reset_sync
  import kw_pkg::*;
#(
    // The configuration is not needed here. It is kept so that every unit has the same parameter list.
    /* verilator lint_off UNUSEDPARAM */
    parameter kw_cfg_t CFG = KW_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_o
);

  localparam int unsigned Stages = 2;

  // The last stage drives the asynchronous reset of the block, as a synchronizer must.
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] release_q;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_n_o = release_q[Stages-1];

  // Assertions
  assert property (@(posedge clk) !rst_n |-> !rst_n_o)
  else $error("kw_reset_sync: internal reset released while rst_n is low");

  assert property (@(posedge clk) $rose(rst_n_o) |-> $past(rst_n) && $past(release_q[0]))
  else $error("kw_reset_sync: release without two edges of rst_n high");

endmodule
