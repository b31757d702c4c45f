// Population count

module kw_count_ones #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned COUNT_WIDTH = $clog2(WIDTH + 1)
) (
    input  logic [      WIDTH-1:0] bits_i,
    output logic [COUNT_WIDTH-1:0] count_o
);

  localparam int unsigned Levels = (WIDTH <= 1) ? 1 : $clog2(WIDTH);
  localparam int unsigned Leaves = 1 << Levels;

  // Add pairs level by level
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = Leaves >> level;

    logic [Nodes-1:0][COUNT_WIDTH-1:0] sum;

    if (level == 0) begin : g_leaf
      for (genvar n = 0; n < Nodes; n++) begin : g_bit
        if (n < WIDTH) begin : g_used
          assign sum[n] = COUNT_WIDTH'(bits_i[n]);
        end else begin : g_pad
          assign sum[n] = '0;
        end
      end
    end else begin : g_node
      for (genvar n = 0; n < Nodes; n++) begin : g_pair
        assign sum[n] = g_level[level-1].sum[2*n] + g_level[level-1].sum[2*n+1];
      end
    end
  end

  assign count_o = g_level[Levels].sum[0];

  // Assertions
  if (COUNT_WIDTH < $clog2(WIDTH + 1)) begin : g_narrow
    $error("count width %0d too narrow for %0d bits", COUNT_WIDTH, WIDTH);
  end

endmodule
