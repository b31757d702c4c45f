// Pending state writes

module kw_state_pending
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type words_t = logic,
    parameter type frame_t = logic,
    parameter type commit_t = logic,
    parameter type pending_t = logic,
    parameter type row_write_t = logic,
    parameter type ret_t = logic
) (
    input logic clk,
    input logic rst_n,

    input frame_t  frame_i,
    input commit_t commit_i,

    input pending_t push_i,

    input  logic       [kw_idx_w(CFG.instruments)-1:0] lookup_index_i,
    output row_write_t                                 lookup_o,

    input  logic [TagWidth-1:0] query_tag_i,
    output logic                query_errored_o,

    output row_write_t write_o,
    output ret_t       retire_o
);

  localparam int unsigned Entries = 2 * CFG.messages;
  localparam int unsigned PointerWidth = kw_idx_w(Entries);
  localparam int unsigned CountWidth = kw_idx_w(Entries + 1);
  localparam int unsigned Tags = 1 << TagWidth;
  localparam int unsigned IndexWidth = kw_idx_w(CFG.instruments);
  localparam logic [PointerWidth-1:0] LastPointer = PointerWidth'(Entries - 1);
  localparam int unsigned Words = CFG.state_words;

  typedef struct packed {
    logic                  update;
    logic                  context_id;
    logic [TagWidth-1:0]   tag;
    logic [IndexWidth-1:0] index;
    logic                  stale;
    logic                  ended;
    logic                  errored;
  } entry_t;

  // End status of each frame tag
  logic [Tags-1:0] tag_ended_q;
  logic [Tags-1:0] tag_errored_q;

  for (genvar g = 0; g < Tags; g++) begin : g_tag
    logic start;
    logic finish;

    assign start  = frame_i.start && frame_i.tag == TagWidth'(g);
    assign finish = frame_i.finish && frame_i.tag == TagWidth'(g);

    // A one-beat frame starts and finishes in the same beat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_ended_q[g]   <= 1'b0;
        tag_errored_q[g] <= 1'b0;
      end else if (start || finish) begin
        tag_ended_q[g]   <= finish;
        tag_errored_q[g] <= finish && frame_i.fcs_error;
      end
    end
  end

  assign query_errored_o = tag_errored_q[query_tag_i];

  // Take the end status of the pushed message's frame, including a finish in this cycle
  logic push_finish;
  logic push_ended;
  logic push_errored;

  assign push_finish  = frame_i.finish && frame_i.tag == push_i.tag;
  assign push_ended   = push_finish || tag_ended_q[push_i.tag];
  assign push_errored = push_finish ? frame_i.fcs_error : tag_errored_q[push_i.tag];

  // Ring pointers
  logic [PointerWidth-1:0] head_q;
  logic [PointerWidth-1:0] head_next;
  logic [PointerWidth-1:0] tail_q;
  logic [  CountWidth-1:0] count_q;
  logic                    pop;

  assign head_next = (head_q == LastPointer) ? '0 : head_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= head_next;
      end
      if (push_i.valid) begin
        tail_q <= (tail_q == LastPointer) ? '0 : tail_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(push_i.valid) - CountWidth'(pop);
    end
  end

  logic [Entries-1:0] push_select;
  logic [Entries-1:0] pop_select;

  kw_decode #(
      .WIDTH(PointerWidth),
      .COUNT(Entries)
  ) u_push_decode (
      .enable_i(push_i.valid),
      .index_i (tail_q),
      .select_o(push_select)
  );

  kw_decode #(
      .WIDTH(PointerWidth),
      .COUNT(Entries)
  ) u_pop_decode (
      .enable_i(pop),
      .index_i (head_q),
      .select_o(pop_select)
  );

  // Entries
  logic   [Entries-1:0] valid_q;
  entry_t [Entries-1:0] entry_q;
  words_t [Entries-1:0] words_q;

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    logic finish_hit;
    logic commit_hit;
    logic good;

    // A commit stales the entry unless its frame has already ended good; a clear always does
    assign good = entry_q[e].ended && !entry_q[e].errored;
    assign finish_hit = frame_i.finish && frame_i.tag == entry_q[e].tag && !entry_q[e].ended;
    assign commit_hit = commit_i.valid && commit_i.index == entry_q[e].index &&
        (commit_i.clear_state || !good);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[e] <= 1'b0;
        entry_q[e] <= '0;
      end else if (push_select[e]) begin
        valid_q[e] <= 1'b1;
        entry_q[e] <= '{
            update: push_i.update,
            context_id: push_i.context_id,
            tag: push_i.tag,
            index: push_i.index,
            stale: 1'b0,
            ended: push_ended,
            errored: push_errored
        };
      end else if (pop_select[e]) begin
        valid_q[e] <= 1'b0;
      end else if (valid_q[e]) begin
        if (finish_hit) begin
          entry_q[e].ended   <= 1'b1;
          entry_q[e].errored <= frame_i.fcs_error;
        end
        if (commit_hit) begin
          entry_q[e].stale <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push_select[e]) begin
        words_q[e] <= push_i.words;
      end
    end
  end

  // Head pointer copies, one per state word
  // Each copy selects one word of the row written into the RAM. A single pointer drove the select
  // of all 512 bits, over 8,000 loads at the shipped size. The keep attribute stops synthesis from
  // merging the copies, which share their inputs.
  (* keep *)
  logic [Words-1:0][PointerWidth-1:0] head_copy_q;

  for (genvar w = 0; w < Words; w++) begin : g_head_copy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_copy_q[w] <= '0;
      end else if (pop) begin
        head_copy_q[w] <= head_next;
      end
    end
  end

  // Leave in order once the frame has ended
  entry_t head;
  words_t head_words;
  logic   head_cleared;

  kw_mux #(
      .COUNT(Entries),
      .WIDTH($bits(entry_t))
  ) u_head_entry (
      .data_i  (entry_q),
      .select_i(head_q),
      .data_o  (head)
  );

  for (genvar w = 0; w < Words; w++) begin : g_head_word
    logic [Entries-1:0][StateWidth-1:0] column;

    for (genvar e = 0; e < Entries; e++) begin : g_column
      assign column[e] = words_q[e][w];
    end

    kw_mux #(
        .COUNT(Entries),
        .WIDTH(StateWidth)
    ) u_head_word (
        .data_i  (column),
        .select_i(head_copy_q[w]),
        .data_o  (head_words[w])
    );
  end

  assign pop = valid_q[head_q] && head.ended;

  // A clear in this cycle cancels the write, because the row is already marked invalid and a
  // later write would bring the old words back
  assign head_cleared = commit_i.valid && commit_i.clear_state && commit_i.index == head.index;

  assign write_o.valid = pop && head.update && !head.stale && !head.errored && !head_cleared;
  assign write_o.index = head.index;
  assign write_o.words = head_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_o <= '0;
    end else begin
      retire_o.retire     <= pop;
      retire_o.context_id <= head.context_id;
    end
  end

  // Forward the newest entry of the instrument. Entries below the tail are younger than those at
  // or above it, because the ring wraps there.
  logic [Entries-1:0] match;
  logic [Entries-1:0] match_young;
  logic [Entries-1:0] match_old;
  logic [Entries-1:0] pick_young;
  logic [Entries-1:0] pick_old;
  logic [Entries-1:0] pick;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      match[e] = valid_q[e] && entry_q[e].update && !entry_q[e].stale && !entry_q[e].errored &&
          entry_q[e].index == lookup_index_i;
      match_young[e] = match[e] && PointerWidth'(e) < tail_q;
      match_old[e] = match[e] && PointerWidth'(e) >= tail_q;
    end
  end

  // Pick the highest set bit of each half
  always_comb begin
    logic above_young;
    logic above_old;

    above_young = 1'b0;
    above_old   = 1'b0;
    for (int e = Entries - 1; e >= 0; e--) begin
      pick_young[e] = match_young[e] && !above_young;
      pick_old[e]   = match_old[e] && !above_old;
      above_young   = above_young || match_young[e];
      above_old     = above_old || match_old[e];
    end
  end

  assign pick = (match_young != '0) ? pick_young : pick_old;

  always_comb begin
    lookup_o.valid = match != '0;
    lookup_o.index = lookup_index_i;
    lookup_o.words = '0;
    for (int e = 0; e < Entries; e++) begin
      lookup_o.words = lookup_o.words | (pick[e] ? words_q[e] : '0);
    end
  end

  // Collect the fields this buffer leaves unread
  logic unused_fields;

  assign unused_fields = ^{frame_i, commit_i, head.tag};

  // Assertions
  logic [CountWidth-1:0] valid_count;

  always_comb begin
    valid_count = '0;
    for (int e = 0; e < Entries; e++) begin
      valid_count = valid_count + CountWidth'(valid_q[e]);
    end
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_i.valid && count_q == CountWidth'(Entries) |-> pop)
  else $error("kw_state_pending: push into a full buffer");

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) valid_count == count_q)
  else $error("kw_state_pending: count differs from the valid entries");

  if ($bits(words_t) != Words * StateWidth) begin : g_words_shape
    $error("words_t holds %0d bits, not %0d words of %0d", $bits(words_t), Words, StateWidth);
  end

  for (genvar w = 0; w < Words; w++) begin : g_head_copy_check
    a_head_copies_agree :
    assert property (@(posedge clk) disable iff (!rst_n) head_copy_q[w] == head_q)
    else $error("kw_state_pending: head copy %0d differs from the head pointer", w);
  end

  a_pop_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0)
  else $error("kw_state_pending: pop from an empty buffer");

  a_write_with_pop :
  assert property (@(posedge clk) disable iff (!rst_n) write_o.valid |-> pop && head.ended)
  else $error("kw_state_pending: RAM write without a leaving entry");

  a_written_or_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_o.valid |-> !head.errored && !head.stale && head.update)
  else $error("kw_state_pending: an entry both written and discarded");

  a_one_forward :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick
  ) && (pick != '0) == (match != '0))
  else $error("kw_state_pending: forwarding picked other than one entry");

  a_errored_ended :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[head_q] && head.errored |-> head.ended)
  else $error("kw_state_pending: errored entry without a frame end");

  for (genvar e = 0; e < Entries; e++) begin : g_entry_check
    a_tag_not_reused :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_i.start && valid_q[e] |-> frame_i.tag != entry_q[e].tag)
    else $error("kw_state_pending: tag %0d restarted while entry %0d waits", entry_q[e].tag, e);

    a_ended_sticky :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[e] && entry_q[e].ended && !pop_select[e] && !push_select[e] |=>
        entry_q[e].ended && $stable(
        entry_q[e].errored
    ))
    else $error("kw_state_pending: entry %0d lost its frame end", e);
  end

endmodule
