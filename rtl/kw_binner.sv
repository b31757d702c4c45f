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
  localparam int unsigned ReadbackWords = 4;

  // Image word layout
  localparam int unsigned ValidBit = 31;
  localparam int unsigned FeatureLsb = 24;
  localparam int unsigned RankLsb = 16;
  localparam int unsigned ThresholdLsb = 0;
  localparam logic [ImageAddrWidth-1:0] FirstWord = ImageAddrWidth'(ImagePoolBase);
  localparam logic [ImageAddrWidth-1:0] EndWord = ImageAddrWidth'(ImagePoolBase + Comparators);

  typedef struct packed {
    logic                         valid;
    logic [FeatureIndexWidth-1:0] feature;
    logic [RankWidth-1:0]         rank;
    logic [FeatureWidth-1:0]      threshold;
  } pool_entry_t;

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
  // Config banks

  pool_entry_t [              Copies-1:0][Comparators-1:0] pool;

  logic                                                    shadow_hit;
  logic        [ComparatorIndexWidth-1:0]                  shadow_offset;
  logic        [ComparatorIndexWidth-1:0]                  shadow_index;

  assign shadow_hit = shadow_i.valid && shadow_i.address >= FirstWord && shadow_i.address < EndWord;
  assign shadow_offset = ComparatorIndexWidth'(shadow_i.address - FirstWord);
  assign shadow_index = shadow_offset;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    for (genvar c = 0; c < Comparators; c++) begin : g_entry
      pool_entry_t entry;
      logic        write_entry;

      assign write_entry = shadow_hit && shadow_i.copy == 1'(copy) &&
          shadow_index == ComparatorIndexWidth'(c);

      always_ff @(posedge clk) begin
        if (write_entry) begin
          entry.valid     <= shadow_i.data[ValidBit];
          entry.feature   <= shadow_i.data[FeatureLsb+:FeatureIndexWidth];
          entry.rank      <= shadow_i.data[RankLsb+:RankWidth];
          entry.threshold <= shadow_i.data[ThresholdLsb+:FeatureWidth];
        end
      end

      assign pool[copy][c] = entry;
    end
  end

  // ------------------------------------------------------------------
  // Readback

  localparam int unsigned GroupWidth = ImageAddrWidth - 2;
  localparam logic [GroupWidth-1:0] FirstGroup = FirstWord[ImageAddrWidth-1:2];

  rbd_t readback_d;

  // Gather the four words of the addressed group with an AND-OR over the pool
  always_comb begin
    logic [GroupWidth-1:0] group;
    logic [           1:0] hit;

    group = readback_i.address[ImageAddrWidth-1:2];
    readback_d = '0;
    for (int c = 0; c < Comparators; c++) begin
      hit[0] = readback_i.valid && !readback_i.copy && group == FirstGroup + GroupWidth'(c / ReadbackWords);
      hit[1] = readback_i.valid && readback_i.copy && group == FirstGroup + GroupWidth'(c / ReadbackWords);
      readback_d[32*(c%ReadbackWords)+:32] = readback_d[32*(c%ReadbackWords)+:32] |
          ({32{hit[0]}} & image_word(pool[0][c])) | ({32{hit[1]}} & image_word(pool[1][c]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_o <= '0;
    end else begin
      readback_o <= readback_d;
    end
  end

  // ------------------------------------------------------------------
  // Map and lanes as plain vectors

  logic        [    CFG.features-1:0]                            map_present_in;
  logic        [    CFG.features-1:0][FeatureLaneIndexWidth-1:0] map_lane_in;
  logic        [SlotFeatureLanes-1:0]                            lane_valid_in;
  logic signed [SlotFeatureLanes-1:0][         FeatureWidth-1:0] lane_value_in;

  always_comb begin
    for (int f = 0; f < CFG.features; f++) begin
      map_present_in[f] = map_i[f].present;
      map_lane_in[f] = map_i[f].lane;
    end
    for (int l = 0; l < SlotFeatureLanes; l++) begin
      lane_valid_in[l] = lane_i[l].valid;
      lane_value_in[l] = lane_i[l].value[FeatureWidth-1:0];
    end
  end

  // ------------------------------------------------------------------
  // Per comparator: lane select from E4 to E5, compare from E5 to E6

  logic [     Comparators-1:0]                            select_present_d;
  logic [     Comparators-1:0][FeatureLaneIndexWidth-1:0] select_lane_d;
  logic [     Comparators-1:0]                            select_present_q;
  logic [     Comparators-1:0][FeatureLaneIndexWidth-1:0] select_lane_q;

  logic [     Comparators-1:0]                            at_or_above;
  logic [     Comparators-1:0]                            boundary;
  logic [        BinWidth-1:0][          Comparators-1:0] bin_bits;
  logic [SlotFeatureLanes-1:0][          Comparators-1:0] lane_match;
  logic [SlotFeatureLanes-1:0][             BinWidth-1:0] lane_bin;
  logic [     Comparators-1:0]                            rank_last;

  for (genvar c = 0; c < Comparators; c++) begin : g_comparator
    logic                                map_valid;
    logic        [FeatureIndexWidth-1:0] map_feature;
    logic signed [     FeatureWidth-1:0] threshold;
    logic        [        RankWidth-1:0] rank;

    assign map_valid = slot_map_i.context_id ? pool[1][c].valid : pool[0][c].valid;
    assign map_feature = slot_map_i.context_id ? pool[1][c].feature : pool[0][c].feature;
    assign threshold = $signed(slot_i.context_id ? pool[1][c].threshold : pool[0][c].threshold);
    assign rank = slot_i.context_id ? pool[1][c].rank : pool[0][c].rank;

    // Take the map entry of this comparator's feature
    always_comb begin
      logic                             present;
      logic [FeatureLaneIndexWidth-1:0] lane;
      logic                             hit;

      present = 1'b0;
      lane = '0;
      for (int f = 0; f < CFG.features; f++) begin
        hit = map_feature == FeatureIndexWidth'(f);
        present = present | (hit & map_present_in[f]);
        lane = lane | ({FeatureLaneIndexWidth{hit}} & map_lane_in[f]);
      end
      select_present_d[c] = map_valid && present;
      select_lane_d[c] = lane;
    end

    // Compare the selected lane's value with the threshold
    always_comb begin
      logic signed [FeatureWidth-1:0] value;
      logic        [    BinWidth-1:0] rank_next;

      value = '0;
      for (int l = 0; l < SlotFeatureLanes; l++) begin
        lane_match[l][c] = select_lane_q[c] == FeatureLaneIndexWidth'(l);
        value = value | ({FeatureWidth{lane_match[l][c]}} & lane_value_in[l]);
      end
      at_or_above[c] = select_present_q[c] && value >= threshold;
      rank_next = BinWidth'(rank) + 1'b1;
      for (int b = 0; b < BinWidth; b++) begin
        bin_bits[b][c] = rank_next[b];
      end
      rank_last[c] = rank == '1;
    end
  end

  logic [CFG.features-1:0]                            map_present_q;
  logic [CFG.features-1:0][FeatureLaneIndexWidth-1:0] map_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_present_q <= '0;
      map_present_q <= '0;
    end else begin
      select_present_q <= select_present_d;
      map_present_q <= map_present_in;
    end
  end

  always_ff @(posedge clk) begin
    select_lane_q <= select_lane_d;
    map_lane_q <= map_lane_in;
  end

  // Mark the last comparator of each thermometer run at or below the value
  always_comb begin
    logic continues;

    for (int c = 0; c < Comparators; c++) begin
      if (c + 1 < Comparators) begin
        continues = at_or_above[c+1] && select_lane_q[c+1] == select_lane_q[c];
      end else begin
        continues = 1'b0;
      end
      boundary[c] = at_or_above[c] && !continues;
    end
  end

  // Gather each lane's bin as a wide OR, since a lane has at most one boundary
  always_comb begin
    for (int l = 0; l < SlotFeatureLanes; l++) begin
      for (int b = 0; b < BinWidth; b++) begin
        lane_bin[l][b] = |(boundary & lane_match[l] & bin_bits[b]);
      end
    end
  end

  // Return each lane's bin to its feature
  logic [CFG.features-1:0][BinWidth-1:0] bin_d;

  always_comb begin
    for (int f = 0; f < CFG.features; f++) begin
      bin_d[f] = map_present_q[f] ? lane_bin[map_lane_q[f]] : '0;
    end
  end

  logic [CFG.features-1:0]               bin_present_q;
  logic [CFG.features-1:0][BinWidth-1:0] bin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_present_q <= '0;
      bin_q <= '0;
      slot_o <= '0;
    end else begin
      bin_present_q <= map_present_q;
      bin_q <= bin_d;
      slot_o <= slot_i;
    end
  end

  always_comb begin
    for (int f = 0; f < CFG.features; f++) begin
      bin_o[f].present = bin_present_q[f];
      bin_o[f].bin = bin_q[f];
    end
  end

  // ------------------------------------------------------------------
  // Assertions

  // A lane's run has at most one boundary when its thresholds ascend
  for (genvar l = 0; l < SlotFeatureLanes; l++) begin : g_lane_check
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(boundary & lane_match[l]))
    else $error("lane %0d has more than one run boundary", l);
  end

  for (genvar f = 0; f < CFG.features; f++) begin : g_bin_check
    assert property (@(posedge clk) disable iff (!rst_n) !bin_present_q[f] |-> bin_q[f] == '0)
    else $error("bin of missing feature %0d is not zero", f);

    // The lane named by the map carries this feature
    assert property (@(posedge clk) disable iff (!rst_n)
        map_present_q[f] |->
        lane_i[map_lane_q[f]].valid && lane_i[map_lane_q[f]].feature == FeatureIndexWidth'(f))
    else $error("feature %0d map disagrees with its value lane", f);
  end

  // A boundary at rank 31 would need a bin of 32
  assert property (@(posedge clk) disable iff (!rst_n) (boundary & rank_last) == '0)
  else $error("bin out of range at comparators %h", boundary & rank_last);

  // A selected comparator reads a lane that carries a value
  logic [Comparators-1:0] select_empty;

  always_comb begin
    for (int c = 0; c < Comparators; c++) begin
      select_empty[c] = select_present_q[c] && !lane_valid_in[select_lane_q[c]];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) select_empty == '0)
  else $error("comparators %h select an empty lane", select_empty);

endmodule
