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
    parameter type fmap_copies_t = logic,
    parameter type flane_copies_t = logic,
    parameter type context_copies_t = logic,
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

    // Map and its context at E4, lanes and theirs at E5, one copy per comparator group
    output fmap_copies_t    map_o,
    output context_copies_t map_context_o,
    output flane_copies_t   lane_o,
    output context_copies_t lane_context_o,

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

  typedef struct packed {
    logic                      enable;
    logic                      state;
    logic [WordIndexWidth-1:0] word;
    logic [DescIndexWidth-1:0] desc;
    logic [ShiftWidth-1:0]     shift;
    logic [OffsetWidth-1:0]    offset;
  } feature_cfg_t;

  // Fields that a lane reads after allocation
  typedef struct packed {
    logic                      state;
    logic [WordIndexWidth-1:0] word;
    logic [ShiftWidth-1:0]     shift;
    logic [OffsetWidth-1:0]    offset;
  } lane_cfg_t;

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

  localparam int unsigned FeatureSlots = Copies << FeatureIndexWidth;
  localparam int unsigned PairIndexWidth = OffsetBits - 2;

  feature_cfg_t [           Copies-1:0][CFG.features-1:0] feature_cfg;

  logic                                                   shadow_hit;
  logic         [       OffsetBits-1:0]                   shadow_offset;
  logic         [FeatureIndexWidth-1:0]                   shadow_feature;
  logic                                                   shadow_offset_word;
  logic         [     FeatureSlots-1:0]                   shadow_select;

  assign shadow_hit = shadow_i.valid && shadow_i.address >= FirstWord && shadow_i.address < EndWord;
  assign shadow_offset = OffsetBits'(shadow_i.address - FirstWord);
  assign shadow_feature = shadow_offset[1+:FeatureIndexWidth];
  assign shadow_offset_word = shadow_offset[0];

  // Decode the written entry once for both copies
  kw_decode #(
      .WIDTH(FeatureIndexWidth + 1),
      .COUNT(FeatureSlots)
  ) u_shadow_decode (
      .enable_i(shadow_hit),
      .index_i ({shadow_i.copy, shadow_feature}),
      .select_o(shadow_select)
  );

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    for (genvar f = 0; f < CFG.features; f++) begin : g_feature
      feature_cfg_t entry;
      logic         write_entry;

      assign write_entry = shadow_select[(copy<<FeatureIndexWidth)+f];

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

  // A read of four aligned words covers the two words of an even and an odd feature
  logic [PairIndexWidth-1:0] readback_pair;
  logic                      readback_hit;
  rbd_t                      readback_d;

  assign readback_pair = PairIndexWidth'(readback_i.address[ImageAddrWidth-1:2] -
                                        FirstWord[ImageAddrWidth-1:2]);
  assign readback_hit = readback_i.valid &&
      {readback_i.address[ImageAddrWidth-1:2], 2'b00} >= FirstWord &&
      {readback_i.address[ImageAddrWidth-1:2], 2'b00} < EndWord;

  for (genvar k = 0; k < ReadbackWords / 2; k++) begin : g_readback
    feature_cfg_t [Copies-1:0] candidate_cfg;
    feature_cfg_t              read_cfg;

    for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
      kw_mux #(
          .COUNT(CFG.features),
          .WIDTH($bits(feature_cfg_t))
      ) u_mux (
          .data_i  (feature_cfg[copy]),
          .select_i({readback_pair, 1'(k)}),
          .data_o  (candidate_cfg[copy])
      );
    end

    assign read_cfg = candidate_cfg[readback_i.copy];
    assign readback_d[64*k+:32] = readback_hit ? image_word(read_cfg, 1'b0) : '0;
    assign readback_d[64*k+32+:32] = readback_hit ? image_word(read_cfg, 1'b1) : '0;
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

  logic                                                                slot_live;
  logic                                                                slot_counted;
  feature_cfg_t [ CFG.features-1:0]                                    early_cfg;
  logic         [              1:0][CFG.features-1:0]                  candidate;
  logic         [              1:0][CFG.features-1:0][SourceWidth-1:0] source;
  logic         [              1:0][CFG.features-1:0][ CountWidth-1:0] rank;
  logic         [              1:0][CFG.features-1:0]                  granted;
  logic         [              1:0][  CountWidth-1:0]                  total;
  logic         [              1:0][  CountWidth-1:0]                  excess;
  logic         [OverflowWidth-1:0]                                    overflow;

  assign slot_live = slot_early_i.valid && !slot_early_i.no_model;
  assign slot_counted = slot_live && !slot_early_i.unknown_type;
  assign early_cfg = feature_cfg[slot_early_i.context_id];

  for (genvar h = 0; h < 2; h++) begin : g_half
    // Match each feature against the field lanes of the half
    for (genvar f = 0; f < CFG.features; f++) begin : g_feature
      logic [HalfFieldLanes-1:0] lane_match;

      for (genvar k = 0; k < HalfFieldLanes; k++) begin : g_lane
        localparam int unsigned Lane = h * HalfFieldLanes + k;

        assign lane_match[k] = slot_live && early_cfg[f].enable && select_i[Lane].valid &&
            select_i[Lane].feeds && select_i[Lane].desc == early_cfg[f].desc &&
            (!early_cfg[f].state || select_i[Lane].after_key);
      end

      always_comb begin
        source[h][f] = '0;
        for (int k = 0; k < HalfFieldLanes; k++) begin
          if (lane_match[k]) source[h][f] = source[h][f] | SourceWidth'(k);
        end
      end

      assign candidate[h][f] = |lane_match;
    end

    // Count lower-index candidates with a parallel prefix, so the rank of every feature settles
    // in log2(features) adder levels instead of a chain through all of them.
    for (genvar level = 0; level <= PrefixLevels; level++) begin : g_prefix
      localparam int unsigned Span = (1 << level) / 2;

      logic [CFG.features-1:0][CountWidth-1:0] count;

      for (genvar f = 0; f < CFG.features; f++) begin : g_feature
        if (level == 0) begin : g_seed
          if (f == 0) begin : g_first
            assign count[f] = '0;
          end else begin : g_next
            assign count[f] = CountWidth'(candidate[h][f-1]);
          end
        end else if (f >= Span) begin : g_add
          assign count[f] = g_prefix[level-1].count[f] + g_prefix[level-1].count[f-Span];
        end else begin : g_pass
          assign count[f] = g_prefix[level-1].count[f];
        end
      end
    end

    for (genvar f = 0; f < CFG.features; f++) begin : g_grant
      assign rank[h][f] = g_prefix[PrefixLevels].count[f];
      assign granted[h][f] = candidate[h][f] && rank[h][f] < CountWidth'(HalfFeatureLanes);
    end

    // Count candidates beyond the lanes of the half
    assign total[h] = rank[h][CFG.features-1] + CountWidth'(candidate[h][CFG.features-1]);
    assign excess[h] = total[h] > CountWidth'(HalfFeatureLanes) ?
        total[h] - CountWidth'(HalfFeatureLanes) : '0;
  end

  assign overflow = slot_counted ? OverflowWidth'(excess[0]) + OverflowWidth'(excess[1]) : '0;

  // Gather the feature of every lane
  logic [SlotFeatureLanes-1:0]                            lane_valid_d;
  logic [SlotFeatureLanes-1:0][    FeatureIndexWidth-1:0] lane_feature_d;
  logic [SlotFeatureLanes-1:0][          SourceWidth-1:0] lane_source_d;
  logic [    CFG.features-1:0]                            map_present_d;
  logic [    CFG.features-1:0][FeatureLaneIndexWidth-1:0] map_lane_d;

  for (genvar l = 0; l < SlotFeatureLanes; l++) begin : g_gather
    localparam int unsigned Half = l / HalfFeatureLanes;
    localparam logic [HalfLaneWidth-1:0] Position = HalfLaneWidth'(l % HalfFeatureLanes);

    logic [CFG.features-1:0] owner;

    for (genvar f = 0; f < CFG.features; f++) begin : g_owner
      assign owner[f] = granted[Half][f] && rank[Half][f][HalfLaneWidth-1:0] == Position;
    end

    always_comb begin
      lane_feature_d[l] = '0;
      lane_source_d[l]  = '0;
      for (int f = 0; f < CFG.features; f++) begin
        if (owner[f]) begin
          lane_feature_d[l] = lane_feature_d[l] | FeatureIndexWidth'(f);
          lane_source_d[l]  = lane_source_d[l] | source[Half][f];
        end
      end
    end

    assign lane_valid_d[l] = |owner;
  end

  // A descriptor ends in one beat, so a feature is a candidate in one half only
  for (genvar f = 0; f < CFG.features; f++) begin : g_map
    assign map_present_d[f] = granted[0][f] || granted[1][f];
    assign map_lane_d[f] = granted[0][f] ?
        FeatureLaneIndexWidth'(rank[0][f][HalfLaneWidth-1:0]) :
        FeatureLaneIndexWidth'(HalfFeatureLanes) +
        FeatureLaneIndexWidth'(rank[1][f][HalfLaneWidth-1:0]);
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
  // E3 to E5: one instance per lane

  localparam int unsigned GroupCount = ComparatorCopies;

  logic      [SlotFeatureLanes-1:0]                                          lane_valid_e4;
  logic      [SlotFeatureLanes-1:0][FeatureIndexWidth-1:0]                   lane_feature_e4;
  lane_cfg_t [    CFG.features-1:0]                                          slot_cfg;
  logic      [SlotFeatureLanes-1:0][       GroupCount-1:0][FeatureWidth-1:0] value_e5;

  // Pick the slot's copy once for all lanes
  for (genvar f = 0; f < CFG.features; f++) begin : g_slot_cfg
    assign slot_cfg[f] = '{
            state: feature_cfg[context_e3][f].state,
            word: feature_cfg[context_e3][f].word,
            shift: feature_cfg[context_e3][f].shift,
            offset: feature_cfg[context_e3][f].offset
        };
  end

  for (genvar l = 0; l < SlotFeatureLanes; l++) begin : g_lane
    localparam int unsigned FirstFieldLane = (l / HalfFeatureLanes) * HalfFieldLanes;

    logic [HalfFieldLanes-1:0][FieldWidth-1:0] half_values;

    for (genvar k = 0; k < HalfFieldLanes; k++) begin : g_value
      assign half_values[k] = field_i[FirstFieldLane+k].value;
    end

    kw_feature_lane #(
        .CFG       (CFG),
        .COPIES    (GroupCount),
        .lane_cfg_t(lane_cfg_t),
        .words_t   (words_t)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .feature_i(lane_feature_e3[l]),
        .source_i (lane_source_e3[l]),
        .fields_i (half_values),
        .cfg_i    (slot_cfg),
        .words_i  (words_i),
        .value_o  (value_e5[l])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_e4 <= '0;
      slot_o <= '0;
    end else begin
      lane_valid_e4 <= lane_valid_e3;
      slot_o <= slot_i;
    end
  end

  always_ff @(posedge clk) begin
    lane_feature_e4 <= lane_feature_e3;
  end

  // ------------------------------------------------------------------
  // Copies for the comparator groups

  // The keep attribute stops synthesis from merging the copies, which share their inputs
  (* keep *)
  logic [GroupCount-1:0][CFG.features-1:0] map_present_e4;
  (* keep *)
  logic [GroupCount-1:0][CFG.features-1:0][FeatureLaneIndexWidth-1:0] map_lane_e4;
  (* keep *)
  logic [GroupCount-1:0] context_e4;
  (* keep *)
  logic [GroupCount-1:0][SlotFeatureLanes-1:0] lane_valid_e5;
  (* keep *)
  logic [GroupCount-1:0][SlotFeatureLanes-1:0][FeatureIndexWidth-1:0] lane_feature_e5;
  (* keep *)
  logic [GroupCount-1:0] context_e5;

  // Register one copy per comparator group
  for (genvar g = 0; g < GroupCount; g++) begin : g_group
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        map_present_e4[g] <= '0;
        context_e4[g] <= 1'b0;
        lane_valid_e5[g] <= '0;
        context_e5[g] <= 1'b0;
      end else begin
        map_present_e4[g] <= map_present_e3;
        context_e4[g] <= context_e3;
        lane_valid_e5[g] <= lane_valid_e4;
        context_e5[g] <= context_e4[g];
      end
    end

    always_ff @(posedge clk) begin
      map_lane_e4[g] <= map_lane_e3;
      lane_feature_e5[g] <= lane_feature_e4;
    end

    // Assemble the copy of the group
    for (genvar f = 0; f < CFG.features; f++) begin : g_map_out
      assign map_o[g][f].present = map_present_e4[g][f];
      assign map_o[g][f].lane = map_lane_e4[g][f];
    end

    for (genvar l = 0; l < SlotFeatureLanes; l++) begin : g_lane_out
      assign lane_o[g][l].valid   = lane_valid_e5[g][l];
      assign lane_o[g][l].feature = lane_feature_e5[g][l];
      assign lane_o[g][l].value   = value_e5[l][g];
    end

    assign map_context_o[g]  = context_e4[g];
    assign lane_context_o[g] = context_e5[g];
  end

  // ------------------------------------------------------------------
  // Outputs

  assign count_o.feature_overflow = overflow_e3;

  // ------------------------------------------------------------------
  // Assertions

  // Every feature lane carries at most one feature
  for (genvar l = 0; l < SlotFeatureLanes; l++) begin : g_lane_check
    logic [CFG.features-1:0] owners;

    always_comb begin
      for (int f = 0; f < CFG.features; f++) begin
        owners[f] = map_present_e4[0][f] && map_lane_e4[0][f] == FeatureLaneIndexWidth'(l);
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

  // The context copies name the copy of the slot at their edge
  for (genvar g = 0; g < GroupCount; g++) begin : g_context_check
    a_map_context_follows_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_i.valid |-> context_e4[g] == slot_i.context_id)
    else $error("map context copy %0d differs from the context of the E4 slot", g);

    a_lane_context_follows_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_o.valid |-> context_e5[g] == slot_o.context_id)
    else $error("lane context copy %0d differs from the context of the E5 slot", g);
  end

endmodule
