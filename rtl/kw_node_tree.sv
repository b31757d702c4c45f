// Node slots of one tree

module kw_node_tree
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type entry_t = logic,
    parameter type bins_t = logic,
    parameter type group_t = logic,
    localparam int unsigned NodesPerTree = kw_nodes(CFG.depth),
    localparam int unsigned GroupWidth = $clog2(ImageNodeStride / 4)
) (
    input logic clk,
    input logic rst_n,

    // Shadow write, one enable per copy
    input logic   [             1:0] write_i,
    input logic   [NodesPerTree-1:0] write_node_i,
    input entry_t                    write_entry_i,

    // Slot at E6 and the bins of every feature code
    input logic  valid_i,
    input logic  first_i,
    input logic  parity_i,
    input logic  context_i,
    input bins_t bins_i,

    // Group of four entries of both copies
    input  logic   [GroupWidth-1:0] read_group_i,
    output group_t [           1:0] read_o,

    output logic [NodesPerTree-1:0] dirs_o
);

  localparam int unsigned NodeSlots = ImageNodeStride;
  localparam int unsigned Groups = 1 << GroupWidth;

  typedef entry_t [NodeSlots-1:0] tree_image_t;
  typedef group_t [Groups-1:0] tree_groups_t;

  // Configuration registers, two copies
  tree_image_t [1:0] image;

  for (genvar c = 0; c < 2; c++) begin : g_copy
    for (genvar n = 0; n < NodeSlots; n++) begin : g_node
      if (n < NodesPerTree) begin : g_slot
        entry_t entry_q;

        always_ff @(posedge clk) begin
          if (write_i[c] && write_node_i[n]) begin
            entry_q <= write_entry_i;
          end
        end

        assign image[c][n] = entry_q;
      end else begin : g_reserved
        assign image[c][n] = '0;
      end
    end
  end

  // Direction banks by message parity
  logic [NodesPerTree-1:0] bank_even_q;
  logic [NodesPerTree-1:0] bank_odd_q;
  logic [NodesPerTree-1:0] bank_held;
  logic [NodesPerTree-1:0] bank_next;

  assign bank_held = parity_i ? bank_odd_q : bank_even_q;

  // Compute each node's next direction
  // The nodes are a loop rather than generate scopes, because Verilator turns every generate
  // scope into flat code of its own.
  always_comb begin
    for (int n = 0; n < NodesPerTree; n++) begin
      entry_t node;

      node = context_i ? image[1][n] : image[0][n];

      // A present feature wins over the default loaded by the start marker
      bank_next[n] = !valid_i ? bank_held[n] : bins_i[node.feature].present ?
          bins_i[node.feature].bin > node.rank : first_i ? node.default_right : bank_held[n];
    end
  end

  // Update the bank of the slot's parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_even_q <= '0;
      bank_odd_q  <= '0;
    end else if (valid_i) begin
      if (parity_i) begin
        bank_odd_q <= bank_next;
      end else begin
        bank_even_q <= bank_next;
      end
    end
  end

  assign dirs_o = bank_next;

  // Select the read group in both copies
  for (genvar c = 0; c < 2; c++) begin : g_read
    tree_groups_t groups;

    assign groups = image[c];
    assign read_o[c] = groups[read_group_i];
  end

  // Assertions
  property p_bank_hold_idle;
    @(posedge clk) disable iff (!rst_n) !valid_i |=> $stable(
        bank_even_q
    ) && $stable(
        bank_odd_q
    );
  endproperty

  property p_bank_hold_even;
    @(posedge clk) disable iff (!rst_n) valid_i && parity_i |=> $stable(
        bank_even_q
    );
  endproperty

  property p_bank_hold_odd;
    @(posedge clk) disable iff (!rst_n) valid_i && !parity_i |=> $stable(
        bank_odd_q
    );
  endproperty

  property p_bank_load;
    @(posedge clk) disable iff (!rst_n) valid_i |=> ($past(
        parity_i
    ) ? bank_odd_q : bank_even_q) == $past(
        dirs_o
    );
  endproperty

  a_bank_hold_idle :
  assert property (p_bank_hold_idle)
  else $error("kw_node_tree: a bank changed without a valid slot");

  a_bank_hold_even :
  assert property (p_bank_hold_even)
  else $error("kw_node_tree: the even bank changed on an odd slot");

  a_bank_hold_odd :
  assert property (p_bank_hold_odd)
  else $error("kw_node_tree: the odd bank changed on an even slot");

  a_bank_load :
  assert property (p_bank_load)
  else $error("kw_node_tree: the bank does not hold the directions given to kw_tree");

endmodule
