// Node slots and direction banks

module kw_node
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type tslot_t = logic,
    parameter type tslot_bus_t = logic,
    parameter type fbin_bus_t = logic,
    parameter type fbin_copies_t = logic,
    parameter type dirs_t = logic,
    parameter type shw_t = logic,
    parameter type rbq_t = logic,
    parameter type rbd_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Slot fields and bins at E6, one copy per tree
    input tslot_bus_t   slot_i,
    input fbin_copies_t bin_i,

    input  shw_t shadow_i,
    input  rbq_t readback_i,
    output rbd_t readback_o,

    output dirs_t dirs_o
);

  localparam int unsigned NodeSlots = ImageNodeStride;
  localparam int unsigned NodeIndexWidth = $clog2(ImageNodeStride);
  localparam int unsigned TreeSlots = (ImageLeafBase - ImageNodeBase) / ImageNodeStride;
  localparam int unsigned TreeSlotWidth = $clog2(TreeSlots);
  localparam int unsigned NodeFeatureWidth = 5;
  localparam int unsigned FeatureSlots = 1 << NodeFeatureWidth;
  localparam int unsigned WordsPerRead = 4;
  localparam int unsigned Groups = NodeSlots / WordsPerRead;
  localparam int unsigned GroupWidth = $clog2(Groups);

  // Image word fields
  localparam int unsigned DefaultRightBit = 16;
  localparam int unsigned RankLsb = 8;
  localparam int unsigned FeatureLsb = 0;

  typedef struct packed {
    logic                        default_right;
    logic [RankWidth-1:0]        rank;
    logic [NodeFeatureWidth-1:0] feature;
  } node_cfg_t;

  typedef node_cfg_t [WordsPerRead-1:0] node_group_t;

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

  // Decode the tree and copy of the write once, for the tree copies
  logic [1:0][CFG.trees-1:0] write_tree_hit;

  for (genvar c = 0; c < 2; c++) begin : g_write_copy
    for (genvar t = 0; t < CFG.trees; t++) begin : g_write_tree
      assign write_tree_hit[c][t] = write_node_region && shadow_i.copy == 1'(c) &&
          write_tree == TreeSlotWidth'(t);
    end
  end

  // Decode the tree of the readback request once, for the tree copies
  logic                     read_node_region;
  logic [TreeSlotWidth-1:0] read_tree;
  logic [   GroupWidth-1:0] read_group;
  logic [    CFG.trees-1:0] read_tree_hit;

  assign read_node_region = readback_i.valid && (readback_i.address >> $clog2(ImageNodeBase)) == 1;
  assign read_tree = readback_i.address[NodeIndexWidth+:TreeSlotWidth];
  assign read_group = readback_i.address[NodeIndexWidth-1:2];

  for (genvar t = 0; t < CFG.trees; t++) begin : g_read_tree
    assign read_tree_hit[t] = read_node_region && read_tree == TreeSlotWidth'(t);
  end

  // Pad the bins to every feature code, so each node selects with one 32:1 mux
  typedef struct packed {
    logic                present;
    logic [BinWidth-1:0] bin;
  } node_bin_t;

  typedef node_bin_t [FeatureSlots-1:0] feature_bins_t;

  // Node slots and direction banks, one instance per tree on its own copies
  node_group_t [CFG.trees-1:0] tree_answer;

  for (genvar t = 0; t < CFG.trees; t++) begin : g_tree
    feature_bins_t feature_bin;

    for (genvar f = 0; f < FeatureSlots; f++) begin : g_bin
      if (f < CFG.features) begin : g_used
        assign feature_bin[f] = '{present: bin_i[t][f].present, bin: bin_i[t][f].bin};
      end else begin : g_absent
        assign feature_bin[f] = '0;
      end
    end

    kw_node_tree #(
        .CFG    (CFG),
        .entry_t(node_cfg_t),
        .bins_t (feature_bins_t),
        .group_t(node_group_t)
    ) u_tree (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_i      ({write_tree_hit[1][t], write_tree_hit[0][t]}),
        .write_node_i (write_node),
        .write_entry_i(write_entry),
        .valid_i      (slot_i[t].valid),
        .first_i      (slot_i[t].first),
        .parity_i     (slot_i[t].parity),
        .context_i    (slot_i[t].context_id),
        .bins_i       (feature_bin),
        .read_i       (read_tree_hit[t]),
        .read_copy_i  (readback_i.copy),
        .read_group_i (read_group),
        .answer_o     (tree_answer[t]),
        .dirs_o       (dirs_o[t])
    );
  end

  // Merge the tree answers, of which at most one is not zero
  node_group_t read_entries;
  rbd_t        read_words;

  always_comb begin
    read_entries = '0;
    for (int t = 0; t < CFG.trees; t++) begin
      read_entries = read_entries | tree_answer[t];
    end
  end

  // Place each entry in its word
  for (genvar k = 0; k < WordsPerRead; k++) begin : g_read_word
    node_cfg_t entry;

    assign entry = read_entries[k];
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

  assign unused_inputs = ^{shadow_i, readback_i};

  // Assertions
  a_write_one_tree :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_tree_hit))
  else $error("kw_node: a shadow write selects more than one tree");

  a_read_one_tree :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_tree_hit))
  else $error("kw_node: a readback request selects more than one tree");

  // Check every tree copy of the slot fields and bins against copy 0
  for (genvar t = 1; t < CFG.trees; t++) begin : g_copy_check
    a_slot_copy :
    assert property (@(posedge clk) disable iff (!rst_n) slot_i[t] == slot_i[0])
    else $error("kw_node: the slot copy of tree %0d differs from copy 0", t);

    a_bin_copy :
    assert property (@(posedge clk) disable iff (!rst_n) bin_i[t] == bin_i[0])
    else $error("kw_node: the bin copy of tree %0d differs from copy 0", t);
  end

endmodule
