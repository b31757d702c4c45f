// Node slots and direction banks

module kw_node
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type slot_t = logic,
    parameter type fbin_bus_t = logic,
    parameter type dirs_t = logic,
    parameter type shw_t = logic,
    parameter type rbq_t = logic,
    parameter type rbd_t = logic
) (
    input logic clk,
    input logic rst_n,

    input slot_t     slot_i,
    input fbin_bus_t bin_i,

    input  shw_t shadow_i,
    input  rbq_t readback_i,
    output rbd_t readback_o,

    output dirs_t dirs_o
);

  localparam int unsigned NodesPerTree = kw_nodes(CFG.depth);
  localparam int unsigned NodeSlots = ImageNodeStride;
  localparam int unsigned NodeIndexWidth = $clog2(ImageNodeStride);
  localparam int unsigned TreeSlots = (ImageLeafBase - ImageNodeBase) / ImageNodeStride;
  localparam int unsigned TreeSlotWidth = $clog2(TreeSlots);
  localparam int unsigned NodeFeatureWidth = 5;
  localparam int unsigned FeatureSlots = 1 << NodeFeatureWidth;
  localparam int unsigned WordsPerRead = 4;

  // Image word fields
  localparam int unsigned DefaultRightBit = 16;
  localparam int unsigned RankLsb = 8;
  localparam int unsigned FeatureLsb = 0;

  typedef struct packed {
    logic                        default_right;
    logic [RankWidth-1:0]        rank;
    logic [NodeFeatureWidth-1:0] feature;
  } node_cfg_t;

  typedef node_cfg_t [CFG.trees-1:0][NodeSlots-1:0] node_image_t;

  // Decode the shadow write
  logic                           write_node_region;
  logic      [ TreeSlotWidth-1:0] write_tree;
  logic      [NodeIndexWidth-1:0] write_node;
  node_cfg_t                      write_entry;

  assign write_node_region = shadow_i.valid && (shadow_i.address >> $clog2(ImageNodeBase)) == 1;
  assign write_tree = shadow_i.address[NodeIndexWidth+:TreeSlotWidth];
  assign write_node = shadow_i.address[NodeIndexWidth-1:0];
  assign write_entry = '{
          default_right: shadow_i.data[DefaultRightBit],
          rank: shadow_i.data[RankLsb+:RankWidth],
          feature: shadow_i.data[FeatureLsb+:NodeFeatureWidth]
      };

  // Decode the tree and node once and combine the two selects at each entry
  logic [1:0][CFG.trees-1:0] write_tree_hit;
  logic [NodesPerTree-1:0] write_node_hit;

  for (genvar c = 0; c < 2; c++) begin : g_write_copy
    for (genvar t = 0; t < CFG.trees; t++) begin : g_write_tree
      assign write_tree_hit[c][t] = write_node_region && shadow_i.copy == 1'(c) &&
          write_tree == TreeSlotWidth'(t);
    end
  end

  for (genvar n = 0; n < NodesPerTree; n++) begin : g_write_node
    assign write_node_hit[n] = write_node == NodeIndexWidth'(n);
  end

  // Configuration registers, two copies
  node_image_t [1:0] node_image;

  for (genvar c = 0; c < 2; c++) begin : g_copy
    for (genvar t = 0; t < CFG.trees; t++) begin : g_tree
      for (genvar n = 0; n < NodeSlots; n++) begin : g_node
        if (n < NodesPerTree) begin : g_slot
          node_cfg_t entry_q;

          always_ff @(posedge clk) begin
            if (write_tree_hit[c][t] && write_node_hit[n]) begin
              entry_q <= write_entry;
            end
          end

          assign node_image[c][t][n] = entry_q;
        end else begin : g_reserved
          assign node_image[c][t][n] = '0;
        end
      end
    end
  end

  // Pad the bins to every feature code, so each node selects with one 32:1 mux
  typedef struct packed {
    logic                present;
    logic [BinWidth-1:0] bin;
  } node_bin_t;

  node_bin_t [FeatureSlots-1:0] feature_bin;

  for (genvar f = 0; f < FeatureSlots; f++) begin : g_bin
    if (f < CFG.features) begin : g_used
      assign feature_bin[f] = '{present: bin_i[f].present, bin: bin_i[f].bin};
    end else begin : g_absent
      assign feature_bin[f] = '0;
    end
  end

  // Direction banks by message parity
  dirs_t bank_even_q;
  dirs_t bank_odd_q;
  dirs_t bank_held;
  dirs_t bank_next;

  assign bank_held = slot_i.parity ? bank_odd_q : bank_even_q;

  // Compute each node's next direction
  // The nodes are a loop rather than generate scopes, because Verilator turns every generate
  // scope into flat code.
  always_comb begin
    for (int t = 0; t < CFG.trees; t++) begin
      for (int n = 0; n < NodesPerTree; n++) begin
        node_cfg_t node;
        node_bin_t selected;

        node = slot_i.context_id ? node_image[1][t][n] : node_image[0][t][n];
        selected = feature_bin[node.feature];

        // A present feature wins over the default loaded by the start marker
        bank_next[t][n] = !slot_i.valid ? bank_held[t][n] : selected.present ?
            selected.bin > node.rank : slot_i.first ? node.default_right : bank_held[t][n];
      end
    end
  end

  // Update the bank of the slot's parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_even_q <= '0;
      bank_odd_q  <= '0;
    end else if (slot_i.valid) begin
      if (slot_i.parity) begin
        bank_odd_q <= bank_next;
      end else begin
        bank_even_q <= bank_next;
      end
    end
  end

  assign dirs_o = bank_next;

  // Read back four aligned words
  localparam int unsigned Groups = NodeSlots / WordsPerRead;
  localparam int unsigned GroupWidth = $clog2(Groups);

  typedef node_cfg_t [WordsPerRead-1:0] node_group_t;
  typedef node_group_t [Groups-1:0] tree_groups_t;

  logic                            read_node_region;
  logic        [TreeSlotWidth-1:0] read_tree;
  logic        [   GroupWidth-1:0] read_group;
  node_group_t                     read_entries;
  rbd_t                            read_words;

  assign read_node_region = readback_i.valid && (readback_i.address >> $clog2(ImageNodeBase)) == 1;
  assign read_tree = readback_i.address[NodeIndexWidth+:TreeSlotWidth];
  assign read_group = readback_i.address[NodeIndexWidth-1:2];

  // Select the group in every tree, then the tree, then the copy
  node_group_t [1:0][TreeSlots-1:0] tree_group;
  node_group_t [1:0]                copy_group;

  for (genvar c = 0; c < 2; c++) begin : g_read_copy
    for (genvar t = 0; t < TreeSlots; t++) begin : g_read_tree
      if (t < CFG.trees) begin : g_used
        tree_groups_t groups;

        assign groups = node_image[c][t];
        assign tree_group[c][t] = groups[read_group];
      end else begin : g_absent
        assign tree_group[c][t] = '0;
      end
    end

    assign copy_group[c] = tree_group[c][read_tree];
  end

  assign read_entries = copy_group[readback_i.copy];

  for (genvar k = 0; k < WordsPerRead; k++) begin : g_read_word
    node_cfg_t entry;

    assign entry = read_node_region ? read_entries[k] : '0;
    assign read_words[32*k+:32] = 32'({
      entry.default_right,
      (DefaultRightBit - RankLsb - RankWidth)'(0),
      entry.rank,
      (RankLsb - FeatureLsb - NodeFeatureWidth)'(0),
      entry.feature
    });
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_o <= '0;
    end else begin
      readback_o <= read_words;
    end
  end

  // Collect the fields this unit leaves unread
  logic unused_inputs;

  assign unused_inputs = ^{slot_i, shadow_i, readback_i};

  // Assertions
  property p_bank_hold_idle;
    @(posedge clk) disable iff (!rst_n) !slot_i.valid |=> $stable(
        bank_even_q
    ) && $stable(
        bank_odd_q
    );
  endproperty

  property p_bank_hold_even;
    @(posedge clk) disable iff (!rst_n) slot_i.valid && slot_i.parity |=> $stable(
        bank_even_q
    );
  endproperty

  property p_bank_hold_odd;
    @(posedge clk) disable iff (!rst_n) slot_i.valid && !slot_i.parity |=> $stable(
        bank_odd_q
    );
  endproperty

  property p_bank_load;
    @(posedge clk) disable iff (!rst_n) slot_i.valid |=> ($past(
        slot_i.parity
    ) ? bank_odd_q : bank_even_q) == $past(
        dirs_o
    );
  endproperty

  a_bank_hold_idle :
  assert property (p_bank_hold_idle)
  else $error("kw_node: a bank changed without a valid slot");

  a_bank_hold_even :
  assert property (p_bank_hold_even)
  else $error("kw_node: the even bank changed on an odd slot");

  a_bank_hold_odd :
  assert property (p_bank_hold_odd)
  else $error("kw_node: the odd bank changed on an even slot");

  a_bank_load :
  assert property (p_bank_load)
  else $error("kw_node: the bank does not hold the directions given to kw_tree");

endmodule
