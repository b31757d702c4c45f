// Comparator pool and bins

module kw_binner
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type slot_t = logic,
    parameter type fmap_t = logic,
    parameter type flane_bus_t = logic,
    parameter type fbin_bus_t = logic,
    parameter type fmap_copies_t = logic,
    parameter type flane_copies_t = logic,
    parameter type context_copies_t = logic,
    parameter type tslot_t = logic,
    parameter type tslot_bus_t = logic,
    parameter type fbin_copies_t = logic,
    parameter type shw_t = logic,
    parameter type rbq_t = logic,
    parameter type rbd_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Feature map and its context at E4, one copy per comparator group
    input fmap_copies_t    map_i,
    input context_copies_t map_context_i,

    // Slot at E5, and the feature values and their context, one copy per comparator group
    input slot_t           slot_i,
    input flane_copies_t   lane_i,
    input context_copies_t lane_context_i,

    // Shadow write and readback
    input  shw_t shadow_i,
    input  rbq_t readback_i,
    output rbd_t readback_o,

    // Slot at E6, and the slot fields and bins of every feature, one copy per tree
    output slot_t        slot_o,
    output tslot_bus_t   tree_slot_o,
    output fbin_copies_t bin_o
);

  `include "kw_widths.svh"

  localparam int unsigned Copies = 2;
  localparam int unsigned Comparators = CFG.comparators;
  localparam int unsigned Features = CFG.features;
  localparam int unsigned Trees = CFG.trees;
  localparam int unsigned Lanes = SlotFeatureLanes;
  localparam int unsigned LaneWidth = FeatureLaneIndexWidth;

  // Image word layout
  localparam int unsigned ValidBit = 31;
  localparam int unsigned FeatureLsb = 24;
  localparam int unsigned RankLsb = 16;
  localparam int unsigned ThresholdLsb = 0;
  localparam logic [ImageAddrWidth-1:0] FirstWord = ImageAddrWidth'(ImagePoolBase);

  // Pool rows and columns
  localparam int unsigned ColumnWidth = ComparatorIndexWidth / 2;
  localparam int unsigned RowWidth = ComparatorIndexWidth - ColumnWidth;
  localparam int unsigned Columns = 1 << ColumnWidth;
  localparam int unsigned RowCount = (Comparators + Columns - 1) / Columns;
  localparam int unsigned RowLevels = kw_idx_w(RowCount);

  // Comparator groups, each of whole rows with its own copy of every broadcast
  localparam int unsigned GroupCount = ComparatorCopies;
  localparam int unsigned GroupRows = CFG.comparator_group / Columns;
  localparam int unsigned GroupLevels = kw_idx_w(GroupCount);

  // Readback blocks of four words
  localparam int unsigned BlockWords = 4;
  localparam int unsigned BlockWidth = ImageAddrWidth - 2;
  localparam int unsigned Blocks = (Comparators + BlockWords - 1) / BlockWords;
  localparam int unsigned BlockLevels = kw_idx_w(Blocks);
  localparam logic [BlockWidth-1:0] FirstBlock = FirstWord[ImageAddrWidth-1:2];
  localparam int unsigned ReadLevels = $clog2(Columns / BlockWords);
  localparam int unsigned ReadOffsetWidth = ReadLevels > 0 ? ReadLevels : 1;

  typedef struct packed {
    logic                         valid;
    logic [FeatureIndexWidth-1:0] feature;
    logic [RankWidth-1:0]         rank;
    logic [FeatureWidth-1:0]      threshold;
  } pool_entry_t;

  typedef logic [BlockWords-1:0][31:0] block_word_t;

  // Bins of every lane as bit planes, one bit per lane
  typedef logic [BinWidth-1:0][Lanes-1:0] lane_bins_t;

  // ------------------------------------------------------------------
  // Shadow write and readback request, one registered copy per group

  // The keep attribute stops synthesis from merging the copies, which share their inputs
  (* keep *)
  logic        [GroupCount-1:0]                                    shadow_valid_q;
  (* keep *)
  logic        [GroupCount-1:0]                                    shadow_copy_q;
  (* keep *)
  logic        [GroupCount-1:0][ ImageAddrWidth-1:0]               shadow_address_q;
  (* keep *)
  logic        [GroupCount-1:0][               31:0]               shadow_data_q;
  (* keep *)
  logic        [GroupCount-1:0]                                    request_valid_q;
  (* keep *)
  logic        [GroupCount-1:0]                                    request_copy_q;
  (* keep *)
  logic        [GroupCount-1:0][ ImageAddrWidth-1:0]               request_address_q;

  // Decoded per group for its own rows
  logic        [GroupCount-1:0][         Copies-1:0]               group_write;
  logic        [GroupCount-1:0][        Columns-1:0]               group_column;
  pool_entry_t [GroupCount-1:0]                                    group_entry;
  logic        [  RowCount-1:0]                                    row_write;
  logic        [GroupCount-1:0][ReadOffsetWidth-1:0]               group_read_offset;
  logic        [GroupCount-1:0]                                    group_read_hit;
  rbd_t        [GroupCount-1:0]                                    group_answer_q;

  // Map and lanes of each group as bit planes
  logic        [GroupCount-1:0][       Features-1:0]               map_present;
  logic        [GroupCount-1:0][      LaneWidth-1:0][Features-1:0] map_lane_plane;
  logic        [GroupCount-1:0][          Lanes-1:0]               lane_valid;
  logic        [GroupCount-1:0][   FeatureWidth-1:0][   Lanes-1:0] lane_value_plane;

  // Rows of the pool. The first row's first comparator has no previous row to continue.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  RowCount-1:0]                                    row_at_or_above;
  logic        [  RowCount-1:0][      LaneWidth-1:0]               row_select_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_bins_t  [  RowCount-1:0]                                    row_planes;
  logic        [  RowCount-1:0][          Lanes-1:0]               row_any;
  logic        [  RowCount-1:0][          Lanes-1:0]               row_multiple;
  block_word_t [    Copies-1:0][       RowCount-1:0]               row_words;

  for (genvar g = 0; g < GroupCount; g++) begin : g_group
    localparam int unsigned FirstRow = g * GroupRows;
    localparam int unsigned RowsHere = RowCount - FirstRow < GroupRows ?
        RowCount - FirstRow : GroupRows;
    localparam int unsigned FirstEntry = g * CFG.comparator_group;
    localparam int unsigned EndEntry = FirstEntry + RowsHere * Columns < Comparators ?
        FirstEntry + RowsHere * Columns : Comparators;
    localparam logic [ImageAddrWidth-1:0] GroupFirstWord =
        ImageAddrWidth'(ImagePoolBase + FirstEntry);
    localparam logic [ImageAddrWidth-1:0] GroupEndWord = ImageAddrWidth'(ImagePoolBase + EndEntry);
    localparam logic [BlockWidth-1:0] GroupFirstBlock = GroupFirstWord[ImageAddrWidth-1:2];
    localparam logic [BlockWidth-1:0] GroupEndBlock =
        BlockWidth'(FirstBlock + (EndEntry + BlockWords - 1) / BlockWords);
    localparam int unsigned RowSelectWidth = kw_idx_w(RowsHere);

    // Register the group's copies of the shadow write and the readback request
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_valid_q[g]  <= 1'b0;
        request_valid_q[g] <= 1'b0;
      end else begin
        shadow_valid_q[g]  <= shadow_i.valid;
        request_valid_q[g] <= readback_i.valid;
      end
    end

    always_ff @(posedge clk) begin
      shadow_copy_q[g]     <= shadow_i.copy;
      shadow_address_q[g]  <= shadow_i.address;
      shadow_data_q[g]     <= shadow_i.data;
      request_copy_q[g]    <= readback_i.copy;
      request_address_q[g] <= readback_i.address;
    end

    // Decode the shadow write for the rows of the group
    logic                            write_hit;
    logic [ComparatorIndexWidth-1:0] write_index;

    assign write_hit = shadow_valid_q[g] && shadow_address_q[g] >= GroupFirstWord &&
        shadow_address_q[g] < GroupEndWord;
    assign write_index = ComparatorIndexWidth'(shadow_address_q[g] - FirstWord);

    for (genvar copy = 0; copy < Copies; copy++) begin : g_write_copy
      assign group_write[g][copy] = write_hit && shadow_copy_q[g] == 1'(copy);
    end

    for (genvar row = FirstRow; row < FirstRow + RowsHere; row++) begin : g_write_row
      assign row_write[row] = write_index[ColumnWidth+:RowWidth] == RowWidth'(row);
    end

    for (genvar column = 0; column < Columns; column++) begin : g_write_column
      assign group_column[g][column] = write_index[ColumnWidth-1:0] == ColumnWidth'(column);
    end

    assign group_entry[g] = '{
            valid: shadow_data_q[g][ValidBit],
            feature: shadow_data_q[g][FeatureLsb+:FeatureIndexWidth],
            rank: shadow_data_q[g][RankLsb+:RankWidth],
            threshold: shadow_data_q[g][ThresholdLsb+:FeatureWidth]
        };

    // Find the requested block among the rows of the group
    logic [    BlockWidth-1:0] request_block;
    logic [   BlockLevels-1:0] request_offset;
    logic [RowSelectWidth-1:0] request_row;

    assign request_block = request_address_q[g][ImageAddrWidth-1:2];
    assign request_offset = BlockLevels'(request_block - FirstBlock);
    assign request_row = RowSelectWidth'((request_offset >> ReadLevels) - BlockLevels'(FirstRow));
    assign group_read_hit[g] = request_valid_q[g] && request_block >= GroupFirstBlock &&
        request_block < GroupEndBlock;
    assign group_read_offset[g] = ReadOffsetWidth'(request_offset);

    // Select the addressed row of each copy, whose block the row has selected already
    block_word_t [Copies-1:0] read_words;
    rbd_t                     answer_d;

    for (genvar copy = 0; copy < Copies; copy++) begin : g_read_copy
      if (RowsHere > 1) begin : g_rows
        kw_mux #(
            .COUNT       (RowsHere),
            .WIDTH       ($bits(block_word_t)),
            .SELECT_WIDTH(RowSelectWidth)
        ) u_mux (
            .data_i  (row_words[copy][FirstRow+:RowsHere]),
            .select_i(request_row),
            .data_o  (read_words[copy])
        );
      end else begin : g_single
        assign read_words[copy] = row_words[copy][FirstRow];
      end
    end

    // The row select is unused when the group has one row
    if (RowsHere == 1) begin : g_unused
      logic unused_row;

      assign unused_row = ^request_row;
    end

    // Answer only for an address of the group, so that the groups can be ORed
    assign answer_d = !group_read_hit[g] ? '0 :
        request_copy_q[g] ? rbd_t'(read_words[1]) : rbd_t'(read_words[0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_answer_q[g] <= '0;
      end else begin
        group_answer_q[g] <= answer_d;
      end
    end

    // Split the group's copy of the map and lanes into bit planes
    for (genvar f = 0; f < Features; f++) begin : g_map_plane
      assign map_present[g][f] = map_i[g][f].present;
      for (genvar k = 0; k < LaneWidth; k++) begin : g_bit
        assign map_lane_plane[g][k][f] = map_i[g][f].lane[k];
      end
    end

    for (genvar l = 0; l < Lanes; l++) begin : g_lane_plane
      assign lane_valid[g][l] = lane_i[g][l].valid;
      for (genvar k = 0; k < FeatureWidth; k++) begin : g_bit
        assign lane_value_plane[g][k][l] = lane_i[g][l].value[k];
      end
    end
  end

  // ------------------------------------------------------------------
  // Comparators, one instance per pool row

  for (genvar row = 0; row < RowCount; row++) begin : g_row
    localparam int unsigned Count = Comparators - row * Columns < Columns ?
        Comparators - row * Columns : Columns;
    localparam int unsigned Group = row / GroupRows;

    logic                        next_at_or_above;
    logic        [LaneWidth-1:0] next_select_lane;
    block_word_t [   Copies-1:0] words;

    if (row + 1 < RowCount) begin : g_next
      assign next_at_or_above = row_at_or_above[row+1];
      assign next_select_lane = row_select_lane[row+1];
    end else begin : g_last
      assign next_at_or_above = 1'b0;
      assign next_select_lane = '0;
    end

    kw_binner_group #(
        .CFG         (CFG),
        .COUNT       (Count),
        .entry_t     (pool_entry_t),
        .lane_bins_t (lane_bins_t),
        .group_word_t(block_word_t)
    ) u_group (
        .clk                (clk),
        .rst_n              (rst_n),
        .write_i            (group_write[Group] & {Copies{row_write[row]}}),
        .write_column_i     (group_column[Group]),
        .write_entry_i      (group_entry[Group]),
        .map_context_i      (map_context_i[Group]),
        .map_present_i      (map_present[Group]),
        .map_lane_plane_i   (map_lane_plane[Group]),
        .context_i          (lane_context_i[Group]),
        .lane_valid_i       (lane_valid[Group]),
        .lane_value_plane_i (lane_value_plane[Group]),
        .next_at_or_above_i (next_at_or_above),
        .next_select_lane_i (next_select_lane),
        .first_at_or_above_o(row_at_or_above[row]),
        .first_select_lane_o(row_select_lane[row]),
        .planes_o           (row_planes[row]),
        .any_o              (row_any[row]),
        .multiple_o         (row_multiple[row]),
        .read_offset_i      (group_read_offset[Group]),
        .read_o             (words)
    );

    assign row_words[0][row] = words[0];
    assign row_words[1][row] = words[1];
  end

  // ------------------------------------------------------------------
  // Bin of each lane

  // OR the rows in a balanced tree, since a lane has at most one boundary. The any and multiple
  // bits only feed the boundary check.
  for (genvar level = 0; level <= RowLevels; level++) begin : g_reduce
    localparam int unsigned Nodes = (1 << RowLevels) >> level;

    lane_bins_t [Nodes-1:0]            planes;
    // The root's any bits have no reader
    /* verilator lint_off UNUSEDSIGNAL */
    logic       [Nodes-1:0][Lanes-1:0] any;
    /* verilator lint_on UNUSEDSIGNAL */
    logic       [Nodes-1:0][Lanes-1:0] multiple;

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      if (level == 0 && n < RowCount) begin : g_leaf
        assign planes[n] = row_planes[n];
        assign any[n] = row_any[n];
        assign multiple[n] = row_multiple[n];
      end else if (level == 0) begin : g_pad
        assign planes[n] = '0;
        assign any[n] = '0;
        assign multiple[n] = '0;
      end else begin : g_pair
        assign planes[n] = g_reduce[level-1].planes[2*n] | g_reduce[level-1].planes[2*n+1];
        assign any[n] = g_reduce[level-1].any[2*n] | g_reduce[level-1].any[2*n+1];
        assign multiple[n] = g_reduce[level-1].multiple[2*n] | g_reduce[level-1].multiple[2*n+1] |
            (g_reduce[level-1].any[2*n] & g_reduce[level-1].any[2*n+1]);
      end
    end
  end

  lane_bins_t             lane_bin;
  logic       [Lanes-1:0] lane_multiple;

  assign lane_bin = g_reduce[RowLevels].planes[0];
  assign lane_multiple = g_reduce[RowLevels].multiple[0];

  // ------------------------------------------------------------------
  // Bins per feature at E6

  // The bin selects read the map of the first group, whose copy also feeds its own comparators
  fmap_t                                    map_select;
  logic       [Features-1:0]                map_present_q;
  logic       [Features-1:0][LaneWidth-1:0] map_lane_q;

  // The keep attribute stops synthesis from merging the copies of each tree
  (* keep *)
  logic       [   Trees-1:0][ Features-1:0] bin_present_q;
  (* keep *)
  tslot_bus_t                               tree_slot_q;

  assign map_select = map_i[0];

  for (genvar f = 0; f < Features; f++) begin : g_feature
    logic [LaneWidth-1:0] lane;
    logic [BinWidth-1:0] bin_d;
    (* keep *)
    logic [Trees-1:0][BinWidth-1:0] bin;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        map_present_q[f] <= 1'b0;
      end else begin
        map_present_q[f] <= map_select[f].present;
      end
    end

    always_ff @(posedge clk) begin
      lane <= map_select[f].lane;
    end

    assign map_lane_q[f] = lane;

    // Return the bin of the feature's lane
    for (genvar b = 0; b < BinWidth; b++) begin : g_bit
      assign bin_d[b] = map_present_q[f] && lane_bin[b][lane];
    end

    // Register one bin per tree
    for (genvar t = 0; t < Trees; t++) begin : g_tree
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bin[t] <= '0;
        end else begin
          bin[t] <= bin_d;
        end
      end

      assign bin_o[t][f].present = bin_present_q[t][f];
      assign bin_o[t][f].bin = bin[t];
    end
  end

  // Register the slot, and one copy per tree of its fields that kw_node and kw_tree read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_o <= '0;
    end else begin
      slot_o <= slot_i;
    end
  end

  for (genvar t = 0; t < Trees; t++) begin : g_tree
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bin_present_q[t] <= '0;
        tree_slot_q[t]   <= '0;
      end else begin
        bin_present_q[t] <= map_present_q;
        tree_slot_q[t].valid <= slot_i.valid;
        tree_slot_q[t].first <= slot_i.first;
        tree_slot_q[t].parity <= slot_i.parity;
        tree_slot_q[t].context_id <= slot_i.context_id;
      end
    end
  end

  assign tree_slot_o = tree_slot_q;

  // ------------------------------------------------------------------
  // Readback

  // OR the group answers in a balanced tree, since at most one group answers
  for (genvar level = 0; level <= GroupLevels; level++) begin : g_answer
    localparam int unsigned Nodes = (1 << GroupLevels) >> level;

    rbd_t [Nodes-1:0] answer;

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      if (level == 0 && n < GroupCount) begin : g_leaf
        assign answer[n] = group_answer_q[n];
      end else if (level == 0) begin : g_pad
        assign answer[n] = '0;
      end else begin : g_pair
        assign answer[n] = g_answer[level-1].answer[2*n] | g_answer[level-1].answer[2*n+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_o <= '0;
    end else begin
      readback_o <= g_answer[GroupLevels].answer[0];
    end
  end

  // ------------------------------------------------------------------
  // Assertions

  // A pool row holds whole readback blocks, and a group holds whole rows
  if (Columns < BlockWords) begin : g_short_row
    $error("a pool of %0d comparators has rows shorter than a readback block", Comparators);
  end

  if (GroupRows == 0 || GroupRows * Columns != CFG.comparator_group) begin : g_split_row
    $error(
        "a group of %0d comparators does not hold whole rows of %0d", CFG.comparator_group, Columns
    );
  end

  // A lane's run has at most one boundary when its thresholds ascend
  assert property (@(posedge clk) disable iff (!rst_n) lane_multiple == '0)
  else $error("lanes %h have more than one run boundary", lane_multiple);

  for (genvar f = 0; f < Features; f++) begin : g_bin_check
    assert property (@(posedge clk) disable iff (!rst_n)
        !bin_present_q[0][f] |-> g_feature[f].bin[0] == '0)
    else $error("bin of missing feature %0d is not zero", f);

    // The lane named by the map carries this feature
    assert property (@(posedge clk) disable iff (!rst_n)
        map_present_q[f] |->
        lane_i[0][map_lane_q[f]].valid && lane_i[0][map_lane_q[f]].feature == FeatureIndexWidth'(f))
    else $error("feature %0d map disagrees with its value lane", f);
  end

  // Every group receives the same map, lanes and contexts
  for (genvar g = 1; g < GroupCount; g++) begin : g_copy_check
    a_map_copies_agree :
    assert property (@(posedge clk) disable iff (!rst_n) map_i[g] == map_i[0])
    else $error("map copy %0d differs from copy 0", g);

    a_map_context_copies_agree :
    assert property (@(posedge clk) disable iff (!rst_n) map_context_i[g] == map_context_i[0])
    else $error("map context copy %0d differs from copy 0", g);

    a_lane_copies_agree :
    assert property (@(posedge clk) disable iff (!rst_n) lane_i[g] == lane_i[0])
    else $error("lane copy %0d differs from copy 0", g);

    a_lane_context_copies_agree :
    assert property (@(posedge clk) disable iff (!rst_n) lane_context_i[g] == lane_context_i[0])
    else $error("lane context copy %0d differs from copy 0", g);
  end

  // The lane context is the context of the E5 slot
  a_lane_context_follows_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_i.valid |-> lane_context_i[0] == slot_i.context_id)
  else $error("lane context differs from the context of the E5 slot");

  // Each group's shadow write and readback request are those of the cycle before
  localparam int unsigned ShadowBits = 2 + ImageAddrWidth + 32;
  localparam int unsigned RequestBits = 2 + ImageAddrWidth;

  logic [ ShadowBits-1:0] shadow_source;
  logic [RequestBits-1:0] request_source;

  assign shadow_source  = {shadow_i.valid, shadow_i.copy, shadow_i.address, shadow_i.data};
  assign request_source = {readback_i.valid, readback_i.copy, readback_i.address};

  for (genvar g = 0; g < GroupCount; g++) begin : g_request_check
    logic [ ShadowBits-1:0] shadow_group;
    logic [RequestBits-1:0] request_group;

    assign shadow_group = {
      shadow_valid_q[g], shadow_copy_q[g], shadow_address_q[g], shadow_data_q[g]
    };
    assign request_group = {request_valid_q[g], request_copy_q[g], request_address_q[g]};

    a_shadow_copy_follows_source :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_group == $past(shadow_source))
    else $error("shadow write copy of group %0d is not the write of the cycle before", g);

    a_request_copy_follows_source :
    assert property (@(posedge clk) disable iff (!rst_n) request_group == $past(request_source))
    else $error("readback request copy of group %0d is not the request of the cycle before", g);
  end

  // One address belongs to one group
  a_one_group_answers :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(group_read_hit))
  else $error("groups %h answer one readback request", group_read_hit);

  // Every tree receives the same bins and slot fields
  for (genvar t = 1; t < Trees; t++) begin : g_tree_check
    a_bin_copies_agree :
    assert property (@(posedge clk) disable iff (!rst_n) bin_o[t] == bin_o[0])
    else $error("bin copy of tree %0d differs from tree 0", t);

    a_tree_slot_copies_agree :
    assert property (@(posedge clk) disable iff (!rst_n) tree_slot_o[t] == tree_slot_o[0])
    else $error("slot copy of tree %0d differs from tree 0", t);
  end

endmodule
