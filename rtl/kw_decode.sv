// One-hot decoder

module kw_decode #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned COUNT = 1 << WIDTH
) (
    input  logic             enable_i,
    input  logic [WIDTH-1:0] index_i,
    output logic [COUNT-1:0] select_o
);

  // Decode one more index bit per level, so each level costs as many gates as it has outputs
  for (genvar level = 0; level <= WIDTH; level++) begin : g_level
    localparam int unsigned Outputs = 1 << level;

    logic [Outputs-1:0] select;

    if (level == 0) begin : g_root
      assign select = enable_i;
    end else begin : g_split
      for (genvar n = 0; n < Outputs; n++) begin : g_output
        if (n < Outputs / 2) begin : g_low
          assign select[n] = g_level[level-1].select[n] && !index_i[level-1];
        end else begin : g_high
          assign select[n] = g_level[level-1].select[n-Outputs/2] && index_i[level-1];
        end
      end
    end
  end

  assign select_o = g_level[WIDTH].select[COUNT-1:0];

  // Assertions
  if (COUNT > (1 << WIDTH)) begin : g_short
    $error("%0d outputs need more than %0d index bits", COUNT, WIDTH);
  end

endmodule
