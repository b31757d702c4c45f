// Feature lanes

module kw_feature
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type slot_t = logic,
    parameter type lsel_bus_t = logic,
    parameter type field_bus_t = logic,
    parameter type words_t = logic,
    parameter type fmap_t = logic,
    parameter type flane_bus_t = logic,
    parameter type shw_t = logic,
    parameter type rbq_t = logic,
    parameter type rbd_t = logic,
    parameter type cnt_feature_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Lane selects and slot status at E2, of which only the status and context fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t     slot_early_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input lsel_bus_t select_i,

    // Field values at E3
    input field_bus_t field_i,

    // Slot and state words at E4
    input slot_t  slot_i,
    input words_t words_i,

    // Shadow write and readback
    input  shw_t shadow_i,
    input  rbq_t readback_i,
    output rbd_t readback_o,

    output fmap_t        map_o,
    output flane_bus_t   lane_o,
    output slot_t        slot_o,
    output cnt_feature_t count_o
);

  `include "kw_widths.svh"

  localparam int unsigned Copies = 2;
  localparam int unsigned HalfFieldLanes = CFG.field_lanes;
  localparam int unsigned HalfFeatureLanes = CFG.feature_lanes;
  localparam int unsigned SourceWidth = kw_idx_w(HalfFieldLanes);
  localparam int unsigned HalfLaneWidth = kw_idx_w(HalfFeatureLanes);
  localparam int unsigned CountWidth = kw_idx_w(CFG.features) + 2;
  localparam int unsigned PrefixLevels = kw_idx_w(CFG.features);
  localparam int unsigned OverflowWidth = $bits(count_o.feature_overflow);
  localparam int unsigned DifferenceWidth = FieldWidth + 1;
  localparam int unsigned ResultWidth = FieldWidth + 2;
  localparam int unsigned FeatureWords = 2 * CFG.features;
  localparam int unsigned ReadbackWords = 4;
  localparam int unsigned OffsetBits = FeatureIndexWidth + 1;

  // Image word layout
  localparam int unsigned EnableBit = 31;
  localparam int unsigned StateBit = 30;
  localparam int unsigned WordLsb = 24;
  localparam int unsigned DescLsb = 16;
  localparam int unsigned ShiftLsb = 0;
  localparam logic [ImageAddrWidth-1:0] FirstWord = ImageAddrWidth'(ImageFeatureBase);
  localparam logic [ImageAddrWidth-1:0] EndWord = ImageAddrWidth'(ImageFeatureBase + FeatureWords);

  // Saturation limits
  localparam logic signed [FeatureWidth-1:0] FeatureMax = {1'b0, {(FeatureWidth - 1) {1'b1}}};
  localparam logic signed [FeatureWidth-1:0] FeatureMin = {1'b1, {(FeatureWidth - 1) {1'b0}}};

  typedef struct packed {
    logic                      enable;
    logic                      state;
    logic [WordIndexWidth-1:0] word;
    logic [DescIndexWidth-1:0] desc;
    logic [ShiftWidth-1:0]     shift;
    logic [OffsetWidth-1:0]    offset;
  } feature_cfg_t;

  // Config words of one image address
  function automatic logic [31:0] image_word(feature_cfg_t entry, logic offset_word);
    logic [31:0] word;
    word = '0;
    if (offset_word) begin
      word = entry.offset;
    end else begin
      word[EnableBit] = entry.enable;
      word[StateBit] = entry.state;
      word[WordLsb+:WordIndexWidth] = entry.word;
      word[DescLsb+:DescIndexWidth] = entry.desc;
      word[ShiftLsb+:ShiftWidth] = entry.shift;
    end
    return word;
  endfunction

  // ------------------------------------------------------------------
  // Config banks

  feature_cfg_t [           Copies-1:0][CFG.features-1:0] feature_cfg;

  logic                                                   shadow_hit;
  logic         [       OffsetBits-1:0]                   shadow_offset;
  logic         [FeatureIndexWidth-1:0]                   shadow_feature;
  logic                                                   shadow_offset_word;

  assign shadow_hit = shadow_i.valid && shadow_i.address >= FirstWord && shadow_i.address < EndWord;
  assign shadow_offset = OffsetBits'(shadow_i.address - FirstWord);
  assign shadow_feature = shadow_offset[1+:FeatureIndexWidth];
  assign shadow_offset_word = shadow_offset[0];

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    for (genvar f = 0; f < CFG.features; f++) begin : g_feature
      feature_cfg_t entry;
      logic         write_entry;

      assign write_entry = shadow_hit && shadow_i.copy == 1'(copy) &&
          shadow_feature == FeatureIndexWidth'(f);

      always_ff @(posedge clk) begin
        if (write_entry && !shadow_offset_word) begin
          entry.enable <= shadow_i.data[EnableBit];
          entry.state  <= shadow_i.data[StateBit];
          entry.word   <= shadow_i.data[WordLsb+:WordIndexWidth];
          entry.desc   <= shadow_i.data[DescLsb+:DescIndexWidth];
          entry.shift  <= shadow_i.data[ShiftLsb+:ShiftWidth];
        end
        if (write_entry && shadow_offset_word) begin
          entry.offset <= shadow_i.data;
        end
      end

      assign feature_cfg[copy][f] = entry;
    end
  end

  // ------------------------------------------------------------------
  // Readback

  rbd_t readback_d;

  always_comb begin
    logic [   ImageAddrWidth-1:0] address;
    logic [       OffsetBits-1:0] offset;
    logic [FeatureIndexWidth-1:0] feature;

    readback_d = '0;
    for (int k = 0; k < ReadbackWords; k++) begin
      address = {readback_i.address[ImageAddrWidth-1:2], 2'(k)};
      offset  = OffsetBits'(address - FirstWord);
      feature = offset[1+:FeatureIndexWidth];
      if (readback_i.valid && address >= FirstWord && address < EndWord) begin
        readback_d[32*k+:32] = image_word(feature_cfg[readback_i.copy][feature], offset[0]);
      end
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
  // E2 to E3: candidates and lane allocation

  logic                                                                         slot_live;
  logic                                                                         slot_counted;
  logic [              1:0][CFG.features-1:0]                                   candidate;
  logic [              1:0][CFG.features-1:0][ SourceWidth-1:0]                 source;
  logic [              1:0][  PrefixLevels:0][CFG.features-1:0][CountWidth-1:0] prefix;
  logic [              1:0][CFG.features-1:0]                                   granted;
  logic [              1:0][  CountWidth-1:0]                                   total;
  logic [OverflowWidth-1:0]                                                     overflow;

  assign slot_live = slot_early_i.valid && !slot_early_i.no_model;
  assign slot_counted = slot_live && !slot_early_i.unknown_type;

  // Match each feature against the field lanes of both halves
  always_comb begin
    logic                             enable;
    logic                             state;
    logic        [DescIndexWidth-1:0] desc;
    int unsigned                      lane;

    candidate = '0;
    source = '0;
    for (int h = 0; h < 2; h++) begin
      for (int f = 0; f < CFG.features; f++) begin
        enable = feature_cfg[slot_early_i.context_id][f].enable;
        state  = feature_cfg[slot_early_i.context_id][f].state;
        desc   = feature_cfg[slot_early_i.context_id][f].desc;
        for (int k = 0; k < HalfFieldLanes; k++) begin
          lane = h * HalfFieldLanes + k;
          if (slot_live && enable && select_i[lane].valid && select_i[lane].feeds &&
              select_i[lane].desc == desc && (!state || select_i[lane].after_key)) begin
            candidate[h][f] = 1'b1;
            source[h][f] = source[h][f] | SourceWidth'(k);
          end
        end
      end
    end
  end

  // Count lower-index candidates with a parallel prefix, so the rank of every feature settles in
  // log2(features) adder levels instead of a chain through all of them.
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int f = 0; f < CFG.features; f++) begin
        prefix[h][0][f] = (f == 0) ? '0 : CountWidth'(candidate[h][f-1]);
      end
      for (int level = 0; level < PrefixLevels; level++) begin
        for (int f = 0; f < CFG.features; f++) begin
          if (f >= (1 << level)) begin
            prefix[h][level+1][f] = prefix[h][level][f] + prefix[h][level][f-(1<<level)];
          end else begin
            prefix[h][level+1][f] = prefix[h][level][f];
          end
        end
      end
      for (int f = 0; f < CFG.features; f++) begin
        granted[h][f] = candidate[h][f] &&
            prefix[h][PrefixLevels][f] < CountWidth'(HalfFeatureLanes);
      end
      total[h] = prefix[h][PrefixLevels][CFG.features-1] +
          CountWidth'(candidate[h][CFG.features-1]);
    end
  end

  // Count candidates beyond the lanes of each half
  always_comb begin
    logic [CountWidth:0] excess;

    excess = '0;
    for (int h = 0; h < 2; h++) begin
      if (total[h] > CountWidth'(HalfFeatureLanes)) begin
        excess = excess + (CountWidth + 1)'(total[h] - CountWidth'(HalfFeatureLanes));
      end
    end
    overflow = slot_counted ? OverflowWidth'(excess) : '0;
  end

  // Gather the feature of every lane
  logic [SlotFeatureLanes-1:0]                            lane_valid_d;
  logic [SlotFeatureLanes-1:0][    FeatureIndexWidth-1:0] lane_feature_d;
  logic [SlotFeatureLanes-1:0][          SourceWidth-1:0] lane_source_d;
  logic [    CFG.features-1:0]                            map_present_d;
  logic [    CFG.features-1:0][FeatureLaneIndexWidth-1:0] map_lane_d;

  always_comb begin
    int unsigned lane;

    lane_valid_d   = '0;
    lane_feature_d = '0;
    lane_source_d  = '0;
    for (int h = 0; h < 2; h++) begin
      for (int j = 0; j < HalfFeatureLanes; j++) begin
        lane = h * HalfFeatureLanes + j;
        for (int f = 0; f < CFG.features; f++) begin
          if (granted[h][f] && prefix[h][PrefixLevels][f][HalfLaneWidth-1:0] == HalfLaneWidth'(j))
          begin
            lane_valid_d[lane]   = 1'b1;
            lane_feature_d[lane] = lane_feature_d[lane] | FeatureIndexWidth'(f);
            lane_source_d[lane]  = lane_source_d[lane] | source[h][f];
          end
        end
      end
    end
  end

  // A descriptor ends in one beat, so a feature is a candidate in one half only
  always_comb begin
    for (int f = 0; f < CFG.features; f++) begin
      map_present_d[f] = granted[0][f] || granted[1][f];
      if (granted[0][f]) begin
        map_lane_d[f] = FeatureLaneIndexWidth'(prefix[0][PrefixLevels][f][HalfLaneWidth-1:0]);
      end else begin
        map_lane_d[f] = FeatureLaneIndexWidth'(HalfFeatureLanes) +
            FeatureLaneIndexWidth'(prefix[1][PrefixLevels][f][HalfLaneWidth-1:0]);
      end
    end
  end

  logic [SlotFeatureLanes-1:0]                            lane_valid_e3;
  logic [SlotFeatureLanes-1:0][    FeatureIndexWidth-1:0] lane_feature_e3;
  logic [SlotFeatureLanes-1:0][          SourceWidth-1:0] lane_source_e3;
  logic [    CFG.features-1:0]                            map_present_e3;
  logic [    CFG.features-1:0][FeatureLaneIndexWidth-1:0] map_lane_e3;
  logic                                                   context_e3;
  logic [   OverflowWidth-1:0]                            overflow_e3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_e3 <= '0;
      map_present_e3 <= '0;
      overflow_e3 <= '0;
    end else begin
      lane_valid_e3 <= lane_valid_d;
      map_present_e3 <= map_present_d;
      overflow_e3 <= overflow;
    end
  end

  always_ff @(posedge clk) begin
    lane_feature_e3 <= lane_feature_d;
    lane_source_e3 <= lane_source_d;
    map_lane_e3 <= map_lane_d;
    context_e3 <= slot_early_i.context_id;
  end

  // ------------------------------------------------------------------
  // E3 to E4: field minus offset

  logic         [SlotFeatureLanes-1:0]                            lane_valid_e4;
  logic         [SlotFeatureLanes-1:0][    FeatureIndexWidth-1:0] lane_feature_e4;
  logic signed  [SlotFeatureLanes-1:0][      DifferenceWidth-1:0] difference_e4;
  logic signed  [SlotFeatureLanes-1:0][      DifferenceWidth-1:0] difference_d;
  logic         [SlotFeatureLanes-1:0]                            state_e4;
  logic         [SlotFeatureLanes-1:0][       WordIndexWidth-1:0] word_e4;
  logic         [SlotFeatureLanes-1:0][           ShiftWidth-1:0] shift_e4;
  feature_cfg_t [SlotFeatureLanes-1:0]                            lane_cfg;
  logic         [    CFG.features-1:0]                            map_present_e4;
  logic         [    CFG.features-1:0][FeatureLaneIndexWidth-1:0] map_lane_e4;

  always_comb begin
    int unsigned                  field_lane;
    logic signed [FieldWidth-1:0] field;

    for (int l = 0; l < SlotFeatureLanes; l++) begin
      lane_cfg[l] = feature_cfg[context_e3][lane_feature_e3[l]];
      field_lane = (l / HalfFeatureLanes) * HalfFieldLanes + int'(lane_source_e3[l]);
      field = $signed(field_i[field_lane].value[FieldWidth-1:0]);
      difference_d[l] = DifferenceWidth'(field) - DifferenceWidth'($signed(lane_cfg[l].offset));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_e4  <= '0;
      map_present_e4 <= '0;
    end else begin
      lane_valid_e4  <= lane_valid_e3;
      map_present_e4 <= map_present_e3;
    end
  end

  always_ff @(posedge clk) begin
    map_lane_e4 <= map_lane_e3;
    for (int l = 0; l < SlotFeatureLanes; l++) begin
      lane_feature_e4[l] <= lane_feature_e3[l];
      difference_e4[l] <= difference_d[l];
      state_e4[l] <= lane_cfg[l].state;
      word_e4[l] <= lane_cfg[l].word;
      shift_e4[l] <= lane_cfg[l].shift;
    end
  end

  // ------------------------------------------------------------------
  // E4 to E5: state word, shift and saturation

  logic signed [SlotFeatureLanes-1:0][FeatureWidth-1:0] value_d;

  always_comb begin
    logic signed [ResultWidth-1:0] subtrahend;
    logic signed [ResultWidth-1:0] result;
    logic signed [ResultWidth-1:0] shifted;
    logic                          in_range;

    for (int l = 0; l < SlotFeatureLanes; l++) begin
      subtrahend = state_e4[l] ? ResultWidth'($signed(words_i[word_e4[l]])) : '0;
      result = ResultWidth'($signed(difference_e4[l])) - subtrahend;
      shifted = result >>> shift_e4[l];

      // Check that every bit above the result sign repeats it
      in_range = &shifted[ResultWidth-1:FeatureWidth-1] || ~|shifted[ResultWidth-1:FeatureWidth-1];
      if (in_range) begin
        value_d[l] = shifted[FeatureWidth-1:0];
      end else if (shifted[ResultWidth-1]) begin
        value_d[l] = FeatureMin;
      end else begin
        value_d[l] = FeatureMax;
      end
    end
  end

  logic        [SlotFeatureLanes-1:0]                        lane_valid_e5;
  logic        [SlotFeatureLanes-1:0][FeatureIndexWidth-1:0] lane_feature_e5;
  logic signed [SlotFeatureLanes-1:0][     FeatureWidth-1:0] value_e5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_e5 <= '0;
      slot_o <= '0;
    end else begin
      lane_valid_e5 <= lane_valid_e4;
      slot_o <= slot_i;
    end
  end

  always_ff @(posedge clk) begin
    lane_feature_e5 <= lane_feature_e4;
    value_e5 <= value_d;
  end

  // ------------------------------------------------------------------
  // Outputs

  always_comb begin
    for (int f = 0; f < CFG.features; f++) begin
      map_o[f].present = map_present_e4[f];
      map_o[f].lane = map_lane_e4[f];
    end
    for (int l = 0; l < SlotFeatureLanes; l++) begin
      lane_o[l].valid   = lane_valid_e5[l];
      lane_o[l].feature = lane_feature_e5[l];
      lane_o[l].value   = value_e5[l];
    end
    count_o.feature_overflow = overflow_e3;
  end

  // ------------------------------------------------------------------
  // Assertions

  // Every feature lane carries at most one feature
  for (genvar l = 0; l < SlotFeatureLanes; l++) begin : g_lane_check
    logic [CFG.features-1:0] owners;

    always_comb begin
      for (int f = 0; f < CFG.features; f++) begin
        owners[f] = map_present_e4[f] && map_lane_e4[f] == FeatureLaneIndexWidth'(l);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(owners))
    else $error("feature lane %0d allocated twice", l);

    assert property (@(posedge clk) disable iff (!rst_n) lane_valid_e4[l] == |owners)
    else $error("feature lane %0d valid without a mapped feature", l);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid_e4[l] |-> owners[lane_feature_e4[l]])
    else $error("feature lane %0d carries a feature mapped elsewhere", l);

    // Lanes of a half fill from the bottom in feature order
    if (l % HalfFeatureLanes != 0) begin : g_order
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_valid_e3[l] |-> lane_valid_e3[l-1] && lane_feature_e3[l-1] < lane_feature_e3[l])
      else $error("feature lane %0d out of order", l);
    end
  end

  // Every allocated lane reads a delivered field
  for (genvar l = 0; l < SlotFeatureLanes; l++) begin : g_source_check
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid_e3[l] |->
        field_i[(l/HalfFeatureLanes)*HalfFieldLanes+int'(lane_source_e3[l])].select.valid)
    else $error("feature lane %0d reads an empty field lane", l);
  end

  // A descriptor is delivered in one field lane of a slot
  for (genvar f = 0; f < CFG.features; f++) begin : g_candidate_check
    assert property (@(posedge clk) disable iff (!rst_n) !(candidate[0][f] && candidate[1][f]))
    else $error("feature %0d found in both halves of a slot", f);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !slot_counted |-> overflow == '0)
  else $error("overflow counted for a slot without a model or type");

endmodule
