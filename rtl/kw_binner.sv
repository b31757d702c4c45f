// Comparator pool and bins

module kw_binner
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type slot_t = logic,
    parameter type fmap_t = logic,
    parameter type flane_bus_t = logic,
    parameter type fbin_bus_t = logic,
    parameter type shw_t = logic,
    parameter type rbq_t = logic,
    parameter type rbd_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Feature map at E4, with the slot only for its context
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t slot_map_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input fmap_t map_i,

    // Feature values at E5
    input slot_t      slot_i,
    input flane_bus_t lane_i,

    // Shadow write and readback
    input  shw_t shadow_i,
    input  rbq_t readback_i,
    output rbd_t readback_o,

    output slot_t     slot_o,
    output fbin_bus_t bin_o
);

  `include "kw_widths.svh"

  localparam int unsigned Copies = 2;
  localparam int unsigned Comparators = CFG.comparators;
  localparam int unsigned Features = CFG.features;
  localparam int unsigned Lanes = SlotFeatureLanes;
  localparam int unsigned LaneWidth = FeatureLaneIndexWidth;

  // Image word layout
  localparam int unsigned ValidBit = 31;
  localparam int unsigned FeatureLsb = 24;
  localparam int unsigned RankLsb = 16;
  localparam int unsigned ThresholdLsb = 0;
  localparam logic [ImageAddrWidth-1:0] FirstWord = ImageAddrWidth'(ImagePoolBase);
  localparam logic [ImageAddrWidth-1:0] EndWord = ImageAddrWidth'(ImagePoolBase + Comparators);

  // Shadow write decode, split into rows and columns of the pool
  localparam int unsigned ColumnWidth = ComparatorIndexWidth / 2;
  localparam int unsigned RowWidth = ComparatorIndexWidth - ColumnWidth;
  localparam int unsigned Columns = 1 << ColumnWidth;
  localparam int unsigned Rows = 1 << RowWidth;

  // Readback groups of four words
  localparam int unsigned GroupWords = 4;
  localparam int unsigned GroupWidth = ImageAddrWidth - 2;
  localparam int unsigned Groups = (Comparators + GroupWords - 1) / GroupWords;
  localparam int unsigned GroupLevels = kw_idx_w(Groups);
  localparam int unsigned GroupLeaves = 1 << GroupLevels;
  localparam logic [GroupWidth-1:0] FirstGroup = FirstWord[ImageAddrWidth-1:2];
  localparam logic [GroupWidth-1:0] EndGroup = GroupWidth'(FirstGroup + Groups);

  // Bin reduction over the pool
  localparam int unsigned ReduceLevels = kw_idx_w(Comparators);
  localparam int unsigned ReduceLeaves = 1 << ReduceLevels;

  typedef struct packed {
    logic                         valid;
    logic [FeatureIndexWidth-1:0] feature;
    logic [RankWidth-1:0]         rank;
    logic [FeatureWidth-1:0]      threshold;
  } pool_entry_t;

  typedef logic [GroupWords-1:0][31:0] group_word_t;

  // Bins of every lane as bit planes, one bit per lane
  typedef logic [BinWidth-1:0][Lanes-1:0] lane_bins_t;

  // Config word of one pool entry
  function automatic logic [31:0] image_word(pool_entry_t entry);
    logic [31:0] word;
    word = '0;
    word[ValidBit] = entry.valid;
    word[FeatureLsb+:FeatureIndexWidth] = entry.feature;
    word[RankLsb+:RankWidth] = entry.rank;
    word[ThresholdLsb+:FeatureWidth] = entry.threshold;
    return word;
  endfunction

  // ------------------------------------------------------------------
  // Shadow write decode

  logic                                   shadow_hit;
  logic        [ComparatorIndexWidth-1:0] shadow_index;
  logic        [              Copies-1:0] write_copy;
  logic        [                Rows-1:0] write_row;
  logic        [             Columns-1:0] write_column;
  pool_entry_t                            write_entry;

  assign shadow_hit = shadow_i.valid && shadow_i.address >= FirstWord && shadow_i.address < EndWord;
  assign shadow_index = ComparatorIndexWidth'(shadow_i.address - FirstWord);

  assign write_entry = '{
          valid: shadow_i.data[ValidBit],
          feature: shadow_i.data[FeatureLsb+:FeatureIndexWidth],
          rank: shadow_i.data[RankLsb+:RankWidth],
          threshold: shadow_i.data[ThresholdLsb+:FeatureWidth]
      };

  for (genvar copy = 0; copy < Copies; copy++) begin : g_write_copy
    assign write_copy[copy] = shadow_hit && shadow_i.copy == 1'(copy);
  end

  for (genvar row = 0; row < Rows; row++) begin : g_write_row
    assign write_row[row] = shadow_index[ColumnWidth+:RowWidth] == RowWidth'(row);
  end

  for (genvar column = 0; column < Columns; column++) begin : g_write_column
    if (ColumnWidth == 0) begin : g_single
      assign write_column[column] = 1'b1;
    end else begin : g_decode
      assign write_column[column] = shadow_index[ColumnWidth-1:0] == ColumnWidth'(column);
    end
  end

  // ------------------------------------------------------------------
  // Map and lanes as bit planes

  logic [    Features-1:0]               map_present;
  logic [   LaneWidth-1:0][Features-1:0] map_lane_plane;
  logic [       Lanes-1:0]               lane_valid;
  logic [FeatureWidth-1:0][   Lanes-1:0] lane_value_plane;

  for (genvar f = 0; f < Features; f++) begin : g_map_plane
    assign map_present[f] = map_i[f].present;
    for (genvar k = 0; k < LaneWidth; k++) begin : g_bit
      assign map_lane_plane[k][f] = map_i[f].lane[k];
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_plane
    assign lane_valid[l] = lane_i[l].valid;
    for (genvar k = 0; k < FeatureWidth; k++) begin : g_bit
      assign lane_value_plane[k][l] = lane_i[l].value[k];
    end
  end

  // ------------------------------------------------------------------
  // Comparators

  // The comparator logic is written as loops over arrays, because Verilator turns every
  // generate scope into flat code and the pool alone then made a million lines of C++. Every
  // index on the left is the loop variable and the copy is picked with a conditional, so that
  // synthesis unrolls each loop into the same per-comparator logic without wide shifters.
  logic        [Comparators-1:0]                  select_present_d;
  logic        [Comparators-1:0]                  select_present_q;
  logic        [  LaneWidth-1:0]                  select_lane_d    [Comparators];
  logic        [  LaneWidth-1:0]                  select_lane_q    [Comparators];
  logic        [Comparators-1:0]                  at_or_above;
  logic        [Comparators-1:0]                  boundary;
  logic        [  RankWidth-1:0]                  rank             [Comparators];
  logic        [      Lanes-1:0]                  lane_hit         [Comparators];
  lane_bins_t                                     comparator_planes[Comparators];

  // Checks only
  logic        [Comparators-1:0]                  rank_overflow;
  logic        [Comparators-1:0]                  select_empty;

  // Hold both copies of every entry
  pool_entry_t [     Copies-1:0][Comparators-1:0] pool;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    for (genvar c = 0; c < Comparators; c++) begin : g_entry
      pool_entry_t stored;

      always_ff @(posedge clk) begin
        if (write_copy[copy] && write_row[c/Columns] && write_column[c%Columns]) begin
          stored <= write_entry;
        end
      end

      assign pool[copy][c] = stored;
    end
  end

  // Select each comparator's lane from the E4 map
  always_comb begin
    for (int c = 0; c < Comparators; c++) begin
      logic                         valid;
      logic [FeatureIndexWidth-1:0] feature;

      valid = slot_map_i.context_id ? pool[1][c].valid : pool[0][c].valid;
      feature = slot_map_i.context_id ? pool[1][c].feature : pool[0][c].feature;
      select_present_d[c] = valid && map_present[feature];
      for (int k = 0; k < LaneWidth; k++) begin
        select_lane_d[c][k] = map_lane_plane[k][feature];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_present_q <= '0;
    end else begin
      select_present_q <= select_present_d;
    end
  end

  always_ff @(posedge clk) begin
    select_lane_q <= select_lane_d;
  end

  // Compare the selected lane's value with the threshold at E5
  always_comb begin
    for (int c = 0; c < Comparators; c++) begin
      logic signed [FeatureWidth-1:0] threshold;
      logic signed [FeatureWidth-1:0] value;

      threshold = slot_i.context_id ? pool[1][c].threshold : pool[0][c].threshold;
      for (int k = 0; k < FeatureWidth; k++) begin
        value[k] = lane_value_plane[k][select_lane_q[c]];
      end
      at_or_above[c] = select_present_q[c] && value >= threshold;
      rank[c] = slot_i.context_id ? pool[1][c].rank : pool[0][c].rank;
    end
  end

  // End the run where the next comparator is below the value or reads another lane
  logic [Comparators-1:0] continues;

  always_comb begin
    continues = '0;
    for (int c = 0; c + 1 < Comparators; c++) begin
      continues[c] = at_or_above[c+1] && select_lane_q[c+1] == select_lane_q[c];
    end
  end

  always_comb begin
    for (int c = 0; c < Comparators; c++) begin
      logic [BinWidth-1:0] bin;

      boundary[c] = at_or_above[c] && !continues[c];
      bin = BinWidth'(rank[c]) + 1'b1;

      // Decode the lane with one compare per lane, because a variable shift would be offered to
      // resource sharing in synthesis, which then runs for a long time
      for (int l = 0; l < Lanes; l++) begin
        lane_hit[c][l] = boundary[c] && select_lane_q[c] == LaneWidth'(l);
      end

      // Place the bin in the plane bit of its lane
      for (int b = 0; b < BinWidth; b++) begin
        comparator_planes[c][b] = bin[b] ? lane_hit[c] : '0;
      end

      rank_overflow[c] = boundary[c] && rank[c] == '1;
      select_empty[c]  = select_present_q[c] && !lane_valid[select_lane_q[c]];
    end
  end

  // ------------------------------------------------------------------
  // Bin of each lane

  // OR the comparators in a balanced tree, since a lane has at most one boundary. The any and
  // multiple bits only feed the boundary check.
  for (genvar level = 0; level <= ReduceLevels; level++) begin : g_reduce
    localparam int unsigned Nodes = ReduceLeaves >> level;

    lane_bins_t [Nodes-1:0]            planes;
    // The root's any bits have no reader
    /* verilator lint_off UNUSEDSIGNAL */
    logic       [Nodes-1:0][Lanes-1:0] any;
    /* verilator lint_on UNUSEDSIGNAL */
    logic       [Nodes-1:0][Lanes-1:0] multiple;

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      if (level == 0 && n < Comparators) begin : g_leaf
        assign planes[n] = comparator_planes[n];
        assign any[n] = lane_hit[n];
        assign multiple[n] = '0;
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

  assign lane_bin = g_reduce[ReduceLevels].planes[0];
  assign lane_multiple = g_reduce[ReduceLevels].multiple[0];

  // ------------------------------------------------------------------
  // Bins per feature at E6

  logic [Features-1:0]                map_present_q;
  logic [Features-1:0][LaneWidth-1:0] map_lane_q;
  logic [Features-1:0]                bin_present_q;
  logic [Features-1:0][ BinWidth-1:0] bin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_present_q <= '0;
      bin_present_q <= '0;
      slot_o <= '0;
    end else begin
      map_present_q <= map_present;
      bin_present_q <= map_present_q;
      slot_o <= slot_i;
    end
  end

  for (genvar f = 0; f < Features; f++) begin : g_feature
    logic [LaneWidth-1:0] lane;
    logic [ BinWidth-1:0] bin_d;
    logic [ BinWidth-1:0] bin;

    always_ff @(posedge clk) begin
      lane <= map_i[f].lane;
    end

    assign map_lane_q[f] = lane;

    // Return the bin of the feature's lane
    for (genvar b = 0; b < BinWidth; b++) begin : g_bit
      assign bin_d[b] = map_present_q[f] && lane_bin[b][lane];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bin <= '0;
      end else begin
        bin <= bin_d;
      end
    end

    assign bin_q[f] = bin;
    assign bin_o[f].present = bin_present_q[f];
    assign bin_o[f].bin = bin_q[f];
  end

  // ------------------------------------------------------------------
  // Readback

  logic [ GroupWidth-1:0] readback_group;
  logic [GroupLevels-1:0] readback_offset;
  logic                   readback_hit;
  rbd_t                   readback_d;

  assign readback_group = readback_i.address[ImageAddrWidth-1:2];
  assign readback_offset = GroupLevels'(readback_group - FirstGroup);
  assign readback_hit = readback_i.valid && readback_group >= FirstGroup &&
      readback_group < EndGroup;

  // Gather the image words of both copies
  logic [GroupLeaves*GroupWords-1:0][31:0] pool_words[Copies];

  always_comb begin
    for (int copy = 0; copy < Copies; copy++) begin
      for (int c = 0; c < Comparators; c++) begin
        pool_words[copy][c] = image_word(pool[copy][c]);
      end
      for (int c = Comparators; c < GroupLeaves * GroupWords; c++) begin
        pool_words[copy][c] = '0;
      end
    end
  end

  // Select the addressed group of each copy with a mux tree over the group index
  for (genvar level = 0; level <= GroupLevels; level++) begin : g_readback
    localparam int unsigned Nodes = GroupLeaves >> level;

    group_word_t [Copies-1:0][Nodes-1:0] words;

    for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
      if (level == 0) begin : g_leaf
        assign words[copy] = pool_words[copy];
      end else begin : g_pair
        for (genvar n = 0; n < Nodes; n++) begin : g_node
          assign words[copy][n] = readback_offset[level-1] ?
              g_readback[level-1].words[copy][2*n+1] : g_readback[level-1].words[copy][2*n];
        end
      end
    end
  end

  assign readback_d = !readback_hit ? '0 : readback_i.copy ?
      g_readback[GroupLevels].words[1][0] : g_readback[GroupLevels].words[0][0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_o <= '0;
    end else begin
      readback_o <= readback_d;
    end
  end

  // ------------------------------------------------------------------
  // Assertions

  // A lane's run has at most one boundary when its thresholds ascend
  assert property (@(posedge clk) disable iff (!rst_n) lane_multiple == '0)
  else $error("lanes %h have more than one run boundary", lane_multiple);

  for (genvar f = 0; f < Features; f++) begin : g_bin_check
    assert property (@(posedge clk) disable iff (!rst_n) !bin_present_q[f] |-> bin_q[f] == '0)
    else $error("bin of missing feature %0d is not zero", f);

    // The lane named by the map carries this feature
    assert property (@(posedge clk) disable iff (!rst_n)
        map_present_q[f] |->
        lane_i[map_lane_q[f]].valid && lane_i[map_lane_q[f]].feature == FeatureIndexWidth'(f))
    else $error("feature %0d map disagrees with its value lane", f);
  end

  // A boundary at rank 31 would need a bin of 32
  assert property (@(posedge clk) disable iff (!rst_n) rank_overflow == '0)
  else $error("bin out of range at comparators %h", rank_overflow);

  // A selected comparator reads a lane that carries a value
  assert property (@(posedge clk) disable iff (!rst_n) select_empty == '0)
  else $error("comparators %h select an empty lane", select_empty);

endmodule
