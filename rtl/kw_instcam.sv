// Instrument key CAM

module kw_instcam
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type slot_t = logic,
    parameter type keyq_t = logic,
    parameter type camrd_t = logic,
    parameter type commit_t = logic,
    parameter type camq_t = logic,
    parameter type camd_t = logic
) (
    input logic clk,
    input logic rst_n,

    input slot_t slot_i,
    input keyq_t key_i,

    input  commit_t commit_i,
    input  camq_t   query_i,
    output camd_t   data_o,

    output camrd_t ram_read_o,
    output slot_t  slot_o
);

  `include "kw_widths.svh"

  localparam int unsigned Entries = CFG.instruments;
  localparam int unsigned EncodeLeaves = 1 << InstIndexWidth;

  typedef struct packed {
    logic                      key_seen;
    logic                      hit;
    logic [InstIndexWidth-1:0] instrument;
    logic                      stale;
  } match_t;

  // Entries
  logic [ Entries-1:0] entry_valid;
  logic [KeyWidth-1:0] entry_key     [Entries];
  logic [ Entries-1:0] commit_select;

  kw_decode #(
      .WIDTH(InstIndexWidth),
      .COUNT(Entries)
  ) u_commit_decode (
      .enable_i(commit_i.valid),
      .index_i (commit_i.index),
      .select_o(commit_select)
  );

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    logic [KeyWidth-1:0] key_q;

    assign entry_key[i] = key_q;

    always_ff @(posedge clk) begin
      if (commit_select[i]) begin
        key_q <= commit_i.key;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid[i] <= 1'b0;
      end else if (commit_select[i]) begin
        entry_valid[i] <= commit_i.key_valid;
      end
    end
  end

  // Key of this slot
  logic [KeyWidth-1:0] key;
  logic                key_request;

  assign key = key_i.key;
  assign key_request = slot_i.valid && key_i.valid;

  // Compare with every valid entry
  logic [Entries-1:0] match;

  for (genvar i = 0; i < Entries; i++) begin : g_compare
    assign match[i] = entry_valid[i] && entry_key[i] == key;
  end

  // Encode the lowest matching index as a balanced tree
  logic                      match_any;
  logic [InstIndexWidth-1:0] match_index;

  for (genvar level = 0; level <= InstIndexWidth; level++) begin : g_level
    localparam int unsigned Nodes = EncodeLeaves >> level;

    logic [Nodes-1:0]                     any;
    logic [Nodes-1:0][InstIndexWidth-1:0] index;

    if (level == 0) begin : g_leaf
      assign any   = EncodeLeaves'(match);
      assign index = '0;
    end else begin : g_node
      for (genvar n = 0; n < Nodes; n++) begin : g_pair
        assign any[n] = g_level[level-1].any[2*n] || g_level[level-1].any[2*n+1];
        assign index[n] = g_level[level-1].any[2*n] ? g_level[level-1].index[2*n] :
            g_level[level-1].index[2*n+1] | (InstIndexWidth'(1) << (level - 1));
      end
    end
  end

  assign match_any   = g_level[InstIndexWidth].any[0];
  assign match_index = g_level[InstIndexWidth].index[0];

  // Drive the state RAM read address straight from the encoder
  assign ram_read_o  = '{valid: key_request && match_any, index: match_index};

  // Merge this slot's match into the message's result
  match_t message_q;
  match_t message_base;
  match_t message_next;

  always_comb begin
    message_base = (slot_i.valid && slot_i.first) ? '0 : message_q;
    if (key_request) begin
      message_next.key_seen = 1'b1;
      message_next.hit = match_any;
      message_next.instrument = match_any ? match_index : '0;
      message_next.stale = match_any && commit_i.valid && commit_i.index == match_index;
    end else begin
      message_next = message_base;
      if (message_base.hit && commit_i.valid && commit_i.index == message_base.instrument) begin
        message_next.stale = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      message_q <= '0;
    end else begin
      message_q <= message_next;
    end
  end

  // Register the slot at E3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_o <= '0;
    end else begin
      slot_o <= slot_i;
      slot_o.key_seen <= message_next.key_seen;
      slot_o.hit <= message_next.hit;
      slot_o.instrument <= message_next.instrument;
      slot_o.stale <= message_next.stale;
    end
  end

  // Read back one entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_o <= '0;
    end else begin
      data_o.valid <= query_i.valid;
      if (query_i.valid) begin
        data_o.key <= entry_key[query_i.index];
        data_o.key_valid <= entry_valid[query_i.index];
      end
    end
  end

  // Collect the fields this unit leaves unread
  logic unused_inputs;

  assign unused_inputs = ^{commit_i, key_i, slot_i};

  // Assertions
  property p_one_key_per_message;
    @(posedge clk) disable iff (!rst_n) key_request |-> !message_base.key_seen;
  endproperty
  a_one_key_per_message :
  assert property (p_one_key_per_message)
  else $error("second key request in one message");

  property p_read_is_lowest_match;
    @(posedge clk) disable iff (!rst_n)
        ram_read_o.valid |-> match[ram_read_o.index] &&
        (EncodeLeaves'(match) & ((EncodeLeaves'(1) << ram_read_o.index) - 1)) == '0;
  endproperty
  a_read_is_lowest_match :
  assert property (p_read_is_lowest_match)
  else $error("encoder did not give the lowest match");

  property p_miss_has_no_match;
    @(posedge clk) disable iff (!rst_n) key_request && !ram_read_o.valid |-> match == '0;
  endproperty
  a_miss_has_no_match :
  assert property (p_miss_has_no_match)
  else $error("match vector set on a miss");

  property p_hit_needs_key;
    @(posedge clk) disable iff (!rst_n) message_q.hit |-> message_q.key_seen;
  endproperty
  a_hit_needs_key :
  assert property (p_hit_needs_key)
  else $error("hit without key");

  property p_stale_needs_hit;
    @(posedge clk) disable iff (!rst_n) message_q.stale |-> message_q.hit;
  endproperty
  a_stale_needs_hit :
  assert property (p_stale_needs_hit)
  else $error("stale without hit");

  property p_query_answered;
    @(posedge clk) disable iff (!rst_n) query_i.valid |=> data_o.valid;
  endproperty
  a_query_answered :
  assert property (p_query_answered)
  else $error("CAM query not answered");

  property p_answer_needs_query;
    @(posedge clk) disable iff (!rst_n) !query_i.valid |=> !data_o.valid;
  endproperty
  a_answer_needs_query :
  assert property (p_answer_needs_query)
  else $error("CAM answer without query");

  property p_commit_in_range;
    @(posedge clk) disable iff (!rst_n) commit_i.valid |-> 32'(commit_i.index) < Entries;
  endproperty
  a_commit_in_range :
  assert property (p_commit_in_range)
  else $error("commit index beyond the CAM");

endmodule
