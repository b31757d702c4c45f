// Instrument key CAM

module kw_instcam
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type slot_t = logic,
    parameter type keyq_t = logic,
    parameter type keyq_copies_t = logic,
    parameter type camrd_t = logic,
    parameter type commit_t = logic,
    parameter type commit_copies_t = logic,
    parameter type camq_t = logic,
    parameter type camd_t = logic
) (
    input logic clk,
    input logic rst_n,

    input slot_t        slot_i,
    input keyq_copies_t key_i,

    input  commit_copies_t commit_i,
    input  camq_t          query_i,
    output camd_t          data_o,

    output camrd_t ram_read_o,
    output slot_t  slot_o
);

  `include "kw_widths.svh"

  localparam int unsigned Entries = CFG.instruments;
  localparam int unsigned EncodeLeaves = 1 << InstIndexWidth;
  localparam int unsigned Groups = InstrumentCopies;
  localparam int unsigned GroupSize = CFG.instrument_group;
  localparam int unsigned GroupIndexWidth = (Groups == 1) ? InstIndexWidth : $clog2(GroupSize);
  localparam int unsigned GroupSelectWidth = InstIndexWidth - GroupIndexWidth;
  localparam int unsigned EntryWidth = KeyWidth + 1;
  localparam int unsigned QueryLatency = 3;

  typedef struct packed {
    logic                      key_seen;
    logic                      hit;
    logic [InstIndexWidth-1:0] instrument;
    logic                      stale;
  } match_t;

  // Entries, each group written from its own commit copy
  logic [ Entries-1:0] entry_valid;
  logic [KeyWidth-1:0] entry_key   [Entries];

  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int unsigned First = g * GroupSize;
    localparam int unsigned Size = (Entries - First < GroupSize) ? Entries - First : GroupSize;

    logic            group_commit;
    logic [Size-1:0] commit_select;

    if (Groups == 1) begin : g_whole
      assign group_commit = commit_i[g].valid;
    end else begin : g_part
      assign group_commit = commit_i[g].valid &&
          commit_i[g].index[InstIndexWidth-1:GroupIndexWidth] == GroupSelectWidth'(g);
    end

    kw_decode #(
        .WIDTH(GroupIndexWidth),
        .COUNT(Size)
    ) u_commit_decode (
        .enable_i(group_commit),
        .index_i (commit_i[g].index[GroupIndexWidth-1:0]),
        .select_o(commit_select)
    );

    for (genvar j = 0; j < Size; j++) begin : g_entry
      logic [KeyWidth-1:0] key_q;

      assign entry_key[First+j] = key_q;

      always_ff @(posedge clk) begin
        if (commit_select[j]) begin
          key_q <= commit_i[g].key;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_valid[First+j] <= 1'b0;
        end else if (commit_select[j]) begin
          entry_valid[First+j] <= commit_i[g].key_valid;
        end
      end
    end
  end

  // Key request of this slot
  keyq_t key_lead;
  logic  key_request;

  assign key_lead = key_i[0];
  assign key_request = slot_i.valid && key_lead.valid;

  // Compare every valid entry with its group's key copy
  logic [Entries-1:0] match;

  for (genvar i = 0; i < Entries; i++) begin : g_compare
    logic [KeyWidth-1:0] key;

    assign key = key_i[i/GroupSize].key;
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

  // Take the stale check from commit copy 0. It then drives its own group and the check, which are
  // the loads of the single copy at the one-group layout build, while the other copies drive less.
  commit_t commit_check;

  assign commit_check = commit_i[0];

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
      message_next.stale = match_any && commit_check.valid && commit_check.index == match_index;
    end else begin
      message_next = message_base;
      if (message_base.hit && commit_check.valid &&
          commit_check.index == message_base.instrument) begin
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

  // Read back one entry through a query copy and an answer register per group
  (* keep *)
  camq_t [Groups-1:0] query_q;
  camd_t [Groups-1:0] answer_q;
  logic  [Groups-1:0] query_hit;

  for (genvar g = 0; g < Groups; g++) begin : g_readback
    localparam int unsigned First = g * GroupSize;
    localparam int unsigned Size = (Entries - First < GroupSize) ? Entries - First : GroupSize;

    logic [      Size-1:0][EntryWidth-1:0] group_entries;
    logic [EntryWidth-1:0]                 group_entry;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        query_q[g] <= '0;
      end else begin
        query_q[g] <= query_i;
      end
    end

    for (genvar j = 0; j < Size; j++) begin : g_entry
      assign group_entries[j] = {entry_valid[First+j], entry_key[First+j]};
    end

    kw_mux #(
        .COUNT       (Size),
        .WIDTH       (EntryWidth),
        .SELECT_WIDTH(GroupIndexWidth)
    ) u_entry_mux (
        .data_i  (group_entries),
        .select_i(query_q[g].index[GroupIndexWidth-1:0]),
        .data_o  (group_entry)
    );

    if (Groups == 1) begin : g_whole
      assign query_hit[g] = query_q[g].valid;
    end else begin : g_part
      assign query_hit[g] = query_q[g].valid &&
          query_q[g].index[InstIndexWidth-1:GroupIndexWidth] == GroupSelectWidth'(g);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        answer_q[g] <= '0;
      end else begin
        answer_q[g].valid     <= query_q[g].valid;
        answer_q[g].key_valid <= query_hit[g] && group_entry[KeyWidth];
        answer_q[g].key       <= query_hit[g] ? group_entry[KeyWidth-1:0] : '0;
      end
    end
  end

  // Merge the group answers
  camd_t answer;

  always_comb begin
    answer = '0;
    for (int g = 0; g < Groups; g++) begin
      answer = answer | answer_q[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_o <= '0;
    end else begin
      data_o <= answer;
    end
  end

  // Collect the fields this unit leaves unread
  logic unused_inputs;

  assign unused_inputs = ^{
    commit_i,
    key_i,
    slot_i,
    key_lead.key,
    commit_check.key,
    commit_check.key_valid,
    commit_check.clear_state
  };

  // Assertions
  if (Groups > 1 && (1 << GroupIndexWidth) != GroupSize) begin : g_group_size
    $error("a CAM group of %0d entries is not a power of two", GroupSize);
  end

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
    @(posedge clk) disable iff (!rst_n) query_i.valid |-> ##QueryLatency data_o.valid;
  endproperty
  a_query_answered :
  assert property (p_query_answered)
  else $error("CAM query not answered");

  property p_answer_needs_query;
    @(posedge clk) disable iff (!rst_n) data_o.valid |-> $past(
        query_i.valid, QueryLatency
    );
  endproperty
  a_answer_needs_query :
  assert property (p_answer_needs_query)
  else $error("CAM answer without query");

  property p_query_in_range;
    @(posedge clk) disable iff (!rst_n) query_i.valid |-> 32'(query_i.index) < Entries;
  endproperty
  a_query_in_range :
  assert property (p_query_in_range)
  else $error("query index beyond the CAM");

  property p_query_one_group;
    @(posedge clk) disable iff (!rst_n) query_q[0].valid |-> $onehot(
        query_hit
    );
  endproperty
  a_query_one_group :
  assert property (p_query_one_group)
  else $error("CAM query hit no group or several");

  property p_commit_in_range;
    @(posedge clk) disable iff (!rst_n) commit_check.valid |-> 32'(commit_check.index) < Entries;
  endproperty
  a_commit_in_range :
  assert property (p_commit_in_range)
  else $error("commit index beyond the CAM");

  // Copies agree with copy 0
  for (genvar g = 1; g < Groups; g++) begin : g_copies
    property p_key_copies_agree;
      @(posedge clk) disable iff (!rst_n) key_i[g] == key_i[0];
    endproperty
    a_key_copies_agree :
    assert property (p_key_copies_agree)
    else $error("key copy %0d differs from copy 0", g);

    property p_commit_copies_agree;
      @(posedge clk) disable iff (!rst_n) commit_i[g] == commit_i[0];
    endproperty
    a_commit_copies_agree :
    assert property (p_commit_copies_agree)
    else $error("commit copy %0d differs from copy 0", g);

    property p_query_copies_agree;
      @(posedge clk) disable iff (!rst_n) query_q[g] == query_q[0];
    endproperty
    a_query_copies_agree :
    assert property (p_query_copies_agree)
    else $error("query copy %0d differs from copy 0", g);
  end

endmodule
