// Balanced multiplexer

module kw_mux #(
    parameter int unsigned COUNT = 4,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned SELECT_WIDTH = (COUNT <= 2) ? 1 : $clog2(COUNT)
) (
    input  logic [       COUNT-1:0][WIDTH-1:0] data_i,
    input  logic [SELECT_WIDTH-1:0]            select_i,
    output logic [       WIDTH-1:0]            data_o
);

  localparam int unsigned Leaves = 1 << SELECT_WIDTH;

  // Halve the candidates with one select bit per level
  for (genvar level = 0; level <= SELECT_WIDTH; level++) begin : g_level
    localparam int unsigned Nodes = Leaves >> level;

    logic [Nodes-1:0][WIDTH-1:0] node;

    if (level == 0) begin : g_leaf
      for (genvar n = 0; n < Nodes; n++) begin : g_input
        if (n < COUNT) begin : g_used
          assign node[n] = data_i[n];
        end else begin : g_pad
          assign node[n] = '0;
        end
      end
    end else begin : g_node
      for (genvar n = 0; n < Nodes; n++) begin : g_pair
        assign node[n] = select_i[level-1] ? g_level[level-1].node[2*n+1] :
            g_level[level-1].node[2*n];
      end
    end
  end

  assign data_o = g_level[SELECT_WIDTH].node[0];

  // Assertions
  if (COUNT > Leaves) begin : g_short
    $error("%0d inputs need more than %0d select bits", COUNT, SELECT_WIDTH);
  end

endmodule
