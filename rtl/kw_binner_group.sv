// Comparators of one pool row

module kw_binner_group
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter int unsigned COUNT = 4,
    parameter type entry_t = logic,
    parameter type lane_bins_t = logic,
    parameter type group_word_t = logic,
    localparam int unsigned Copies = 2,
    localparam int unsigned Columns = 1 << (kw_idx_w(CFG.comparators) / 2),
    localparam int unsigned Lanes = 2 * CFG.feature_lanes,
    localparam int unsigned LaneWidth = kw_idx_w(Lanes),
    localparam int unsigned ReadLevels = $clog2(Columns / 4),
    localparam int unsigned ReadOffsetWidth = ReadLevels > 0 ? ReadLevels : 1
) (
    input logic clk,
    input logic rst_n,

    // Shadow write, one enable per copy for this row
    input logic   [ Copies-1:0] write_i,
    input logic   [Columns-1:0] write_column_i,
    input entry_t               write_entry_i,

    // Feature map at E4 as bit planes
    input logic                                      map_context_i,
    input logic [CFG.features-1:0]                   map_present_i,
    input logic [   LaneWidth-1:0][CFG.features-1:0] map_lane_plane_i,

    // Feature values at E5 as bit planes
    input logic                               context_i,
    input logic [       Lanes-1:0]            lane_valid_i,
    input logic [FeatureWidth-1:0][Lanes-1:0] lane_value_plane_i,

    // First comparator of the next row, and this row's first for the previous one
    input  logic                 next_at_or_above_i,
    input  logic [LaneWidth-1:0] next_select_lane_i,
    output logic                 first_at_or_above_o,
    output logic [LaneWidth-1:0] first_select_lane_o,

    // Bins of the row, and the boundary checks
    output lane_bins_t             planes_o,
    output logic       [Lanes-1:0] any_o,
    output logic       [Lanes-1:0] multiple_o,

    // Readback group of four words in both copies
    input  logic        [ReadOffsetWidth-1:0] read_offset_i,
    output group_word_t [         Copies-1:0] read_o
);

  `include "kw_widths.svh"

  localparam int unsigned GroupWords = 4;
  localparam int unsigned ReadGroups = Columns / GroupWords;
  localparam int unsigned ReduceLevels = $clog2(Columns);

  // Image word layout
  localparam int unsigned ValidBit = 31;
  localparam int unsigned FeatureLsb = 24;
  localparam int unsigned RankLsb = 16;
  localparam int unsigned ThresholdLsb = 0;

  // Config word of one pool entry
  function automatic logic [31:0] image_word(entry_t entry);
    logic [31:0] word;
    word = '0;
    word[ValidBit] = entry.valid;
    word[FeatureLsb+:FeatureIndexWidth] = entry.feature;
    word[RankLsb+:RankWidth] = entry.rank;
    word[ThresholdLsb+:FeatureWidth] = entry.threshold;
    return word;
  endfunction

  // ------------------------------------------------------------------
  // Comparators

  // Checks only
  logic [COUNT-1:0] rank_overflow;
  logic [COUNT-1:0] select_empty;

  logic [CFG.features-1:0] map_present;

  assign map_present = map_present_i;

  for (genvar c = 0; c < COUNT; c++) begin : g_comparator
    entry_t [Copies-1:0] entry;

    // Hold both copies of the entry
    for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
      entry_t stored;
      logic   write_enable;

      assign write_enable = write_i[copy] && write_column_i[c];

      always_ff @(posedge clk) begin
        if (write_enable) begin
          stored <= write_entry_i;
        end
      end

      assign entry[copy] = stored;
    end

    // Select the lane of this comparator's feature from the E4 map
    logic                         map_valid;
    logic [FeatureIndexWidth-1:0] map_feature;
    logic                         select_present_d;
    logic [        LaneWidth-1:0] select_lane_d;
    logic                         select_present;
    logic [        LaneWidth-1:0] select_lane;

    assign map_valid = entry[map_context_i].valid;
    assign map_feature = entry[map_context_i].feature;
    assign select_present_d = map_valid && map_present[map_feature];

    for (genvar k = 0; k < LaneWidth; k++) begin : g_lane_bit
      assign select_lane_d[k] = map_lane_plane_i[k][map_feature];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        select_present <= 1'b0;
      end else begin
        select_present <= select_present_d;
      end
    end

    always_ff @(posedge clk) begin
      select_lane <= select_lane_d;
    end

    // Compare the selected lane's value with the threshold at E5
    logic signed [FeatureWidth-1:0] threshold;
    logic        [   RankWidth-1:0] rank;
    logic signed [FeatureWidth-1:0] value;
    logic                           at_or_above;

    assign threshold = entry[context_i].threshold;
    assign rank = entry[context_i].rank;

    for (genvar k = 0; k < FeatureWidth; k++) begin : g_value_bit
      assign value[k] = lane_value_plane_i[k][select_lane];
    end

    assign at_or_above = select_present && value >= threshold;

    // End the run where the next comparator is below the value or reads another lane
    logic                      continues;
    logic                      boundary;
    logic       [BinWidth-1:0] bin;
    logic       [   Lanes-1:0] lane_hit;
    lane_bins_t                planes;

    if (c + 1 < COUNT) begin : g_next
      assign continues = g_comparator[c+1].at_or_above &&
          g_comparator[c+1].select_lane == select_lane;
    end else begin : g_last
      assign continues = next_at_or_above_i && next_select_lane_i == select_lane;
    end

    assign boundary = at_or_above && !continues;
    assign bin = BinWidth'(rank) + 1'b1;

    // Decode the lane with one compare per lane, because a variable shift would be offered to
    // resource sharing in synthesis, which then runs for a long time
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      assign lane_hit[l] = boundary && select_lane == LaneWidth'(l);
    end

    // Place the bin in the plane bit of its lane
    for (genvar b = 0; b < BinWidth; b++) begin : g_bin_bit
      assign planes[b] = bin[b] ? lane_hit : '0;
    end

    assign rank_overflow[c] = boundary && rank == '1;
    assign select_empty[c]  = select_present && !lane_valid_i[select_lane];
  end

  assign first_at_or_above_o = g_comparator[0].at_or_above;
  assign first_select_lane_o = g_comparator[0].select_lane;

  // ------------------------------------------------------------------
  // Bins of the row

  // OR the comparators in a balanced tree, since a lane has at most one boundary
  for (genvar level = 0; level <= ReduceLevels; level++) begin : g_reduce
    localparam int unsigned Nodes = Columns >> level;

    lane_bins_t [Nodes-1:0]            planes;
    logic       [Nodes-1:0][Lanes-1:0] any;
    logic       [Nodes-1:0][Lanes-1:0] multiple;

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      if (level == 0 && n < COUNT) begin : g_leaf
        assign planes[n] = g_comparator[n].planes;
        assign any[n] = g_comparator[n].lane_hit;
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

  assign planes_o = g_reduce[ReduceLevels].planes[0];
  assign any_o = g_reduce[ReduceLevels].any[0];
  assign multiple_o = g_reduce[ReduceLevels].multiple[0];

  // ------------------------------------------------------------------
  // Readback

  // Select the addressed group of four words in each copy
  for (genvar copy = 0; copy < Copies; copy++) begin : g_read
    group_word_t [ReadGroups-1:0] words;

    for (genvar n = 0; n < ReadGroups; n++) begin : g_group
      for (genvar j = 0; j < GroupWords; j++) begin : g_word
        if (GroupWords * n + j < COUNT) begin : g_entry
          assign words[n][j] = image_word(g_comparator[GroupWords*n+j].entry[copy]);
        end else begin : g_pad
          assign words[n][j] = '0;
        end
      end
    end

    if (ReadLevels == 0) begin : g_single
      assign read_o[copy] = words[0];
    end else begin : g_select
      kw_mux #(
          .COUNT       (ReadGroups),
          .WIDTH       ($bits(group_word_t)),
          .SELECT_WIDTH(ReadLevels)
      ) u_mux (
          .data_i  (words),
          .select_i(read_offset_i),
          .data_o  (read_o[copy])
      );
    end
  end

  // The offset is unused when the row holds one group
  if (ReadLevels == 0) begin : g_unused
    logic unused_offset;

    assign unused_offset = ^read_offset_i;
  end

  // ------------------------------------------------------------------
  // Assertions

  // A boundary at rank 31 would need a bin of 32
  assert property (@(posedge clk) disable iff (!rst_n) rank_overflow == '0)
  else $error("bin out of range at comparators %h of a row", rank_overflow);

  // A selected comparator reads a lane that carries a value
  assert property (@(posedge clk) disable iff (!rst_n) select_empty == '0)
  else $error("comparators %h of a row select an empty lane", select_empty);

endmodule
