// Node slots of one tree

module kw_node_tree
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type entry_t = logic,
    parameter type bins_t = logic,
    parameter type group_t = logic,
    localparam int unsigned NodesPerTree = kw_nodes(CFG.depth),
    localparam int unsigned NodeIndexWidth = $clog2(ImageNodeStride),
    localparam int unsigned GroupWidth = $clog2(ImageNodeStride / 4)
) (
    input logic clk,
    input logic rst_n,

    // Shadow write, one enable per copy
    input logic   [               1:0] write_i,
    input logic   [NodeIndexWidth-1:0] write_node_i,
    input entry_t                      write_entry_i,

    // Slot at E6 and the bins of every feature code
    input logic  valid_i,
    input logic  first_i,
    input logic  parity_i,
    input logic  context_i,
    input bins_t bins_i,

    // Readback request and its answer, a group of four entries of one copy
    input  logic                    read_i,
    input  logic                    read_copy_i,
    input  logic   [GroupWidth-1:0] read_group_i,
    output group_t                  answer_o,

    output logic [NodesPerTree-1:0] dirs_o
);

  localparam int unsigned NodeSlots = ImageNodeStride;
  localparam int unsigned Groups = 1 << GroupWidth;

  typedef entry_t [NodeSlots-1:0] tree_image_t;
  typedef group_t [Groups-1:0] tree_groups_t;

  // Register this tree's copy of the shadow write
  logic   [               1:0] write_q;
  logic   [NodeIndexWidth-1:0] write_node_q;
  entry_t                      write_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
    end else begin
      write_q <= write_i;
    end
  end

  always_ff @(posedge clk) begin
    write_node_q  <= write_node_i;
    write_entry_q <= write_entry_i;
  end

  // Decode the node
  logic [NodesPerTree-1:0] write_node_hit;

  for (genvar n = 0; n < NodesPerTree; n++) begin : g_write_node
    assign write_node_hit[n] = write_node_q == NodeIndexWidth'(n);
  end

  // Configuration registers, two copies
  tree_image_t [1:0] image;

  for (genvar c = 0; c < 2; c++) begin : g_copy
    for (genvar n = 0; n < NodeSlots; n++) begin : g_node
      if (n < NodesPerTree) begin : g_slot
        entry_t entry_q;

        always_ff @(posedge clk) begin
          if (write_q[c] && write_node_hit[n]) begin
            entry_q <= write_entry_q;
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

  // Register this tree's copy of the readback request
  logic                  read_q;
  logic                  read_copy_q;
  logic [GroupWidth-1:0] read_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_i;
    end
  end

  always_ff @(posedge clk) begin
    read_copy_q  <= read_copy_i;
    read_group_q <= read_group_i;
  end

  // Select the read group in both copies, then the copy
  group_t [1:0] read_entries;

  for (genvar c = 0; c < 2; c++) begin : g_read
    tree_groups_t groups;

    assign groups = image[c];
    assign read_entries[c] = groups[read_group_q];
  end

  // Register the answer, zero unless this tree is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_o <= '0;
    end else begin
      answer_o <= read_q ? read_entries[read_copy_q] : '0;
    end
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

  a_write_one_node :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_node_hit))
  else $error("kw_node_tree: a shadow write selects more than one node");

  a_write_copy :
  assert property (@(posedge clk) disable iff (!rst_n) write_q == $past(
      write_i
  ) && (write_q == '0 || write_node_q == $past(
      write_node_i
  ) && write_entry_q == $past(
      write_entry_i
  )))
  else $error("kw_node_tree: the tree copy of the shadow write differs from its source");

  a_read_copy :
  assert property (@(posedge clk) disable iff (!rst_n) read_q == $past(
      read_i
  ) && (!read_q || read_copy_q == $past(
      read_copy_i
  ) && read_group_q == $past(
      read_group_i
  )))
  else $error("kw_node_tree: the tree copy of the readback request differs from its source");

  a_answer_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !read_q |=> answer_o == '0)
  else $error("kw_node_tree: a tree answered without a readback request");

endmodule
