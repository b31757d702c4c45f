// State and CAM unit testbench

module tb_state;
  import kw_pkg::*;

  localparam kw_cfg_t CFG = KW_CFG;

  `include "kw_types.svh"

  localparam int unsigned Entries = CFG.instruments;
  localparam int unsigned Words = CFG.state_words;
  localparam int unsigned Types = CFG.types;
  localparam int unsigned Descriptors = CFG.descriptors;
  localparam int unsigned Lanes = SlotFieldLanes;
  localparam int unsigned KeyPool = 12;
  localparam int unsigned HotEntries = 8;
  localparam int unsigned TypeRegionWords = Types * ImageTypeStride;
  localparam int unsigned Groups = InstrumentCopies;
  localparam int unsigned GroupSize = CFG.instrument_group;
  localparam int unsigned CamLatency = 3;
  localparam int unsigned Tags = 1 << TagWidth;
  localparam int unsigned FrameMessages = CFG.messages;
  localparam int unsigned BufferEntries = 2 * CFG.messages;
  // Edges from a message end to its retirement, beyond the buffer ahead of it
  localparam int unsigned RetireSlack = 4;

  // The model's records are classes local to the testbench, and Verilator reports
  // class members and values passed through class handles as unused.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */

  // Message as the reference model sees it
  class tb_message;
    bit                 context_id;
    int unsigned        type_index;
    bit                 no_model;
    bit                 unknown_type;
    bit                 key_seen;
    bit                 hit;
    bit                 stale;
    int unsigned        commits;
    bit                 cleared;
    bit                 finished;
    bit          [ 3:0] tag;
    int unsigned        instrument;
    bit          [63:0] words        [      Words];
    bit          [21:0] buy;
    bit          [21:0] sell;
    bit                 desc_used    [Descriptors];
    bit                 desc_present [Descriptors];
    bit          [63:0] desc_value   [Descriptors];
  endclass

  // Update of a message whose frame has not ended yet
  class tb_update;
    int unsigned        instrument;
    bit          [63:0] words      [Words];
    bit          [ 3:0] tag;
    bit                 stale;
  endclass

  // Message end waiting for its retirement
  class tb_retire;
    bit          context_id;
    bit [3:0]    tag;
    int unsigned end_edge;
  endclass

  // One slot of a message, with what the model saw at its E3 edge
  class tb_slot;
    bit                 first;
    bit                 last;
    tb_message          message;
    bit                 has_key;
    bit          [63:0] key;
    keyq_t              request;
    field_bus_t         lanes;
    bit          [28:0] sequence_number;
    bit          [ 3:0] tag;
    bit                 seen_key;
    bit                 seen_hit;
    int unsigned        seen_instrument;
    bit          [63:0] seen_words      [Words];
    bit          [21:0] seen_buy;
    bit          [21:0] seen_sell;
  endclass

  // Everything driven in one cycle, with an optional fault on one key copy and one commit copy
  class tb_cycle;
    tb_slot         slot;
    frame_t         frame;
    commit_t        commit;
    actw_t          act_write;
    camq_t          cam_query;
    actq_t          act_query;
    shw_t           shadow;
    rbq_t           readback;
    int             key_fault_copy;
    bit      [63:0] key_fault_flip;
    int             commit_fault_copy;
    bit      [63:0] commit_fault_flip;
  endclass

  /* verilator lint_on DECLFILENAME */

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Units under test
  slot_t          cam_slot_in;
  keyq_copies_t   key_in;
  commit_t        commit;
  commit_copies_t commit_copies;
  camq_t          cam_query;
  camd_t          cam_data;
  camrd_t         state_read;
  slot_t          cam_slot_out;
  field_bus_t     field_lanes;
  actw_t          act_write;
  actq_t          act_query;
  actd_t          act_data;
  shw_t           shadow_write;
  rbq_t           readback_request;
  rbd_t           readback_data;
  slot_t          state_slot_out;
  words_t         state_words;
  frame_t         frame_status;
  ret_t           state_retire;

  kw_instcam #(
      .CFG            (CFG),
      .slot_t         (slot_t),
      .keyq_t         (keyq_t),
      .keyq_copies_t  (keyq_copies_t),
      .camrd_t        (camrd_t),
      .commit_t       (commit_t),
      .commit_copies_t(commit_copies_t),
      .camq_t         (camq_t),
      .camd_t         (camd_t)
  ) u_instcam (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_i    (cam_slot_in),
      .key_i     (key_in),
      .commit_i  (commit_copies),
      .query_i   (cam_query),
      .data_o    (cam_data),
      .ram_read_o(state_read),
      .slot_o    (cam_slot_out)
  );

  kw_state #(
      .CFG        (CFG),
      .slot_t     (slot_t),
      .camrd_t    (camrd_t),
      .field_bus_t(field_bus_t),
      .words_t    (words_t),
      .commit_t   (commit_t),
      .actw_t     (actw_t),
      .actq_t     (actq_t),
      .actd_t     (actd_t),
      .shw_t      (shw_t),
      .rbq_t      (rbq_t),
      .rbd_t      (rbd_t),
      .frame_t    (frame_t),
      .ret_t      (ret_t)
  ) u_state (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_i     (cam_slot_out),
      .ram_read_i (state_read),
      .field_i    (field_lanes),
      .frame_i    (frame_status),
      .commit_i   (commit),
      .act_write_i(act_write),
      .act_query_i(act_query),
      .act_data_o (act_data),
      .shadow_i   (shadow_write),
      .readback_i (readback_request),
      .readback_o (readback_data),
      .slot_o     (state_slot_out),
      .words_o    (state_words),
      .retire_o   (state_retire)
  );

  // Reference model
  bit          [ 63:0] model_state       [   Entries] [Words];
  bit                  cam_valid         [   Entries];
  bit          [ 63:0] cam_key           [   Entries];
  bit          [ 21:0] act_buy           [   Entries];
  bit          [ 21:0] act_sell          [   Entries];
  bit          [  2:0] rule_op           [         2] [Types] [Words];
  bit          [  3:0] rule_desc         [         2] [Types] [Words];
  bit          [ 63:0] key_pool          [   KeyPool];
  int unsigned         hot_entry         [HotEntries];

  tb_message           open_message;
  tb_message           closing_message;
  tb_slot              slot_at_e3;
  tb_slot              slot_at_e4;
  tb_slot              previous_slot;
  tb_cycle             schedule          [         $];

  // Frames: end status by tag (0 open, 1 good, 2 errored), updates waiting for their frame's end
  // and message ends waiting for their retirement
  localparam int unsigned FrameOpen = 0;
  localparam int unsigned FrameGood = 1;
  localparam int unsigned FrameErrored = 2;

  int unsigned         tag_status        [      Tags];
  int unsigned         tag_finish_edge   [      Tags];
  tb_update            pending           [         $];
  tb_retire            retiring          [         $];

  // Frame stimulus, in schedule indices that move down as the schedule runs
  bit          [  3:0] next_tag;
  bit          [  3:0] frame_tag;
  bit                  frame_open;
  int unsigned         frame_count;
  int unsigned         frame_limit;
  int                  frame_start_index;
  int                  frame_last_slot;
  int                  last_finish_index;
  int unsigned         error_percent;

  // Answers the model expects, with their due edge
  bit                  cam_answer_due    [CamLatency];
  bit          [ 63:0] cam_answer_key    [CamLatency];
  bit                  cam_answer_valid  [CamLatency];
  bit          [  1:0] act_answer_due;
  bit          [ 21:0] act_answer_buy    [         2];
  bit          [ 21:0] act_answer_sell   [         2];
  bit                  readback_due;
  bit          [127:0] readback_expected;

  // Coverage counters
  int unsigned         updates_written;
  int unsigned         updates_discarded;
  int unsigned         spacing_hits      [         7];
  int unsigned         last_write_edge   [   Entries];
  bit                  ever_written      [   Entries];
  int unsigned         stale_kinds       [         4];
  int unsigned         fault_misses;
  int unsigned         fault_writes;
  int unsigned         op_applied        [         8];
  int unsigned         checks;
  int unsigned         good_commits;
  int unsigned         errored_discards;
  int unsigned         pending_stales;
  int unsigned         pending_forwards;
  int unsigned         late_ends;
  int unsigned         retirements;
  int unsigned         full_edges;
  int unsigned         full_swaps;
  int unsigned         edge_count;
  int unsigned         seed;

  // Assemble a random number of bits
  function automatic bit [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  // Find the lowest valid entry holding the key copy of its group
  function automatic void cam_lookup(input bit [63:0] keys[Groups], output bit hit,
                                     output int unsigned index);
    hit   = 1'b0;
    index = 0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (cam_valid[i] && cam_key[i] == keys[i/GroupSize]) begin
        hit   = 1'b1;
        index = i;
      end
    end
  endfunction

  // Give every group the slot's key, and the faulty copy its flipped key
  function automatic void key_copies(input tb_cycle c, output bit [63:0] keys[Groups]);
    for (int g = 0; g < int'(Groups); g++) begin
      keys[g] = c.slot.key;
      if (g == c.key_fault_copy) keys[g] = c.slot.key ^ c.key_fault_flip;
    end
  endfunction

  // Take the commit copy of the entry's group
  function automatic commit_t commit_copy(tb_cycle c);
    commit_t copy;

    copy = c.commit;
    if (int'(32'(c.commit.index) / GroupSize) == c.commit_fault_copy) begin
      copy.key = c.commit.key ^ c.commit_fault_flip;
    end
    return copy;
  endfunction

  // Apply a message's rules to the words it read. The update waits for its frame's end, takes
  // effect at once if the frame ended good, and is dropped if it ended with an FCS error.
  function automatic void model_update(tb_message m);
    bit [63:0] updated[Words];
    tb_retire r;
    tb_update u;

    r = new;
    r.context_id = m.context_id;
    r.tag = m.tag;
    r.end_edge = edge_count;
    retiring.push_back(r);
    if (!m.hit || m.stale || m.no_model || m.unknown_type) begin
      if (m.hit && m.stale) begin
        updates_discarded++;
        stale_kinds[2*(m.commits>1)+m.cleared]++;
      end
      return;
    end
    for (int w = 0; w < Words; w++) begin
      bit [2:0] op;
      bit [3:0] desc;
      bit present;
      bit [63:0] value;

      op = rule_op[m.context_id][m.type_index][w];
      desc = rule_desc[m.context_id][m.type_index][w];
      present = m.desc_present[desc];
      value = m.desc_value[desc];
      updated[w] = m.words[w];
      case (op)
        3'd1: if (present) updated[w] = value;
        3'd2: if (present) updated[w] = m.words[w] + value;
        3'd3: if (present) updated[w] = m.words[w] - value;
        3'd4: updated[w] = m.words[w] + 64'd1;
        3'd5: updated[w] = '0;
        default: updated[w] = m.words[w];
      endcase
      if (present || op == 3'd4 || op == 3'd5) op_applied[op]++;
    end
    last_write_edge[m.instrument] = edge_count;
    ever_written[m.instrument] = 1'b1;
    updates_written++;
    if (tag_status[m.tag] != FrameOpen) late_ends++;
    if (tag_status[m.tag] == FrameGood) begin
      model_state[m.instrument] = updated;
      good_commits++;
    end else if (tag_status[m.tag] == FrameErrored) begin
      errored_discards++;
    end else begin
      u = new;
      u.instrument = m.instrument;
      u.words = updated;
      u.tag = m.tag;
      u.stale = 1'b0;
      pending.push_back(u);
    end
  endfunction

  // Take a frame's start or end. An end makes the frame's waiting updates take effect in order,
  // or drops them.
  function automatic void model_frame(frame_t f);
    tb_update keep[$];

    if (f.start) begin
      foreach (pending[k]) begin
        if (pending[k].tag == f.tag) $fatal(1, "stimulus: tag %0d restarted with updates waiting", f.tag);
      end
      tag_status[f.tag] = FrameOpen;
    end
    if (!f.finish) return;
    tag_status[f.tag] = f.fcs_error ? FrameErrored : FrameGood;
    tag_finish_edge[f.tag] = edge_count;
    foreach (pending[k]) begin
      tb_update u;

      u = pending[k];
      if (u.tag != f.tag) begin
        keep.push_back(u);
      end else if (f.fcs_error) begin
        errored_discards++;
      end else if (!u.stale) begin
        model_state[u.instrument] = u.words;
        good_commits++;
      end
    end
    pending = keep;
  endfunction

  // Words a lookup sees: the newest waiting update of the instrument, else the state in effect
  function automatic void model_view(int unsigned index, output bit [63:0] words[Words]);
    words = model_state[index];
    for (int k = pending.size() - 1; k >= 0; k--) begin
      if (pending[k].instrument == index && !pending[k].stale) begin
        words = pending[k].words;
        pending_forwards++;
        return;
      end
    end
  endfunction

  // Record a commit to the message's instrument after its match
  function automatic void mark_stale(tb_message m, commit_t commit_now);
    m.stale = 1'b1;
    m.commits++;
    if (commit_now.clear_state) m.cleared = 1'b1;
  endfunction

  // Step the model through one clock edge
  function automatic void model_edge(tb_cycle c);
    tb_slot s;

    s = c.slot;

    // Frame ends come before the commits of the same edge
    model_frame(c.frame);

    // Commits after a match mark the message stale
    if (c.commit.valid) begin
      if (closing_message != null && closing_message.hit &&
          closing_message.instrument == 32'(c.commit.index)) begin
        mark_stale(closing_message, c.commit);
      end
      if (open_message != null && !open_message.finished && open_message.hit &&
          open_message.instrument == 32'(c.commit.index)) begin
        mark_stale(open_message, c.commit);
      end
    end

    // The update of a message is final at the edge after its last slot
    if (closing_message != null) begin
      model_update(closing_message);
      closing_message = null;
    end

    // Look up the key and gather this slot's fields
    if (s != null) begin
      tb_message m;

      m = s.message;
      open_message = m;
      if (s.has_key) begin
        bit hit;
        int unsigned index;
        bit [63:0] keys[Groups];

        key_copies(c, keys);
        cam_lookup(keys, hit, index);
        m.key_seen = 1'b1;
        m.hit = hit;
        m.instrument = hit ? index : 0;
        if (hit) begin
          if (ever_written[index] && edge_count - last_write_edge[index] <= 6) begin
            spacing_hits[edge_count-last_write_edge[index]]++;
          end
          model_view(index, m.words);
          m.buy   = act_buy[index];
          m.sell  = act_sell[index];
          if (c.commit.valid && 32'(c.commit.index) == index) mark_stale(m, c.commit);
        end
      end
      for (int l = 0; l < Lanes; l++) begin
        if (s.lanes[l].select.valid) begin
          m.desc_present[s.lanes[l].select.desc] = 1'b1;
          m.desc_value[s.lanes[l].select.desc]   = s.lanes[l].value[63:0];
        end
      end
      s.seen_key = m.key_seen;
      s.seen_hit = m.hit;
      s.seen_instrument = m.instrument;
      for (int w = 0; w < Words; w++) begin
        s.seen_words[w] = m.hit ? m.words[w] : '0;
      end
      s.seen_buy  = m.hit ? m.buy : '0;
      s.seen_sell = m.hit ? m.sell : '0;
      if (s.last) begin
        m.finished = 1'b1;
        closing_message = m;
      end
    end

    // Register reads see the tables before this edge's writes, except the CAM query
    act_answer_due = {act_answer_due[0], c.act_query.valid};
    act_answer_buy[1] = act_answer_buy[0];
    act_answer_sell[1] = act_answer_sell[0];
    act_answer_buy[0] = act_buy[c.act_query.index];
    act_answer_sell[0] = act_sell[c.act_query.index];
    readback_due = c.readback.valid;
    readback_expected = '0;
    for (int k = 0; k < 4; k++) begin
      int unsigned address;
      int unsigned offset;

      address = 32'({c.readback.address[12:2], 2'(k)});
      offset  = address % ImageTypeStride;
      if (address < TypeRegionWords && offset >= ImageTypeUpdateBase &&
          offset < ImageTypeUpdateBase + Words) begin
        readback_expected[32*k+16+:3] =
            rule_op[c.readback.copy][address/ImageTypeStride][offset-ImageTypeUpdateBase];
        readback_expected[32*k+:4] =
            rule_desc[c.readback.copy][address/ImageTypeStride][offset-ImageTypeUpdateBase];
      end
    end

    // Apply this edge's table writes. A commit discards the waiting updates of its instrument.
    if (c.commit.valid) begin
      commit_t copy;

      foreach (pending[k]) begin
        if (pending[k].instrument == 32'(c.commit.index) && !pending[k].stale) begin
          pending[k].stale = 1'b1;
          pending_stales++;
        end
      end
      copy = commit_copy(c);
      cam_key[copy.index] = copy.key;
      cam_valid[copy.index] = copy.key_valid;
      if (c.commit.clear_state) begin
        for (int w = 0; w < Words; w++) model_state[c.commit.index][w] = '0;
      end
    end
    if (c.act_write.valid) begin
      act_buy[c.act_write.index]  = c.act_write.buy;
      act_sell[c.act_write.index] = c.act_write.sell;
    end
    if (c.shadow.valid) begin
      int unsigned address;
      int unsigned offset;

      address = 32'(c.shadow.address);
      offset  = address % ImageTypeStride;
      if (address < TypeRegionWords && offset >= ImageTypeUpdateBase &&
          offset < ImageTypeUpdateBase + Words) begin
        rule_op[c.shadow.copy][address/ImageTypeStride][offset-ImageTypeUpdateBase] =
            c.shadow.data[18:16];
        rule_desc[c.shadow.copy][address/ImageTypeStride][offset-ImageTypeUpdateBase] =
            c.shadow.data[3:0];
      end
    end

    // Queue the CAM query, which sees the table after this edge's commit
    for (int k = CamLatency - 1; k > 0; k--) begin
      cam_answer_due[k]   = cam_answer_due[k-1];
      cam_answer_key[k]   = cam_answer_key[k-1];
      cam_answer_valid[k] = cam_answer_valid[k-1];
    end
    cam_answer_due[0]   = c.cam_query.valid;
    cam_answer_key[0]   = cam_key[c.cam_query.index];
    cam_answer_valid[0] = cam_valid[c.cam_query.index];
  endfunction

  // Stop on the first mismatch
  function automatic void expect_equal(string what, logic [511:0] actual, logic [511:0] expected);
    checks++;
    if (actual !== expected) begin
      $fatal(1, "edge %0d: %s is %0h, expected %0h", edge_count, what, actual, expected);
    end
  endfunction

  // Compare one slot output with the model
  function automatic void check_slot(string unit, slot_t actual, tb_slot s, bit with_stale);
    expect_equal({unit, " valid"}, 512'(actual.valid), 512'(s != null));
    if (s == null) return;
    expect_equal({unit, " first"}, 512'(actual.first), 512'(s.first));
    expect_equal({unit, " last"}, 512'(actual.last), 512'(s.last));
    expect_equal({unit, " sequence"}, 512'(actual.message_sequence), 512'(s.sequence_number));
    expect_equal({unit, " tag"}, 512'(actual.tag), 512'(s.tag));
    expect_equal({unit, " key_seen"}, 512'(actual.key_seen), 512'(s.seen_key));
    expect_equal({unit, " hit"}, 512'(actual.hit), 512'(s.seen_hit));
    if (s.seen_hit) begin
      expect_equal({unit, " instrument"}, 512'(actual.instrument), 512'(s.seen_instrument));
    end
    if (with_stale) begin
      expect_equal({unit, " stale"}, 512'(actual.stale), 512'(s.seen_hit && s.message.stale));
    end
  endfunction

  // Compare every output after an edge
  function automatic void check_outputs();
    check_slot("instcam", cam_slot_out, slot_at_e3, 1'b1);
    check_slot("state", state_slot_out, slot_at_e4, 1'b1);
    if (slot_at_e4 != null) begin
      words_t expected;

      for (int w = 0; w < Words; w++) expected[w] = slot_at_e4.seen_words[w];
      expect_equal("state words", 512'(state_words), 512'(expected));
      expect_equal("buy threshold", 512'($unsigned(state_slot_out.buy_threshold)),
                   512'(slot_at_e4.seen_buy));
      expect_equal("sell threshold", 512'($unsigned(state_slot_out.sell_threshold)),
                   512'(slot_at_e4.seen_sell));
    end
    expect_equal("CAM answer valid", 512'(cam_data.valid), 512'(cam_answer_due[CamLatency-1]));
    if (cam_answer_due[CamLatency-1]) begin
      expect_equal("CAM answer valid bit", 512'(cam_data.key_valid),
                   512'(cam_answer_valid[CamLatency-1]));
      if (cam_answer_valid[CamLatency-1])
        expect_equal("CAM answer key", 512'(cam_data.key), 512'(cam_answer_key[CamLatency-1]));
    end
    expect_equal("INST_ACT answer valid", 512'(act_data.valid), 512'(act_answer_due[1]));
    if (act_answer_due[1]) begin
      expect_equal("INST_ACT answer buy", 512'(act_data.buy), 512'(act_answer_buy[1]));
      expect_equal("INST_ACT answer sell", 512'(act_data.sell), 512'(act_answer_sell[1]));
    end
    if (readback_due) expect_equal("rule readback", 512'(readback_data), 512'(readback_expected));
    else expect_equal("idle readback", 512'(readback_data), '0);
    check_retire();
  endfunction

  // Message ends retire in order, after their frame's end, each within the buffer's drain time
  function automatic void check_retire();
    if (state_retire.retire) begin
      tb_retire r;

      if (retiring.size() == 0) $fatal(1, "edge %0d: retirement without a message end", edge_count);
      r = retiring.pop_front();
      retirements++;
      expect_equal("retired context", 512'(state_retire.context_id), 512'(r.context_id));
      if (tag_status[r.tag] == FrameOpen || tag_finish_edge[r.tag] >= edge_count) begin
        $fatal(1, "edge %0d: message of tag %0d retired before its frame ended", edge_count, r.tag);
      end
      if (edge_count < r.end_edge + 2) begin
        $fatal(1, "edge %0d: message retired %0d edges after its end", edge_count,
               edge_count - r.end_edge);
      end
    end
    foreach (retiring[k]) begin
      tb_retire r;
      int unsigned due;

      r = retiring[k];
      if (tag_status[r.tag] == FrameOpen) break;
      due = r.end_edge > tag_finish_edge[r.tag] ? r.end_edge : tag_finish_edge[r.tag];
      due += BufferEntries + RetireSlack;
      if (edge_count > due) $fatal(1, "edge %0d: message of tag %0d not retired by edge %0d", edge_count, r.tag, due);
    end
  endfunction

  // Check the combinational RAM address before the edge
  function automatic void check_state_read(tb_cycle c);
    bit hit;
    int unsigned index;
    bit [63:0] keys[Groups];

    hit   = 1'b0;
    index = 0;
    if (c.slot != null && c.slot.has_key) begin
      key_copies(c, keys);
      cam_lookup(keys, hit, index);
    end
    expect_equal("RAM read valid", 512'(state_read.valid), 512'(hit));
    if (hit) expect_equal("RAM read index", 512'(state_read.index), 512'(index));
  endfunction

  // Drive one cycle, step the model at the edge and check
  task automatic run_cycle(tb_cycle c);
    tb_slot s;

    s = c.slot;
    cam_slot_in = '0;
    key_in = '0;
    if (s != null) begin
      cam_slot_in.valid = 1'b1;
      cam_slot_in.first = s.first;
      cam_slot_in.last = s.last;
      cam_slot_in.message_sequence = s.sequence_number;
      cam_slot_in.tag = s.tag;
      cam_slot_in.context_id = s.message.context_id;
      cam_slot_in.type_index = TypeIndexWidth'(s.message.type_index);
      cam_slot_in.no_model = s.message.no_model;
      cam_slot_in.unknown_type = s.message.unknown_type;
      if (s.has_key) begin
        for (int g = 0; g < int'(Groups); g++) key_in[g] = s.request;
        if (c.key_fault_copy >= 0) key_in[c.key_fault_copy].key ^= c.key_fault_flip;
      end
    end
    field_lanes = previous_slot != null ? previous_slot.lanes : random_idle_lanes();
    commit = c.commit;
    for (int g = 0; g < int'(Groups); g++) commit_copies[g] = c.commit;
    if (c.commit_fault_copy >= 0) commit_copies[c.commit_fault_copy].key ^= c.commit_fault_flip;
    frame_status = c.frame;
    act_write = c.act_write;
    cam_query = c.cam_query;
    act_query = c.act_query;
    shadow_write = c.shadow;
    readback_request = c.readback;
    #1;
    check_state_read(c);
    @(posedge clk);
    edge_count++;
    model_edge(c);
    slot_at_e4 = slot_at_e3;
    slot_at_e3 = s;
    previous_slot = s;
    #1;
    check_outputs();
    if (32'(u_state.u_pending.count_q) == BufferEntries) begin
      full_edges++;
      if (u_state.u_pending.push_i.valid && u_state.u_pending.pop) full_swaps++;
    end
  endtask

  // Lanes without a valid select carry noise
  function automatic field_bus_t random_idle_lanes();
    field_bus_t lanes;

    for (int l = 0; l < Lanes; l++) begin
      lanes[l].select.valid = 1'b0;
      lanes[l].select.desc = DescIndexWidth'($urandom);
      lanes[l].select.feeds = 1'($urandom);
      lanes[l].select.after_key = 1'($urandom);
      lanes[l].value = {1'($urandom), random64()};
    end
    return lanes;
  endfunction

  // Build records
  function automatic tb_cycle idle_cycle();
    tb_cycle c;

    c = new;
    c.slot = null;
    c.frame = '0;
    c.commit = '0;
    c.act_write = '0;
    c.cam_query = '0;
    c.act_query = '0;
    c.shadow = '0;
    c.readback = '0;
    c.key_fault_copy = -1;
    c.key_fault_flip = '0;
    c.commit_fault_copy = -1;
    c.commit_fault_flip = '0;
    return c;
  endfunction

  function automatic tb_message new_message(bit context_id, int unsigned type_index);
    tb_message m;

    m = new;
    m.context_id = context_id;
    m.type_index = type_index;
    return m;
  endfunction

  function automatic tb_message random_message();
    tb_message   m;
    int unsigned roll;

    m = new_message(1'($urandom), $urandom_range(Types - 1));
    roll = $urandom_range(99);
    m.no_model = roll < 4;
    m.unknown_type = roll >= 4 && roll < 8;
    return m;
  endfunction

  // Request the key, which arrives gathered and zero-filled above its length
  function automatic void put_key(tb_slot s, bit [63:0] key);
    s.has_key = 1'b1;
    s.key = key;
    s.request.valid = 1'b1;
    s.request.key = key;
  endfunction

  // Deliver a few descriptors the message has not carried yet
  function automatic void put_lanes(tb_slot s, int unsigned count);
    s.lanes = random_idle_lanes();
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned lane;
      int unsigned desc;

      lane = $urandom_range(Lanes - 1);
      desc = $urandom_range(Descriptors - 1);
      if (s.lanes[lane].select.valid || s.message.desc_used[desc]) continue;
      s.message.desc_used[desc]  = 1'b1;
      s.lanes[lane].select.valid = 1'b1;
      s.lanes[lane].select.desc  = DescIndexWidth'(desc);
    end
  endfunction

  function automatic tb_slot new_slot(tb_message m, bit first, bit last);
    tb_slot s;

    s = new;
    s.message = m;
    s.first = first;
    s.last = last;
    s.sequence_number = 29'($urandom);
    s.tag = m.tag;
    s.request = '0;
    s.has_key = 1'b0;
    s.lanes = random_idle_lanes();
    put_lanes(s, $urandom_range(4));
    return s;
  endfunction

  // Queue a message of several slots; returns the schedule index of its first slot
  function automatic int push_message(tb_message m, int unsigned slots, int key_slot,
                                      bit [63:0] key);
    int first_index;

    if (!frame_open) open_frame(1 + $urandom_range(FrameMessages - 1));
    m.tag = frame_tag;
    first_index = schedule.size();
    for (int unsigned k = 0; k < slots; k++) begin
      tb_cycle c;

      c = idle_cycle();
      c.slot = new_slot(m, k == 0, k == slots - 1);
      if (int'(k) == key_slot) put_key(c.slot, key);
      schedule.push_back(c);
    end
    frame_count++;
    frame_last_slot = schedule.size() - 1;
    if (frame_count >= frame_limit) close_frame(-1 + $urandom_range(5), $urandom_range(99) < error_percent);
    return first_index;
  endfunction

  // Start a frame of up to limit messages after the end of the previous one
  function automatic void open_frame(int unsigned limit);
    tb_cycle c;

    while (int'(schedule.size()) <= last_finish_index) schedule.push_back(idle_cycle());
    frame_start_index = schedule.size();
    frame_last_slot = frame_start_index;
    c = at(frame_start_index);
    c.frame.start = 1'b1;
    c.frame.tag = next_tag;
    frame_tag = next_tag;
    next_tag++;
    frame_open = 1'b1;
    frame_count = 0;
    frame_limit = limit;
  endfunction

  // End the open frame a few cycles from its last slot; a frame's last beat can come as early as
  // one cycle before the last slot reaches kw_instcam
  function automatic void close_frame(int offset, bit fcs_error);
    tb_cycle c;
    int index;

    if (!frame_open) return;
    index = frame_last_slot + offset;
    if (index < frame_start_index) index = frame_start_index;
    if (index < 0) index = 0;
    c = at(index);
    c.frame.finish = 1'b1;
    c.frame.tag = frame_tag;
    c.frame.fcs_error = fcs_error;
    last_finish_index = index;
    frame_open = 1'b0;
  endfunction

  // Run the next scheduled cycle, keeping the frame indices relative to the schedule
  task automatic run_next();
    run_cycle(schedule.pop_front());
    frame_start_index--;
    frame_last_slot--;
    last_finish_index--;
  endtask

  function automatic void push_idle(int unsigned cycles);
    for (int unsigned k = 0; k < cycles; k++) schedule.push_back(idle_cycle());
  endfunction

  // Put a side-band action on a schedule cycle, extending the schedule if needed
  function automatic tb_cycle at(int index);
    while (schedule.size() <= index) schedule.push_back(idle_cycle());
    return schedule[index];
  endfunction

  function automatic void place_commit(int index, commit_t commit_now);
    tb_cycle c;

    c = at(index);
    c.commit = commit_now;
  endfunction

  function automatic void place_act(int index, int unsigned entry);
    tb_cycle c;

    c = at(index);
    c.act_write.valid = 1'b1;
    c.act_write.index = InstIndexWidth'(entry);
    c.act_write.buy = 22'($urandom);
    c.act_write.sell = 22'($urandom);
  endfunction

  function automatic commit_t make_commit(int unsigned index, bit [63:0] key, bit key_valid,
                                          bit clear_state);
    commit_t c;

    c.valid = 1'b1;
    c.index = InstIndexWidth'(index);
    c.key = key;
    c.key_valid = key_valid;
    c.clear_state = clear_state;
    return c;
  endfunction

  // Run and empty the schedule
  task automatic run_schedule();
    close_frame($urandom_range(3), $urandom_range(99) < error_percent);
    while (schedule.size() > 0) run_next();
    for (int k = 0; k < 4; k++) run_cycle(idle_cycle());
  endtask

  // Idle until every message end has retired
  task automatic drain();
    for (int k = 0; k < int'(BufferEntries + RetireSlack) && retiring.size() != 0; k++) begin
      run_cycle(idle_cycle());
    end
    if (retiring.size() != 0) $fatal(1, "%0d message ends not retired", retiring.size());
  endtask

  // Let every waiting update leave, then compare the RAM and valid bits with the model
  task automatic check_ram();
    close_frame(0, 1'b0);
    while (schedule.size() > 0) run_next();
    for (int k = 0; k < int'(BufferEntries + RetireSlack); k++) run_cycle(idle_cycle());
    if (pending.size() != 0) $fatal(1, "%0d updates still waiting", pending.size());
    if (retiring.size() != 0) $fatal(1, "%0d message ends not retired", retiring.size());
    for (int i = 0; i < int'(Entries); i++) begin
      for (int w = 0; w < int'(Words); w++) begin
        bit [63:0] stored;

        stored = u_state.entry_valid_q[i] ? u_state.u_state_ram.memory[i][64*w+:64] : '0;
        expect_equal($sformatf("RAM word %0d of instrument %0d", w, i), 512'(stored),
                     512'(model_state[i][w]));
      end
    end
  endtask

  // Commit a key directly
  task automatic commit_key(int unsigned index, bit [63:0] key, bit key_valid, bit clear_state);
    tb_cycle c;

    c = idle_cycle();
    c.commit = make_commit(index, key, key_valid, clear_state);
    schedule.push_back(c);
  endtask

  // Write one rule word into the shadow bus
  function automatic void push_rule(bit copy, int unsigned type_index, int unsigned word,
                                    bit [2:0] op, bit [3:0] desc);
    tb_cycle c;

    c = idle_cycle();
    c.shadow.valid = 1'b1;
    c.shadow.copy = copy;
    c.shadow.address = ImageAddrWidth'(ImageTypeBase + type_index * ImageTypeStride +
                                       ImageTypeUpdateBase + word);
    c.shadow.data = {$urandom} & ~32'h0007_000F | {13'd0, op, 12'd0, desc};
    schedule.push_back(c);
  endfunction

  // Apply reset, in mid-traffic if the schedule is running
  task automatic apply_reset();
    #1;
    rst_n = 1'b0;
    cam_slot_in = '0;
    key_in = '0;
    frame_status = '0;
    commit = '0;
    commit_copies = '0;
    act_write = '0;
    cam_query = '0;
    act_query = '0;
    shadow_write = '0;
    readback_request = '0;
    repeat (3) @(posedge clk);
    for (int i = 0; i < Entries; i++) begin
      cam_valid[i] = 1'b0;
      for (int w = 0; w < Words; w++) model_state[i][w] = '0;
    end
    open_message = null;
    closing_message = null;
    slot_at_e3 = null;
    slot_at_e4 = null;
    previous_slot = null;
    cam_answer_due = '{default: 1'b0};
    act_answer_due = '0;
    readback_due = 1'b0;
    reset_frames();
    #2;
    rst_n = 1'b1;
    #2;
    check_outputs();
  endtask

  // Forget every frame, as the reset does
  function automatic void reset_frames();
    tag_status = '{default: FrameOpen};
    tag_finish_edge = '{default: 0};
    pending.delete();
    retiring.delete();
    frame_open = 1'b0;
    last_finish_index = -1;
    frame_start_index = 0;
    frame_last_slot = 0;
  endfunction

  // Bring up the tables
  task automatic load_tables();
    for (int i = 0; i < int'(KeyPool); i++) begin
      bit [63:0] key;

      key = random64();
      key = key >> (8 * $urandom_range(7));
      key_pool[i] = key;
    end
    hot_entry = '{3, 4, 7, 9, 100, 128, 200, 255};
    for (int i = 0; i < Entries; i++) begin
      tb_cycle c;

      c = idle_cycle();
      c.act_write.valid = 1'b1;
      c.act_write.index = InstIndexWidth'(i);
      c.act_write.buy = 22'($urandom);
      c.act_write.sell = 22'($urandom);
      schedule.push_back(c);
    end
    for (int i = 0; i < int'(HotEntries); i++) begin
      commit_key(hot_entry[i], key_pool[i], 1'b1, 1'b0);
    end
    for (int copy = 0; copy < 2; copy++) begin
      for (int t = 0; t < int'(Types); t++) begin
        for (int w = 0; w < int'(Words); w++) begin
          push_rule(1'(copy), t, w, 3'($urandom), 4'($urandom));
        end
      end
    end
    run_schedule();
  endtask

  // Read back every entry and rule word
  task automatic read_tables();
    for (int i = 0; i < Entries; i++) begin
      tb_cycle c;

      c = idle_cycle();
      c.cam_query.valid = 1'b1;
      c.cam_query.index = InstIndexWidth'(i);
      c.act_query.valid = 1'b1;
      c.act_query.index = InstIndexWidth'(i);
      schedule.push_back(c);
    end
    for (int copy = 0; copy < 2; copy++) begin
      for (int a = 0; a < 'h280; a += 4) begin
        tb_cycle c;

        c = idle_cycle();
        c.readback.valid = 1'b1;
        c.readback.copy = 1'(copy);
        c.readback.address = ImageAddrWidth'(a);
        schedule.push_back(c);
      end
    end
    run_schedule();
  endtask

  // Rules of type 0 in copy 0 exercise one op per word
  task automatic load_op_rules();
    for (int w = 0; w < int'(Words); w++) begin
      push_rule(1'b0, 0, w, 3'(w), 4'(w));
    end
    run_schedule();
  endtask

  // Back-to-back updates of one instrument at spacing 0 to 6
  task automatic test_spacing();
    $display("[tb_state] spacing: back-to-back updates of one instrument");
    for (int round = 0; round < 4; round++) begin
      for (int spacing = 0; spacing <= 6; spacing++) begin
        for (int variant = 0; variant < 3; variant++) begin
          bit [63:0] key;
          tb_message first_message;
          tb_message second_message;
          int unsigned type_index;

          key = key_pool[$urandom_range(3)];
          type_index = (round == 0) ? 0 : $urandom_range(Types - 1);
          first_message = new_message(1'b0, type_index);
          if (variant == 2) begin
            void'(push_message(first_message, 3, 1, key));
          end else begin
            void'(push_message(first_message, 1, 0, key));
          end
          second_message = new_message(1'b0, type_index);
          if (variant == 0) begin
            push_idle(spacing);
            void'(push_message(second_message, 1 + $urandom_range(2), 0, key));
          end else begin
            void'(push_message(second_message, spacing + 1 + $urandom_range(1), spacing, key));
          end
          push_idle($urandom_range(2));
        end
      end
      run_schedule();
    end

    // A chain of single-slot messages on one instrument
    for (int k = 0; k < 12; k++) begin
      void'(push_message(new_message(1'b0, 0), 1, 0, key_pool[0]));
    end
    run_schedule();
  endtask

  // Commits during a message and around its end
  task automatic test_stale();
    $display("[tb_state] stale: commits during a message and around its end");
    for (int commits = 1; commits <= 2; commits++) begin
      for (int clear = 0; clear < 2; clear++) begin
        for (int rekey = 0; rekey < 2; rekey++) begin
          int start;
          bit [63:0] key;
          bit [63:0] next_key;
          int unsigned index;

          index = hot_entry[1];
          key = cam_key[index];
          next_key = (rekey != 0) ? key_pool[8+$urandom_range(3)] : key;
          start = push_message(new_message(1'b0, 0), 5, 0, key);
          place_commit(start + 2, make_commit(index, next_key, 1'b1, 1'(clear)));
          if (commits == 2) begin
            place_commit(start + 3, make_commit(index, next_key, 1'b1, 1'b0));
          end
          void'(push_message(new_message(1'b0, 0), 2, 0, next_key));
          void'(push_message(new_message(1'b0, 0), 1, 0, next_key));
          run_schedule();
          commit_key(index, key_pool[1], 1'b1, 1'b0);
          run_schedule();
        end
      end
    end

    // Commit at every offset from the match to past the end, next reader at spacing 0 to 3
    for (int offset = -2; offset <= 6; offset++) begin
      for (int spacing = 0; spacing <= 3; spacing++) begin
        for (int clear = 0; clear < 2; clear++) begin
          int start;
          int unsigned index;
          bit [63:0] key;

          index = hot_entry[2];
          key   = cam_key[index];
          push_idle(3);
          start = push_message(new_message(1'b0, 0), 2, 0, key);
          push_idle(spacing);
          void'(push_message(new_message(1'b0, 0), 1, 0, key));
          void'(push_message(new_message(1'b0, 0), 1, 0, key));
          place_commit(start + 1 + offset, make_commit(index, key, 1'b1, 1'(clear)));
          run_schedule();
        end
      end
    end
  endtask

  // INST_ACT rewritten while a message holds its thresholds
  task automatic test_act_hold();
    $display("[tb_state] act: thresholds held from the match");
    for (int k = 0; k < 8; k++) begin
      int start;
      int unsigned index;

      index = hot_entry[3];
      start = push_message(new_message(1'b1, 1), 4, k % 2, cam_key[index]);
      place_act(start + (k % 2), index);
      place_act(start + 2, index);
      void'(push_message(new_message(1'b1, 1), 1, 0, cam_key[index]));
      run_schedule();
    end
  endtask

  // CAM query of an entry committed a few cycles before or after it
  task automatic test_cam_query();
    $display("[tb_state] query: CAM readback around a commit of the same entry");
    for (int offset = -3; offset <= 3; offset++) begin
      for (int k = 0; k < int'(HotEntries); k++) begin
        int query;
        bit key_valid;
        commit_t change;
        tb_cycle c;

        query = schedule.size() + 3;
        c = at(query);
        c.cam_query = '{valid: 1'b1, index: InstIndexWidth'(hot_entry[k])};
        c = at(query + 1);
        c.cam_query = '{valid: 1'b1, index: InstIndexWidth'(hot_entry[k])};
        key_valid = (k + 3 + offset) % 3 != 0;
        change = make_commit(hot_entry[k], key_pool[$urandom_range(KeyPool-1)], key_valid, 1'b0);
        place_commit(query + offset, change);
        run_schedule();
      end
    end
    for (int k = 0; k < int'(HotEntries); k++) commit_key(hot_entry[k], key_pool[k], 1'b1, 1'b0);
    run_schedule();
  endtask

  // Flip one key or commit copy. The unit's own assertions stop the run on any copy that differs
  // from copy 0, so they are held off here while the checks show the flip in that copy's group.
  task automatic test_copies();
    $display("[tb_state] copies: a flipped copy shows in its own group");
    $assertoff(0, u_instcam);
    for (int g = 0; g < int'(Groups); g++) begin
      int unsigned index;
      int start;
      bit [63:0] key;
      bit [63:0] flip;
      bit [63:0] keys[Groups];
      bit hit;
      int unsigned found;
      tb_cycle c;

      // Commit a fresh key to an entry of this group
      index = g * GroupSize + $urandom_range(GroupSize - 1);
      key   = random64();
      flip  = 64'd1 << $urandom_range(63);
      commit_key(index, key, 1'b1, 1'b0);
      run_schedule();

      // Look it up with this group's key copy flipped
      start = push_message(new_message(1'b0, 0), 1, 0, key);
      c = schedule[start];
      c.key_fault_copy = g;
      c.key_fault_flip = flip;
      keys = '{default: key};
      cam_lookup(keys, hit, found);
      if (!hit || found != index) $fatal(1, "entry %0d does not hold its fresh key", index);
      key_copies(c, keys);
      cam_lookup(keys, hit, found);
      if (hit) $fatal(1, "a flipped key copy still finds entry %0d", index);
      fault_misses++;
      run_schedule();

      // Commit with this group's copy flipped, and read the entry back in the same cycle
      c = idle_cycle();
      c.commit = make_commit(index, key, 1'b1, 1'b0);
      c.commit_fault_copy = g;
      c.commit_fault_flip = flip;
      c.cam_query = '{valid: 1'b1, index: InstIndexWidth'(index)};
      schedule.push_back(c);
      void'(push_message(new_message(1'b0, 0), 1, 0, key));
      void'(push_message(new_message(1'b0, 0), 1, 0, key ^ flip));
      run_schedule();
      if (cam_key[index] != (key ^ flip)) $fatal(1, "entry %0d missed its flipped commit", index);
      fault_writes++;

      // Commit with another group's copy flipped, which leaves this entry alone
      if (Groups == 1) continue;
      c = idle_cycle();
      c.commit = make_commit(index, key, 1'b1, 1'b0);
      c.commit_fault_copy = (g + 1) % int'(Groups);
      c.commit_fault_flip = flip;
      schedule.push_back(c);
      start = schedule.size();
      c = at(start);
      c.cam_query = '{valid: 1'b1, index: InstIndexWidth'(index)};
      void'(push_message(new_message(1'b0, 0), 1, 0, key));
      run_schedule();
    end
    $asserton(0, u_instcam);
    $display("[tb_state] flipped key copies missed %0d times, flipped commit copies wrote %0d",
             fault_misses, fault_writes);
    if (fault_misses != Groups || fault_writes != Groups) $fatal(1, "a copy group was not flipped");
  endtask

  // Find a cycle from index on that carries no frame start or end
  function automatic int free_frame_index(int index);
    while (index < int'(schedule.size()) && (schedule[index].frame.start || schedule[index].frame.finish))
      index++;
    return index;
  endfunction

  // Put a frame start or end on a free cycle from index on; returns the cycle used
  function automatic int place_frame(int index, bit start, bit [3:0] tag, bit fcs_error);
    tb_cycle c;

    index = free_frame_index(index);
    c = at(index);
    c.frame.start = start;
    c.frame.finish = !start;
    c.frame.tag = tag;
    c.frame.fcs_error = !start && fcs_error;
    return index;
  endfunction

  // Two frames of eight single-slot messages wait together while the first frame's end comes late,
  // up to the edge at which a third frame's first update enters the full buffer as the first
  // entry leaves
  task automatic test_full();
    $display("[tb_state] full: sixteen waiting updates");
    for (int late = 0; late < 8; late++) begin
      for (int variant = 0; variant < 5; variant++) begin
        int a;
        int x;
        int b_end;
        bit [3:0] tag_a;
        bit [3:0] tag_b;
        bit [3:0] tag_c;
        bit third;

        run_schedule();
        drain();
        third = variant != 4;
        tag_a = next_tag;
        tag_b = next_tag + 1;
        tag_c = next_tag + 2;
        next_tag += 3;

        // Frame A, then frame B before A has ended
        a = schedule.size();
        void'(place_frame(a, 1'b1, tag_a, 1'b0));
        void'(place_frame(a + int'(FrameMessages), 1'b1, tag_b, 1'b0));
        for (int k = 0; k < int'(2 * FrameMessages); k++) begin
          tb_message m;
          tb_cycle c;

          m = new_message(1'($urandom), $urandom_range(Types - 1));
          m.tag = k < int'(FrameMessages) ? tag_a : tag_b;
          c = at(a + k);
          c.slot = new_slot(m, 1'b1, 1'b1);
          put_key(c.slot, key_pool[(k + variant) % 3 == 0 ? 2 : k % 2]);
        end

        // Frame C starts before B ends, so that its first update can enter the full buffer at the
        // edge after A's first entry leaves
        if (third) begin
          tb_message m;
          tb_cycle c;

          m = new_message(1'b0, 0);
          m.tag = tag_c;
          void'(place_frame(a + int'(2 * FrameMessages) - 1, 1'b1, tag_c, 1'b0));
          c = at(a + int'(2 * FrameMessages));
          c.slot = new_slot(m, 1'b1, 1'b1);
          put_key(c.slot, key_pool[0]);
        end
        x = place_frame(a + int'(FrameMessages) + 2 + late, 1'b0, tag_a, variant == 1);
        if (variant == 2) place_commit(x - 1, make_commit(hot_entry[1], key_pool[1], 1'b1, 1'b0));
        if (variant == 3) place_commit(x + 1, make_commit(hot_entry[0], key_pool[0], 1'b1, 1'b1));
        b_end = x + 1 > a + int'(2 * FrameMessages) - 2 ? x + 1 : a + int'(2 * FrameMessages) - 2;
        b_end = place_frame(b_end + $urandom_range(2), 1'b0, tag_b, variant == 2);
        last_finish_index = b_end;
        if (third) begin
          last_finish_index = place_frame(b_end > a + int'(2 * FrameMessages) ? b_end + 1 :
                                          a + int'(2 * FrameMessages) + 1, 1'b0, tag_c, 1'b0);
        end

        // Readers of both instruments once the buffer drains
        void'(push_message(new_message(1'b0, 0), 1, 0, key_pool[0]));
        void'(push_message(new_message(1'b0, 0), 1, 0, key_pool[1]));
        run_schedule();
      end
    end
    check_ram();
    $display("[tb_state] buffer full at %0d edges, push and leave at once when full %0d times", full_edges,
             full_swaps);
    if (full_edges == 0 || full_swaps == 0) $fatal(1, "the full buffer was not reached");
  endtask

  // Random traffic with commits, threshold writes and register reads
  task automatic test_random(int unsigned cycles, bit with_reset);
    int unsigned emitted;

    if (with_reset) $display("[tb_state] random: %0d cycles with resets", cycles);
    else $display("[tb_state] random: %0d cycles", cycles);
    emitted = 0;
    while (emitted < cycles) begin
      int unsigned slots;
      int key_slot;
      int start;
      bit [63:0] key;

      if ($urandom_range(3) == 0) push_idle($urandom_range(6));
      slots = 1 + $urandom_range(3);
      key_slot = ($urandom_range(9) == 0) ? -1 : $urandom_range(slots - 1);
      key = ($urandom_range(19) == 0) ? random64() : key_pool[$urandom_range(5)];
      start = push_message(random_message(), slots, key_slot, key);
      for (int k = start; k < schedule.size(); k++) begin
        tb_cycle c;

        c = schedule[k];
        if ($urandom_range(15) == 0) begin
          int unsigned pick;

          pick = $urandom_range(HotEntries - 1);
          c.commit = make_commit(
              hot_entry[pick],
              key_pool[$urandom_range(
                  KeyPool-1
              )],
              $urandom_range(
                  7
              ) != 0,
              1'($urandom)
          );
        end
        if ($urandom_range(15) == 0) begin
          c.act_write = '{
              valid: 1'b1,
              index: InstIndexWidth'(hot_entry[$urandom_range(HotEntries-1)]),
              buy: 22'($urandom),
              sell: 22'($urandom)
          };
        end
        if ($urandom_range(7) == 0) begin
          c.cam_query.valid = 1'b1;
          c.cam_query.index = $urandom_range(1) == 0 ?
              InstIndexWidth'(hot_entry[$urandom_range(HotEntries-1)]) : InstIndexWidth'($urandom);
        end
        if ($urandom_range(7) == 0) begin
          c.act_query = '{valid: 1'b1, index: InstIndexWidth'($urandom)};
        end
        if ($urandom_range(7) == 0) begin
          c.readback = '{valid: 1'b1, copy: 1'($urandom), address: ImageAddrWidth'($urandom)};
        end
      end
      emitted += schedule.size();
      while (schedule.size() > 0) run_next();
      if (with_reset && $urandom_range(199) == 0) begin
        $display("[tb_state] reset in mid-traffic at edge %0d", edge_count);
        apply_reset();
        for (int i = 0; i < int'(HotEntries); i++) begin
          commit_key(hot_entry[i], key_pool[i], 1'b1, 1'b0);
        end
        while (schedule.size() > 0) run_next();
      end
    end
    run_schedule();
  endtask

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[tb_state] seed %0d", seed);
    rst_n = 1'b0;
    edge_count = 0;
    checks = 0;
    open_message = null;
    closing_message = null;
    slot_at_e3 = null;
    slot_at_e4 = null;
    previous_slot = null;
    act_answer_due = '0;
    cam_answer_due = '{default: 1'b0};
    readback_due = 1'b0;
    cam_slot_in = '0;
    key_in = '0;
    field_lanes = '0;
    next_tag = '0;
    error_percent = 20;
    apply_reset();

    $display("[tb_state] loading tables");
    load_tables();
    read_tables();
    load_op_rules();

    test_spacing();
    test_stale();
    test_act_hold();
    check_ram();
    test_full();
    test_random(20000, 1'b0);
    check_ram();
    error_percent = 50;
    test_random(20000, 1'b1);
    error_percent = 20;
    test_cam_query();
    test_copies();
    check_ram();

    $display("[tb_state] readback after traffic");
    read_tables();

    $display("[tb_state] updates written %0d, discarded %0d", updates_written, updates_discarded);
    $display("[tb_state] updates taken at a good frame end %0d, dropped at an errored end %0d", good_commits,
             errored_discards);
    $display("[tb_state] waiting updates discarded by a commit %0d, forwarded to a read %0d", pending_stales,
             pending_forwards);
    $display("[tb_state] updates formed after their frame ended %0d, retirements %0d", late_ends,
             retirements);
    if (good_commits == 0 || errored_discards == 0 || pending_stales == 0 || pending_forwards == 0 ||
        late_ends == 0)
      $fatal(1, "a frame end case was not covered");
    for (int op = 0; op < 8; op++) begin
      $display("[tb_state] op %0d applied to %0d words", op, op_applied[op]);
      if (op_applied[op] == 0) $fatal(1, "op %0d never applied", op);
    end
    for (int s = 0; s <= 6; s++) begin
      $display("[tb_state] reads %0d edges after a write of the same instrument: %0d", s,
               spacing_hits[s]);
      if (spacing_hits[s] == 0) $fatal(1, "spacing %0d not covered", s);
    end
    for (int k = 0; k < 4; k++) begin
      $display("[tb_state] discards with %0d or more commits, clearing %0d: %0d", 1 + k / 2, k % 2,
               stale_kinds[k]);
      if (stale_kinds[k] == 0) $fatal(1, "stale discard kind %0d not covered", k);
    end
    $display("[tb_state] %0d checks over %0d edges", checks, edge_count);
    $display("PASS");
    $finish;
  end

endmodule
