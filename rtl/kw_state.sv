// Per-instrument state and action thresholds

module kw_state
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type slot_t = logic,
    parameter type camrd_t = logic,
    parameter type field_bus_t = logic,
    parameter type words_t = logic,
    parameter type commit_t = logic,
    parameter type actw_t = logic,
    parameter type actq_t = logic,
    parameter type actd_t = logic,
    parameter type shw_t = logic,
    parameter type rbq_t = logic,
    parameter type rbd_t = logic,
    parameter type frame_t = logic,
    parameter type ret_t = logic
) (
    input logic clk,
    input logic rst_n,

    input slot_t      slot_i,
    input camrd_t     ram_read_i,
    input field_bus_t field_i,
    input frame_t     frame_i,

    input  commit_t commit_i,
    input  actw_t   act_write_i,
    input  actq_t   act_query_i,
    output actd_t   act_data_o,

    input  shw_t shadow_i,
    input  rbq_t readback_i,
    output rbd_t readback_o,

    output slot_t  slot_o,
    output words_t words_o,
    output ret_t   retire_o
);

  `include "kw_widths.svh"

  localparam int unsigned Copies = 2;
  localparam int unsigned Entries = CFG.instruments;
  localparam int unsigned Words = CFG.state_words;
  localparam int unsigned Types = CFG.types;
  localparam int unsigned RowWidth = Words * StateWidth;
  localparam int unsigned ActWidth = 2 * ScoreWidth;
  localparam int unsigned WordsPerRead = 4;
  localparam int unsigned TypeStrideWidth = $clog2(ImageTypeStride);
  localparam int unsigned TypeSlotWidth = ImageAddrWidth - TypeStrideWidth;
  localparam int unsigned TypeSlots = Copies << TypeIndexWidth;

  // Image word fields of TYPE[t].UPDATE[w]
  localparam int unsigned OpLsb = 16;
  localparam int unsigned OpWidth = 3;
  localparam int unsigned DescLsb = 0;

  typedef struct packed {
    logic [OpWidth-1:0]        op;
    logic [DescIndexWidth-1:0] desc;
  } rule_t;

  typedef enum logic [1:0] {
    MODE_KEEP,
    MODE_ADD,
    MODE_LOAD,
    MODE_CLEAR
  } mode_e;

  // Decode the rule address once, by copy and type and by word
  logic                      rule_region;
  logic [ImageAddrWidth-1:0] rule_relative;
  logic [     TypeSlots-1:0] write_slot;
  logic [ImageTypeStride-1:0] write_offset;

  assign rule_relative = shadow_i.address - ImageAddrWidth'(ImageTypeBase);
  assign rule_region = shadow_i.valid &&
      32'(rule_relative[ImageAddrWidth-1:TypeStrideWidth]) < Types;

  kw_decode #(
      .WIDTH(TypeIndexWidth + 1),
      .COUNT(TypeSlots)
  ) u_slot_decode (
      .enable_i(rule_region),
      .index_i ({shadow_i.copy, rule_relative[TypeStrideWidth+:TypeIndexWidth]}),
      .select_o(write_slot)
  );

  kw_decode #(
      .WIDTH(TypeStrideWidth),
      .COUNT(ImageTypeStride)
  ) u_offset_decode (
      .enable_i(1'b1),
      .index_i (rule_relative[TypeStrideWidth-1:0]),
      .select_o(write_offset)
  );

  // Update rules, two copies
  rule_t [Copies-1:0][Types-1:0][Words-1:0] rules;

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    for (genvar t = 0; t < Types; t++) begin : g_type
      for (genvar w = 0; w < Words; w++) begin : g_word
        rule_t rule_q;

        always_ff @(posedge clk) begin
          if (write_slot[(c<<TypeIndexWidth)+t] && write_offset[ImageTypeUpdateBase+w]) begin
            rule_q <= '{
                op: shadow_i.data[OpLsb+:OpWidth],
                desc: shadow_i.data[DescLsb+:DescIndexWidth]
            };
          end
        end

        assign rules[c][t][w] = rule_q;
      end
    end
  end

  // Look up the rules of the slot's context and type
  rule_t [Words-1:0] slot_rules;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      slot_rules[w] = '0;
      if (32'(slot_i.type_index) < Types) begin
        slot_rules[w] = rules[slot_i.context_id][slot_i.type_index][w];
      end
    end
  end

  // Pick each rule's descriptor out of the field lanes
  logic [Words-1:0]                 lane_hit;
  logic [Words-1:0][StateWidth-1:0] lane_value;

  always_comb begin
    lane_hit   = '0;
    lane_value = '0;
    for (int w = 0; w < Words; w++) begin
      for (int l = 0; l < SlotFieldLanes; l++) begin
        if (field_i[l].select.valid && field_i[l].select.desc == slot_rules[w].desc) begin
          lane_hit[w]   = 1'b1;
          lane_value[w] = lane_value[w] | field_i[l].value[StateWidth-1:0];
        end
      end
    end
  end

  // Hold the captured values across the message's slots
  logic [Words-1:0]                 capture_present_q;
  logic [Words-1:0][StateWidth-1:0] capture_value_q;
  logic [Words-1:0]                 field_present;
  logic [Words-1:0][StateWidth-1:0] field_value;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      field_present[w] = lane_hit[w] || (!slot_i.first && capture_present_q[w]);
      field_value[w]   = lane_hit[w] ? lane_value[w] : capture_value_q[w];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_present_q <= '0;
    end else if (slot_i.valid) begin
      capture_present_q <= field_present;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_i.valid) begin
      capture_value_q <= field_value;
    end
  end

  // Keep the slot's stale flag current
  logic slot_commit_hit;
  logic slot_stale;

  assign slot_commit_hit = commit_i.valid && commit_i.index == slot_i.instrument;
  assign slot_stale = slot_i.stale || (slot_i.hit && slot_commit_hit);

  // Prepare the update at the message's last slot
  logic                              update_request;
  mode_e [Words-1:0]                 update_mode;
  logic  [Words-1:0][StateWidth-1:0] update_operand;
  logic  [Words-1:0]                 update_carry;

  assign update_request = slot_i.valid && slot_i.last && slot_i.hit && !slot_stale &&
      !slot_i.no_model && !slot_i.unknown_type;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      update_mode[w] = MODE_KEEP;
      update_operand[w] = field_value[w];
      update_carry[w] = 1'b0;
      case (slot_rules[w].op)
        UPDATE_LOAD: begin
          if (field_present[w]) begin
            update_mode[w] = MODE_LOAD;
          end
        end
        UPDATE_ADD: begin
          if (field_present[w]) begin
            update_mode[w] = MODE_ADD;
          end
        end
        UPDATE_SUBTRACT: begin
          if (field_present[w]) begin
            update_mode[w] = MODE_ADD;
            update_operand[w] = ~field_value[w];
            update_carry[w] = 1'b1;
          end
        end
        UPDATE_INCREMENT: begin
          update_mode[w] = MODE_ADD;
          update_operand[w] = '0;
          update_carry[w] = 1'b1;
        end
        UPDATE_CLEAR: begin
          update_mode[w] = MODE_CLEAR;
        end
        default: begin
          update_mode[w] = MODE_KEEP;
        end
      endcase
    end
  end

  // Register the message end, with its update if it has one
  logic                                       message_end;
  logic                                       end_valid_q;
  logic                                       end_context_q;
  logic  [      TagWidth-1:0]                 end_tag_q;
  logic                                       update_valid_q;
  logic  [InstIndexWidth-1:0]                 update_index_q;
  mode_e [         Words-1:0]                 update_mode_q;
  logic  [         Words-1:0][StateWidth-1:0] update_operand_q;
  logic  [         Words-1:0]                 update_carry_q;

  assign message_end = slot_i.valid && slot_i.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q    <= 1'b0;
      end_context_q  <= 1'b0;
      end_tag_q      <= '0;
      update_valid_q <= 1'b0;
      update_index_q <= '0;
    end else begin
      end_valid_q    <= message_end;
      end_context_q  <= slot_i.context_id;
      end_tag_q      <= slot_i.tag;
      update_valid_q <= update_request;
      update_index_q <= slot_i.instrument;
    end
  end

  always_ff @(posedge clk) begin
    if (update_request) begin
      update_mode_q <= update_mode;
      update_operand_q <= update_operand;
      update_carry_q <= update_carry;
    end
  end

  // Apply the rules to the message's words
  words_t words_q;
  words_t update_sum;
  words_t update_words;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      update_sum[w] = words_q[w] + update_operand_q[w] + StateWidth'(update_carry_q[w]);
      case (update_mode_q[w])
        MODE_ADD: update_words[w] = update_sum[w];
        MODE_LOAD: update_words[w] = update_operand_q[w];
        MODE_CLEAR: update_words[w] = '0;
        default: update_words[w] = words_q[w];
      endcase
    end
  end

  // Read index and instrument valid bit, sampled with the RAM read
  logic                      read_valid_q;
  logic [InstIndexWidth-1:0] read_index_q;
  logic                      read_entry_valid_q;

  // Hold the update until its frame ends. The buffer takes each commit one cycle late, so a read
  // at an edge still forwards the entries that the commit of that edge discards, just as it still
  // reads the row that a clear of that edge zeroes.
  typedef struct packed {
    logic                      valid;
    logic                      update;
    logic                      context_id;
    logic [TagWidth-1:0]       tag;
    logic [InstIndexWidth-1:0] index;
    words_t                    words;
  } pending_t;

  typedef struct packed {
    logic                      valid;
    logic [InstIndexWidth-1:0] index;
    words_t                    words;
  } row_write_t;

  logic       commit_clear;
  commit_t    commit_q;
  pending_t   pending_push;
  row_write_t pending_lookup;
  row_write_t ram_write;
  logic       update_errored;
  logic       write_enable;

  assign commit_clear = commit_i.valid && commit_i.clear_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= '0;
    end else begin
      commit_q <= commit_i;
    end
  end

  assign pending_push = '{
          valid: end_valid_q,
          update: update_valid_q,
          context_id: end_context_q,
          tag: end_tag_q,
          index: update_index_q,
          words: update_words
      };

  kw_state_pending #(
      .CFG        (CFG),
      .words_t    (words_t),
      .frame_t    (frame_t),
      .commit_t   (commit_t),
      .pending_t  (pending_t),
      .row_write_t(row_write_t),
      .ret_t      (ret_t)
  ) u_pending (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_i        (frame_i),
      .commit_i       (commit_q),
      .push_i         (pending_push),
      .lookup_index_i (read_index_q),
      .lookup_o       (pending_lookup),
      .query_tag_i    (end_tag_q),
      .query_errored_o(update_errored),
      .write_o        (ram_write),
      .retire_o       (retire_o)
  );

  assign write_enable = ram_write.valid;

  // Keep the written row one more cycle for a read sampled at the write edge
  logic                        written_valid_q;
  logic   [InstIndexWidth-1:0] written_index_q;
  words_t                      written_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid_q <= 1'b0;
      written_index_q <= '0;
    end else begin
      written_valid_q <= write_enable;
      written_index_q <= ram_write.index;
    end
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      written_words_q <= ram_write.words;
    end
  end

  // Instrument valid bits
  logic [Entries-1:0] entry_valid_q;
  logic [Entries-1:0] clear_select;
  logic [Entries-1:0] write_select;

  kw_decode #(
      .WIDTH(InstIndexWidth),
      .COUNT(Entries)
  ) u_clear_decode (
      .enable_i(commit_clear),
      .index_i (commit_i.index),
      .select_o(clear_select)
  );

  kw_decode #(
      .WIDTH(InstIndexWidth),
      .COUNT(Entries)
  ) u_write_decode (
      .enable_i(write_enable),
      .index_i (ram_write.index),
      .select_o(write_select)
  );

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[i] <= 1'b0;
      end else if (clear_select[i]) begin
        entry_valid_q[i] <= 1'b0;
      end else if (write_select[i]) begin
        entry_valid_q[i] <= 1'b1;
      end
    end
  end

  // State RAM
  logic [RowWidth-1:0] ram_row;

  kw_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(RowWidth)
  ) u_state_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_enable_i  (ram_read_i.valid),
      .read_address_i (ram_read_i.index),
      .read_data_o    (ram_row),
      .write_enable_i (write_enable),
      .write_address_i(ram_write.index),
      .write_data_i   (ram_write.words)
  );

  // INST_ACT copy for lookups
  logic [ActWidth-1:0] act_row;
  logic [ActWidth-1:0] act_register_row;

  kw_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(ActWidth)
  ) u_act_lookup_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_enable_i  (ram_read_i.valid),
      .read_address_i (ram_read_i.index),
      .read_data_o    (act_row),
      .write_enable_i (act_write_i.valid),
      .write_address_i(act_write_i.index),
      .write_data_i   ({act_write_i.buy, act_write_i.sell})
  );

  // INST_ACT copy for register reads
  kw_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(ActWidth)
  ) u_act_register_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_enable_i  (act_query_i.valid),
      .read_address_i (act_query_i.index),
      .read_data_o    (act_register_row),
      .write_enable_i (act_write_i.valid),
      .write_address_i(act_write_i.index),
      .write_data_i   ({act_write_i.buy, act_write_i.sell})
  );

  // Sample the read with its valid bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_index_q <= '0;
      read_entry_valid_q <= 1'b0;
    end else begin
      read_valid_q <= ram_read_i.valid;
      read_index_q <= ram_read_i.index;
      read_entry_valid_q <= entry_valid_q[ram_read_i.index];
    end
  end

  // Forward the youngest earlier update of the same instrument that may still take effect
  words_t read_words;

  always_comb begin
    if (update_valid_q && !update_errored && update_index_q == read_index_q) begin
      read_words = update_words;
    end else if (pending_lookup.valid) begin
      read_words = pending_lookup.words;
    end else if (written_valid_q && written_index_q == read_index_q) begin
      read_words = written_words_q;
    end else if (read_entry_valid_q) begin
      read_words = ram_row;
    end else begin
      read_words = '0;
    end
  end

  // Hold the message's words and thresholds
  logic signed [ScoreWidth-1:0] buy_q;
  logic signed [ScoreWidth-1:0] sell_q;

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      words_q <= read_words;
    end else if (slot_i.valid && slot_i.first) begin
      words_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buy_q  <= '0;
      sell_q <= '0;
    end else if (read_valid_q) begin
      {buy_q, sell_q} <= act_row;
    end else if (slot_i.valid && slot_i.first) begin
      buy_q  <= '0;
      sell_q <= '0;
    end
  end

  // Register the slot at E4
  slot_t slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_i;
      slot_q.stale <= slot_stale;
    end
  end

  always_comb begin
    slot_o = slot_q;
    slot_o.buy_threshold = buy_q;
    slot_o.sell_threshold = sell_q;
  end

  assign words_o = words_q;

  // Answer INST_ACT register reads two cycles after the query
  logic act_query_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_query_q <= 1'b0;
      act_data_o  <= '0;
    end else begin
      act_query_q <= act_query_i.valid;
      act_data_o.valid <= act_query_q;
      if (act_query_q) begin
        {act_data_o.buy, act_data_o.sell} <= act_register_row;
      end
    end
  end

  // Read back the update rules, of one type for all four words
  logic [ ImageAddrWidth-3:0]                        read_group;
  logic [  TypeSlotWidth-1:0]                        read_type;
  logic                                              read_type_valid;
  rule_t [        Copies-1:0][Words-1:0]             copy_rules;
  rule_t [         Words-1:0]                        type_rules;
  rbd_t                                              readback_words;

  assign read_group = readback_i.address[ImageAddrWidth-1:2] - (ImageAddrWidth - 2)'(ImageTypeBase / 4);
  assign read_type = read_group[ImageAddrWidth-3:TypeStrideWidth-2];
  assign read_type_valid = readback_i.valid && 32'(read_type) < Types;

  for (genvar c = 0; c < Copies; c++) begin : g_read_copy
    kw_mux #(
        .COUNT(Types),
        .WIDTH($bits(rule_t) * Words)
    ) u_type (
        .data_i  (rules[c]),
        .select_i(read_type[TypeIndexWidth-1:0]),
        .data_o  (copy_rules[c])
    );
  end

  assign type_rules = copy_rules[readback_i.copy];

  for (genvar k = 0; k < WordsPerRead; k++) begin : g_read_word
    logic [TypeStrideWidth-1:0] offset;
    logic [TypeStrideWidth-1:0] word;
    logic                       hit;
    rule_t                      rule;
    logic [                31:0] value;

    assign offset = {read_group[TypeStrideWidth-3:0], 2'(k)};
    assign word = offset - TypeStrideWidth'(ImageTypeUpdateBase);
    assign hit = read_type_valid && 32'(offset) >= ImageTypeUpdateBase && 32'(word) < Words;

    kw_mux #(
        .COUNT(Words),
        .WIDTH($bits(rule_t))
    ) u_word (
        .data_i  (type_rules),
        .select_i(word[WordIndexWidth-1:0]),
        .data_o  (rule)
    );

    always_comb begin
      value = '0;
      if (hit) begin
        value[OpLsb+:OpWidth] = rule.op;
        value[DescLsb+:DescIndexWidth] = rule.desc;
      end
    end

    assign readback_words[32*k+:32] = value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_o <= '0;
    end else begin
      readback_o <= readback_words;
    end
  end

  // Collect the fields this unit leaves unread
  logic unused_inputs;

  assign unused_inputs = ^{field_i, commit_i, shadow_i, readback_i, pending_lookup.index};

  // Assertions
  property p_read_belongs_to_slot;
    @(posedge clk) disable iff (!rst_n)
        read_valid_q |-> slot_i.valid && slot_i.hit && slot_i.instrument == read_index_q;
  endproperty
  a_read_belongs_to_slot :
  assert property (p_read_belongs_to_slot)
  else $error("state read without its slot");

  property p_update_needs_end;
    @(posedge clk) disable iff (!rst_n) update_valid_q |-> end_valid_q;
  endproperty
  a_update_needs_end :
  assert property (p_update_needs_end)
  else $error("update without its message end");

  property p_cleared_row_not_written;
    @(posedge clk) disable iff (!rst_n)
        commit_q.valid && commit_q.clear_state |->
        !(write_enable && ram_write.index == commit_q.index);
  endproperty
  a_cleared_row_not_written :
  assert property (p_cleared_row_not_written)
  else $error("state write after a clear of its instrument");

  property p_update_needs_key;
    @(posedge clk) disable iff (!rst_n) update_request |-> slot_i.key_seen;
  endproperty
  a_update_needs_key :
  assert property (p_update_needs_key)
  else $error("update for a message without key");

  property p_clear_beats_write;
    @(posedge clk) disable iff (!rst_n)
        write_enable && commit_clear && commit_i.index == ram_write.index |=>
        !entry_valid_q[written_index_q];
  endproperty
  a_clear_beats_write :
  assert property (p_clear_beats_write)
  else $error("state write in the cycle of a clear left the instrument valid");

  property p_stale_is_sticky;
    @(posedge clk) disable iff (!rst_n)
        slot_i.valid && !slot_i.first && slot_q.valid && slot_q.stale |-> slot_i.stale;
  endproperty
  a_stale_is_sticky :
  assert property (p_stale_is_sticky)
  else $error("stale flag cleared inside a message");

  property p_hit_is_held;
    @(posedge clk) disable iff (!rst_n)
        slot_i.valid && !slot_i.first && slot_q.valid && slot_q.hit |->
        slot_i.hit && slot_i.instrument == slot_q.instrument;
  endproperty
  a_hit_is_held :
  assert property (p_hit_is_held)
  else $error("instrument changed inside a message");

  property p_act_answered;
    @(posedge clk) disable iff (!rst_n) act_query_i.valid |-> ##2 act_data_o.valid;
  endproperty
  a_act_answered :
  assert property (p_act_answered)
  else $error("INST_ACT query not answered");

  property p_act_answer_needs_query;
    @(posedge clk) disable iff (!rst_n) act_data_o.valid |-> $past(
        act_query_i.valid, 2
    );
  endproperty
  a_act_answer_needs_query :
  assert property (p_act_answer_needs_query)
  else $error("INST_ACT answer without query");

endmodule
