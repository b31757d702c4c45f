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
  localparam logic [GroupWidth-1:0] FirstGroup = FirstWord[ImageAddrWidth-1:2];
  localparam logic [GroupWidth-1:0] EndGroup = GroupWidth'(FirstGroup + Groups);

  typedef struct packed {
    logic                         valid;
    logic [FeatureIndexWidth-1:0] feature;
    logic [RankWidth-1:0]         rank;
    logic [FeatureWidth-1:0]      threshold;
  } pool_entry_t;

  typedef logic [GroupWords-1:0][31:0] group_word_t;

  // Bins of every lane as bit planes, one bit per lane
  typedef logic [BinWidth-1:0][Lanes-1:0] lane_bins_t;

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
  // Comparators, one instance per pool row

  localparam int unsigned ReadLevels = $clog2(Columns / GroupWords);
  localparam int unsigned ReadOffsetWidth = ReadLevels > 0 ? ReadLevels : 1;
  localparam int unsigned RowLevels = kw_idx_w(Rows);
  localparam int unsigned RowCount = (Comparators + Columns - 1) / Columns;

  // The first row's first comparator has no previous row to continue
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       RowCount-1:0]                row_at_or_above;
  logic        [       RowCount-1:0][LaneWidth-1:0] row_select_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_bins_t  [       RowCount-1:0]                row_planes;
  logic        [       RowCount-1:0][    Lanes-1:0] row_any;
  logic        [       RowCount-1:0][    Lanes-1:0] row_multiple;
  group_word_t [         Copies-1:0][ RowCount-1:0] row_words;
  logic        [ReadOffsetWidth-1:0]                row_offset;

  for (genvar row = 0; row < RowCount; row++) begin : g_row
    localparam int unsigned Count = Comparators - row * Columns < Columns ?
        Comparators - row * Columns : Columns;

    logic                        next_at_or_above;
    logic        [LaneWidth-1:0] next_select_lane;
    group_word_t [   Copies-1:0] words;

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
        .group_word_t(group_word_t)
    ) u_group (
        .clk                (clk),
        .rst_n              (rst_n),
        .write_i            (write_copy & {Copies{write_row[row]}}),
        .write_column_i     (write_column),
        .write_entry_i      (write_entry),
        .map_context_i      (slot_map_i.context_id),
        .map_present_i      (map_present),
        .map_lane_plane_i   (map_lane_plane),
        .context_i          (slot_i.context_id),
        .lane_valid_i       (lane_valid),
        .lane_value_plane_i (lane_value_plane),
        .next_at_or_above_i (next_at_or_above),
        .next_select_lane_i (next_select_lane),
        .first_at_or_above_o(row_at_or_above[row]),
        .first_select_lane_o(row_select_lane[row]),
        .planes_o           (row_planes[row]),
        .any_o              (row_any[row]),
        .multiple_o         (row_multiple[row]),
        .read_offset_i      (row_offset),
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

  // Select the addressed row of each copy, whose group the row has selected already
  assign row_offset = ReadOffsetWidth'(readback_offset);

  localparam int unsigned RowSelectWidth = GroupLevels > ReadLevels ? GroupLevels - ReadLevels : 1;

  group_word_t [Copies-1:0] readback_words;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_readback
    if (GroupLevels > ReadLevels) begin : g_rows
      kw_mux #(
          .COUNT       (RowCount),
          .WIDTH       ($bits(group_word_t)),
          .SELECT_WIDTH(RowSelectWidth)
      ) u_mux (
          .data_i  (row_words[copy]),
          .select_i(RowSelectWidth'(readback_offset >> ReadLevels)),
          .data_o  (readback_words[copy])
      );
    end else begin : g_single
      assign readback_words[copy] = row_words[copy][0];
    end
  end

  assign readback_d = !readback_hit ? '0 : readback_i.copy ? readback_words[1] : readback_words[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_o <= '0;
    end else begin
      readback_o <= readback_d;
    end
  end

  // ------------------------------------------------------------------
  // Assertions

  // A pool row holds whole readback groups
  if (Columns < GroupWords) begin : g_short_row
    $error("a pool of %0d comparators has rows shorter than a readback group", Comparators);
  end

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

endmodule
