// Value of one feature lane

module kw_feature_lane
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter int unsigned COPIES = 1,
    parameter type lane_cfg_t = logic,
    parameter type words_t = logic,
    localparam int unsigned FeatureIndexWidth = kw_idx_w(CFG.features),
    localparam int unsigned SourceWidth = kw_idx_w(CFG.field_lanes)
) (
    input logic clk,
    input logic rst_n,

    // Allocation and field values at E3
    input logic      [FeatureIndexWidth-1:0]                 feature_i,
    input logic      [      SourceWidth-1:0]                 source_i,
    input logic      [  CFG.field_lanes-1:0][FieldWidth-1:0] fields_i,
    input lane_cfg_t [     CFG.features-1:0]                 cfg_i,

    // State words at E4
    input words_t words_i,

    // Value at E5, one copy per comparator group
    output logic [COPIES-1:0][FeatureWidth-1:0] value_o
);

  localparam int unsigned WordIndexWidth = kw_idx_w(CFG.state_words);
  localparam int unsigned DifferenceWidth = FieldWidth + 1;
  localparam int unsigned ResultWidth = FieldWidth + 2;

  // Saturation limits
  localparam logic signed [FeatureWidth-1:0] FeatureMax = {1'b0, {(FeatureWidth - 1) {1'b1}}};
  localparam logic signed [FeatureWidth-1:0] FeatureMin = {1'b1, {(FeatureWidth - 1) {1'b0}}};

  // ------------------------------------------------------------------
  // E3 to E4: field minus offset

  logic signed [     FieldWidth-1:0] field;
  lane_cfg_t                         lane_cfg;
  logic signed [DifferenceWidth-1:0] difference;

  kw_mux #(
      .COUNT(CFG.field_lanes),
      .WIDTH(FieldWidth)
  ) u_field (
      .data_i  (fields_i),
      .select_i(source_i),
      .data_o  (field)
  );

  kw_mux #(
      .COUNT(CFG.features),
      .WIDTH($bits(lane_cfg_t))
  ) u_config (
      .data_i  (cfg_i),
      .select_i(feature_i),
      .data_o  (lane_cfg)
  );

  assign difference = DifferenceWidth'(field) - DifferenceWidth'($signed(lane_cfg.offset));

  logic signed [DifferenceWidth-1:0] difference_e4;
  logic                              state_e4;
  logic        [ WordIndexWidth-1:0] word_e4;
  logic        [     ShiftWidth-1:0] shift_e4;

  always_ff @(posedge clk) begin
    difference_e4 <= difference;
    state_e4 <= lane_cfg.state;
    word_e4 <= lane_cfg.word;
    shift_e4 <= lane_cfg.shift;
  end

  // ------------------------------------------------------------------
  // E4 to E5: state word, shift and saturation

  logic        [  StateWidth-1:0] word;
  logic signed [ ResultWidth-1:0] subtrahend;
  logic signed [ ResultWidth-1:0] result;
  logic signed [ ResultWidth-1:0] shifted;
  logic                           in_range;
  logic signed [FeatureWidth-1:0] value_d;

  kw_mux #(
      .COUNT(CFG.state_words),
      .WIDTH(StateWidth)
  ) u_word (
      .data_i  (words_i),
      .select_i(word_e4),
      .data_o  (word)
  );

  assign subtrahend = state_e4 ? ResultWidth'($signed(word)) : '0;
  assign result = ResultWidth'($signed(difference_e4)) - subtrahend;
  assign shifted = result >>> shift_e4;

  // Check that every bit above the result sign repeats it
  assign in_range = &shifted[ResultWidth-1:FeatureWidth-1] ||
      ~|shifted[ResultWidth-1:FeatureWidth-1];
  assign value_d = in_range ? shifted[FeatureWidth-1:0] :
      shifted[ResultWidth-1] ? FeatureMin : FeatureMax;

  // Register one copy per comparator group. The keep attribute stops synthesis from merging the
  // copies, which share their input.
  (* keep *)
  logic [COPIES-1:0][FeatureWidth-1:0] value_e5;

  for (genvar g = 0; g < COPIES; g++) begin : g_copy
    always_ff @(posedge clk) begin
      value_e5[g] <= value_d;
    end
  end

  assign value_o = value_e5;

  // ------------------------------------------------------------------
  // Assertions

  // A value out of range leaves at the limit of its sign in every copy
  for (genvar g = 0; g < COPIES; g++) begin : g_saturate_check
    assert property (@(posedge clk) disable iff (!rst_n) !in_range |=> value_e5[g] == ($past(
        result[ResultWidth-1]
    ) ? FeatureMin : FeatureMax))
    else
      $error("kw_feature_lane: a value out of range did not saturate to its sign in copy %0d", g);
  end

endmodule
