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

  // Pad the bins to every feature code, so each node selects with one 32:1 mux
  typedef struct packed {
    logic                present;
    logic [BinWidth-1:0] bin;
  } node_bin_t;

  typedef node_bin_t [FeatureSlots-1:0] feature_bins_t;

  feature_bins_t feature_bin;

  for (genvar f = 0; f < FeatureSlots; f++) begin : g_bin
    if (f < CFG.features) begin : g_used
      assign feature_bin[f] = '{present: bin_i[f].present, bin: bin_i[f].bin};
    end else begin : g_absent
      assign feature_bin[f] = '0;
    end
  end

  // Node slots and direction banks, one instance per tree
  localparam int unsigned Groups = NodeSlots / WordsPerRead;
  localparam int unsigned GroupWidth = $clog2(Groups);

  typedef node_cfg_t [WordsPerRead-1:0] node_group_t;

  logic        [GroupWidth-1:0]                read_group;
  node_group_t [           1:0][TreeSlots-1:0] tree_group;

  for (genvar t = 0; t < TreeSlots; t++) begin : g_tree
    if (t < CFG.trees) begin : g_used
      node_group_t [1:0] group;

      kw_node_tree #(
          .CFG    (CFG),
          .entry_t(node_cfg_t),
          .bins_t (feature_bins_t),
          .group_t(node_group_t)
      ) u_tree (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_i      ({write_tree_hit[1][t], write_tree_hit[0][t]}),
          .write_node_i (write_node_hit),
          .write_entry_i(write_entry),
          .valid_i      (slot_i.valid),
          .first_i      (slot_i.first),
          .parity_i     (slot_i.parity),
          .context_i    (slot_i.context_id),
          .bins_i       (feature_bin),
          .read_group_i (read_group),
          .read_o       (group),
          .dirs_o       (dirs_o[t])
      );

      assign tree_group[0][t] = group[0];
      assign tree_group[1][t] = group[1];
    end else begin : g_absent
      assign tree_group[0][t] = '0;
      assign tree_group[1][t] = '0;
    end
  end

  // Read back four aligned words: the group in every tree, then the tree, then the copy
  logic                            read_node_region;
  logic        [TreeSlotWidth-1:0] read_tree;
  node_group_t                     read_entries;
  rbd_t                            read_words;
  node_group_t [              1:0] copy_group;

  assign read_node_region = readback_i.valid && (readback_i.address >> $clog2(ImageNodeBase)) == 1;
  assign read_tree = readback_i.address[NodeIndexWidth+:TreeSlotWidth];
  assign read_group = readback_i.address[NodeIndexWidth-1:2];
  assign copy_group[0] = tree_group[0][read_tree];
  assign copy_group[1] = tree_group[1][read_tree];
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
  a_write_one_tree :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_tree_hit))
  else $error("kw_node: a shadow write selects more than one tree");

  a_write_one_node :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_node_hit))
  else $error("kw_node: a shadow write selects more than one node");

endmodule
