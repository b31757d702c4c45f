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

  // The comparator logic is written as loops over arrays, because Verilator turns every generate
  // scope into flat code of its own and the pool then made a million lines of C++. Every index on
  // the left is the loop variable and the copy is picked with a conditional, so that synthesis
  // unrolls each loop into the same per-comparator logic without wide shifters.
  entry_t     [   Copies-1:0][COUNT-1:0] entry;
  logic       [    COUNT-1:0]            select_present_d;
  logic       [    COUNT-1:0]            select_present_q;
  logic       [    COUNT-1:0]            at_or_above;
  logic       [    COUNT-1:0]            continues;
  logic       [    COUNT-1:0]            boundary;
  logic       [LaneWidth-1:0]            select_lane_d    [COUNT];
  logic       [LaneWidth-1:0]            select_lane_q    [COUNT];
  logic       [RankWidth-1:0]            rank             [COUNT];
  logic       [    Lanes-1:0]            lane_hit         [COUNT];
  lane_bins_t                            comparator_planes[COUNT];

  // Checks only
  logic       [    COUNT-1:0]            rank_overflow;
  logic       [    COUNT-1:0]            select_empty;

  // Hold both copies of every entry
  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    for (genvar c = 0; c < COUNT; c++) begin : g_entry
      entry_t stored;

      always_ff @(posedge clk) begin
        if (write_i[copy] && write_column_i[c]) begin
          stored <= write_entry_i;
        end
      end

      assign entry[copy][c] = stored;
    end
  end

  // Select each comparator's lane from the E4 map
  always_comb begin
    for (int c = 0; c < COUNT; c++) begin
      logic                         valid;
      logic [FeatureIndexWidth-1:0] feature;

      valid = map_context_i ? entry[1][c].valid : entry[0][c].valid;
      feature = map_context_i ? entry[1][c].feature : entry[0][c].feature;
      select_present_d[c] = valid && map_present_i[feature];
      for (int k = 0; k < LaneWidth; k++) begin
        select_lane_d[c][k] = map_lane_plane_i[k][feature];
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
    for (int c = 0; c < COUNT; c++) begin
      logic signed [FeatureWidth-1:0] threshold;
      logic signed [FeatureWidth-1:0] value;

      threshold = context_i ? entry[1][c].threshold : entry[0][c].threshold;
      for (int k = 0; k < FeatureWidth; k++) begin
        value[k] = lane_value_plane_i[k][select_lane_q[c]];
      end
      at_or_above[c] = select_present_q[c] && value >= threshold;
      rank[c] = context_i ? entry[1][c].rank : entry[0][c].rank;
    end
  end

  // End the run where the next comparator is below the value or reads another lane
  always_comb begin
    for (int c = 0; c + 1 < COUNT; c++) begin
      continues[c] = at_or_above[c+1] && select_lane_q[c+1] == select_lane_q[c];
    end
    continues[COUNT-1] = next_at_or_above_i && next_select_lane_i == select_lane_q[COUNT-1];
  end

  always_comb begin
    for (int c = 0; c < COUNT; c++) begin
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
      select_empty[c]  = select_present_q[c] && !lane_valid_i[select_lane_q[c]];
    end
  end

  assign first_at_or_above_o = at_or_above[0];
  assign first_select_lane_o = select_lane_q[0];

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
          assign words[n][j] = image_word(entry[copy][GroupWords*n+j]);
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
