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

  // Configuration registers, two copies
  node_image_t [1:0] node_image;

  for (genvar c = 0; c < 2; c++) begin : g_copy
    for (genvar t = 0; t < CFG.trees; t++) begin : g_tree
      for (genvar n = 0; n < NodeSlots; n++) begin : g_node
        if (n < NodesPerTree) begin : g_slot
          node_cfg_t entry_q;
          logic      write_hit;

          assign write_hit = write_node_region && shadow_i.copy == c &&
              write_tree == TreeSlotWidth'(t) && write_node == NodeIndexWidth'(n);

          always_ff @(posedge clk) begin
            if (write_hit) begin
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

  // Turn the bins into bit planes over every feature code, so each node selects with a 32:1 mux
  logic [FeatureSlots-1:0]                   bin_present;
  logic [    BinWidth-1:0][FeatureSlots-1:0] bin_plane;

  for (genvar f = 0; f < FeatureSlots; f++) begin : g_bin
    if (f < CFG.features) begin : g_used
      assign bin_present[f] = bin_i[f].present;
      for (genvar b = 0; b < BinWidth; b++) begin : g_bit
        assign bin_plane[b][f] = bin_i[f].bin[b];
      end
    end else begin : g_absent
      assign bin_present[f] = 1'b0;
      for (genvar b = 0; b < BinWidth; b++) begin : g_bit
        assign bin_plane[b][f] = 1'b0;
      end
    end
  end

  // Direction banks by message parity
  dirs_t bank_even_q;
  dirs_t bank_odd_q;
  dirs_t bank_held;
  dirs_t bank_next;

  assign bank_held = slot_i.parity ? bank_odd_q : bank_even_q;

  // Compute each node's next direction
  for (genvar t = 0; t < CFG.trees; t++) begin : g_walk_tree
    for (genvar n = 0; n < NodesPerTree; n++) begin : g_walk_node
      node_cfg_t                node;
      logic                     present;
      logic      [BinWidth-1:0] bin;
      logic                     right;

      assign node = slot_i.context_id ? node_image[1][t][n] : node_image[0][t][n];
      assign present = bin_present[node.feature];

      for (genvar b = 0; b < BinWidth; b++) begin : g_bit
        assign bin[b] = bin_plane[b][node.feature];
      end

      assign right = bin > node.rank;

      // A present feature wins over the default loaded by the start marker
      assign bank_next[t][n] = !slot_i.valid ? bank_held[t][n] :
          present ? right : slot_i.first ? node.default_right : bank_held[t][n];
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

  logic                            read_node_region;
  logic        [TreeSlotWidth-1:0] read_tree;
  logic        [   GroupWidth-1:0] read_group;
  node_group_t                     read_entries;
  rbd_t                            read_words;

  assign read_node_region = readback_i.valid && (readback_i.address >> $clog2(ImageNodeBase)) == 1;
  assign read_tree = readback_i.address[NodeIndexWidth+:TreeSlotWidth];
  assign read_group = readback_i.address[NodeIndexWidth-1:2];

  // Select one group of four entries as an AND-OR over copies, trees and groups
  always_comb begin
    read_entries = '0;
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < CFG.trees; t++) begin
        for (int g = 0; g < Groups; g++) begin
          read_entries |= node_image[c][t][WordsPerRead*g+:WordsPerRead] &
              {$bits(node_group_t) {readback_i.copy == 1'(c) && read_tree == TreeSlotWidth'(t) &&
                                    read_group == GroupWidth'(g)}};
        end
      end
    end
  end

  always_comb begin
    read_words = '0;
    for (int k = 0; k < WordsPerRead; k++) begin
      if (read_node_region) begin
        read_words[32*k+DefaultRightBit] = read_entries[k].default_right;
        read_words[32*k+RankLsb+:RankWidth] = read_entries[k].rank;
        read_words[32*k+FeatureLsb+:NodeFeatureWidth] = read_entries[k].feature;
      end
    end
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
