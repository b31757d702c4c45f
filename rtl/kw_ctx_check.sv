// Image pool and type checks

module kw_ctx_check
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start_i,
    input  logic                      beat_valid_i,
    input  logic [ImageAddrWidth-3:0] beat_group_i,
    input  logic [             127:0] beat_data_i,
    input  logic [               3:0] type_offset_i,
    output logic                      pool_fail_o,
    output logic                      type_fail_o
);

  localparam int unsigned GroupWidth = ImageAddrWidth - 2;
  localparam int unsigned WordsPerBeat = 4;
  localparam int unsigned FeatureCodes = 1 << 5;
  localparam int unsigned PoolFirstGroup = ImagePoolBase / WordsPerBeat;
  localparam int unsigned PoolEndGroup = ImageNodeBase / WordsPerBeat;
  localparam int unsigned TypeEndGroup = ImageFeatureBase / WordsPerBeat;
  localparam int unsigned CheckPosition = 5;
  localparam int unsigned RankLimit = CFG.thresholds - 1;
  localparam int unsigned EndWidth = 9;
  localparam logic [EndWidth-1:0] TriggerMinEnd = EndWidth'(BeatBytes - 1);

  logic [WordsPerBeat-1:0][         31:0] word;

  // Fields of the four words
  logic [WordsPerBeat-1:0]                entry_valid;
  logic [WordsPerBeat-1:0][          4:0] entry_feature;
  logic [WordsPerBeat-1:0][RankWidth-1:0] entry_rank;
  logic [WordsPerBeat-1:0][         15:0] entry_threshold;
  logic [WordsPerBeat-1:0][          4:0] type_word;
  logic [WordsPerBeat-1:0][          3:0] descriptor;
  logic [WordsPerBeat-1:0]                is_descriptor;
  logic [WordsPerBeat-1:0][ EndWidth-1:0] entry_end;
  logic                                   in_pool;
  logic                                   in_types;
  logic [             2:0]                position;

  // Pool walk state
  logic                                   previous_valid;
  logic [             4:0]                previous_feature;
  logic [   RankWidth-1:0]                previous_rank;
  logic [            15:0]                previous_threshold;
  logic [FeatureCodes-1:0]                seen;
  logic                                   previous_valid_next;
  logic [             4:0]                previous_feature_next;
  logic [   RankWidth-1:0]                previous_rank_next;
  logic [            15:0]                previous_threshold_next;
  logic [FeatureCodes-1:0]                seen_next;
  logic                                   pool_bad;

  // Type walk state
  logic                                   type_enable;
  logic [             3:0]                type_key;
  logic [             3:0]                type_trigger;
  logic                                   key_enable;
  logic [    EndWidth-1:0]                key_end;
  logic                                   trigger_enable;
  logic [    EndWidth-1:0]                trigger_end;
  logic                                   type_enable_next;
  logic [             3:0]                type_key_next;
  logic [             3:0]                type_trigger_next;
  logic                                   key_enable_next;
  logic [    EndWidth-1:0]                key_end_next;
  logic                                   trigger_enable_next;
  logic [    EndWidth-1:0]                trigger_end_next;
  logic                                   descriptor_bad;
  logic                                   type_bad;

  assign word = beat_data_i;
  assign in_pool = beat_valid_i && (beat_group_i >= GroupWidth'(PoolFirstGroup))
      && (beat_group_i < GroupWidth'(PoolEndGroup));
  assign in_types = beat_valid_i && (beat_group_i < GroupWidth'(TypeEndGroup));
  assign position = beat_group_i[2:0];

  // Split the words into fields
  for (genvar j = 0; j < WordsPerBeat; j++) begin : g_field
    assign entry_valid[j] = word[j][31];
    assign entry_feature[j] = word[j][28:24];
    assign entry_rank[j] = word[j][20:16];
    assign entry_threshold[j] = word[j][15:0];
    assign type_word[j] = {position, 2'(j)};
    assign descriptor[j] = 4'(type_word[j] - 5'd1);
    assign is_descriptor[j] = (type_word[j] >= 5'(ImageTypeDescBase))
        && (type_word[j] < 5'(ImageTypeUpdateBase));
    assign entry_end[j] = EndWidth'(word[j][7:0]) + EndWidth'(word[j][26:24]);
  end

  // Walk the pool entries of one beat in index order
  always_comb begin
    previous_valid_next     = previous_valid;
    previous_feature_next   = previous_feature;
    previous_rank_next      = previous_rank;
    previous_threshold_next = previous_threshold;
    seen_next               = seen;
    pool_bad                = 1'b0;
    if (in_pool) begin
      for (int j = 0; j < WordsPerBeat; j++) begin
        if (entry_valid[j]) begin
          if (32'(entry_rank[j]) > RankLimit) begin
            pool_bad = 1'b1;
          end
          if (previous_valid_next && (previous_feature_next == entry_feature[j])) begin
            if (({1'b0, entry_rank[j]} != {1'b0, previous_rank_next} + 1'b1) || ($signed(
                    entry_threshold[j]
                ) < $signed(
                    previous_threshold_next
                ))) begin
              pool_bad = 1'b1;
            end
          end else begin
            if ((entry_rank[j] != '0) || seen_next[entry_feature[j]]) begin
              pool_bad = 1'b1;
            end
            seen_next[entry_feature[j]] = 1'b1;
          end
        end
        previous_valid_next     = entry_valid[j];
        previous_feature_next   = entry_feature[j];
        previous_rank_next      = entry_rank[j];
        previous_threshold_next = entry_threshold[j];
      end
    end
  end

  // Walk the configuration and descriptors of one type
  always_comb begin
    type_enable_next    = type_enable;
    type_key_next       = type_key;
    type_trigger_next   = type_trigger;
    key_enable_next     = key_enable;
    key_end_next        = key_end;
    trigger_enable_next = trigger_enable;
    trigger_end_next    = trigger_end;
    descriptor_bad      = 1'b0;
    if (in_types) begin
      if (position == '0) begin
        type_enable_next    = word[0][31];
        type_key_next       = word[0][11:8];
        type_trigger_next   = word[0][15:12];
        key_enable_next     = 1'b0;
        key_end_next        = '0;
        trigger_enable_next = 1'b0;
        trigger_end_next    = '0;
      end
      for (int j = 0; j < WordsPerBeat; j++) begin
        if (is_descriptor[j]) begin
          if (type_enable_next && entry_valid[j] && (entry_end[j] < EndWidth'(type_offset_i))) begin
            descriptor_bad = 1'b1;
          end
          if (descriptor[j] == type_key_next) begin
            key_enable_next = entry_valid[j];
            key_end_next    = entry_end[j];
          end
          if (descriptor[j] == type_trigger_next) begin
            trigger_enable_next = entry_valid[j];
            trigger_end_next    = entry_end[j];
          end
        end
      end
    end
  end

  // Judge the type once its descriptors have passed
  assign type_bad = in_types && (position == 3'(CheckPosition)) && type_enable
      && (!key_enable || !trigger_enable || (key_end > trigger_end)
          || (trigger_end < TriggerMinEnd));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid     <= 1'b0;
      previous_feature   <= '0;
      previous_rank      <= '0;
      previous_threshold <= '0;
      seen               <= '0;
      type_enable        <= 1'b0;
      type_key           <= '0;
      type_trigger       <= '0;
      key_enable         <= 1'b0;
      key_end            <= '0;
      trigger_enable     <= 1'b0;
      trigger_end        <= '0;
      pool_fail_o        <= 1'b0;
      type_fail_o        <= 1'b0;
    end else if (start_i) begin
      previous_valid <= 1'b0;
      seen           <= '0;
      type_enable    <= 1'b0;
      pool_fail_o    <= 1'b0;
      type_fail_o    <= 1'b0;
    end else begin
      previous_valid     <= previous_valid_next;
      previous_feature   <= previous_feature_next;
      previous_rank      <= previous_rank_next;
      previous_threshold <= previous_threshold_next;
      seen               <= seen_next;
      type_enable        <= type_enable_next;
      type_key           <= type_key_next;
      type_trigger       <= type_trigger_next;
      key_enable         <= key_enable_next;
      key_end            <= key_end_next;
      trigger_enable     <= trigger_enable_next;
      trigger_end        <= trigger_end_next;
      if (pool_bad) begin
        pool_fail_o <= 1'b1;
      end
      if (descriptor_bad || type_bad) begin
        type_fail_o <= 1'b1;
      end
    end
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !beat_valid_i)
  else $error("kw_ctx_check: beat in the same cycle as the start");

  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_i && $past(
      beat_valid_i
  ) && !$past(
      start_i
  ) |-> beat_group_i == $past(
      beat_group_i
  ) + 1'b1)
  else $error("kw_ctx_check: beats out of address order");

endmodule
