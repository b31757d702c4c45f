// Front-end unit testbench

module tb_msgsplit_extract;
  import kw_pkg::*;

  // The reference model computes in int and narrows only where it builds expected structs.
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */
  // Stimulus is driven at the falling edge with blocking assignments, away from the sampling edge.
  /* verilator lint_off BLKSEQ */
  // Counters and clock start from their declaration values.
  /* verilator lint_off PROCASSINIT */
  // Model arguments are int and only their low bits select table entries.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam kw_cfg_t CFG = KW_CFG;
  `include "kw_types.svh"

  localparam int unsigned Copies = 2;
  localparam int unsigned MaxMessages = CFG.messages;
  localparam int unsigned Lanes = CFG.field_lanes;

  // Clock and reset
  logic clk = 1'b0;
  // The units' assertions also sample the reset, through disable iff.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  logic checking = 1'b0;
  int   edge_count = 0;

  always #1 clk = ~clk;

  always @(posedge clk) edge_count++;

  // Stimulus
  logic                              s_axis_tvalid = 1'b0;
  logic                              s_axis_tready;
  logic         [     DataWidth-1:0] s_axis_tdata = '0;
  logic         [     BeatBytes-1:0] s_axis_tkeep = '0;
  logic                              s_axis_tlast = 1'b0;
  logic         [TimestampWidth-1:0] s_axis_tuser = '0;
  gcfg_t                             global_config = '0;
  ctxs_t                             context_state = '0;
  shw_t                              shadow_write = '0;
  rbq_t                              readback_request = '0;

  // Units under test
  gcfg_t                             frame_config;
  beat_t                             payload_beat;
  beat_end_t                         payload_end;
  frame_t                            frame_status;
  split_t                            message_map;
  acc_t                              accept;
  rbd_t                              readback_extract;
  slot_t                             slot_extract;
  keyq_copies_t                      key_request;
  lsel_bus_t                         lane_select;
  field_bus_t                        field_lanes;
  cnt_ingress_t                      count_ingress;
  cnt_split_t                        count_split;
  cnt_extract_t                      count_extract;

  kw_ingress #(
      .CFG          (CFG),
      .gcfg_t       (gcfg_t),
      .beat_t       (beat_t),
      .beat_end_t   (beat_end_t),
      .frame_t      (frame_t),
      .cnt_ingress_t(cnt_ingress_t)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .gcfg_i       (global_config),
      .gcfg_o       (frame_config),
      .beat_o       (payload_beat),
      .beat_end_o   (payload_end),
      .frame_o      (frame_status),
      .count_o      (count_ingress)
  );

  kw_msgsplit #(
      .CFG        (CFG),
      .gcfg_t     (gcfg_t),
      .beat_t     (beat_t),
      .beat_end_t (beat_end_t),
      .split_t    (split_t),
      .ctxs_t     (ctxs_t),
      .acc_t      (acc_t),
      .cnt_split_t(cnt_split_t)
  ) u_msgsplit (
      .clk       (clk),
      .rst_n     (rst_n),
      .gcfg_i    (frame_config),
      .beat_i    (payload_beat),
      .beat_end_i(payload_end),
      .ctx_i     (context_state),
      .split_o   (message_map),
      .accept_o  (accept),
      .count_o   (count_split)
  );

  kw_extract #(
      .CFG          (CFG),
      .gcfg_t       (gcfg_t),
      .split_t      (split_t),
      .ctxs_t       (ctxs_t),
      .slot_t       (slot_t),
      .keyq_t       (keyq_t),
      .keyq_copies_t(keyq_copies_t),
      .lsel_bus_t   (lsel_bus_t),
      .field_bus_t  (field_bus_t),
      .shw_t        (shw_t),
      .rbq_t        (rbq_t),
      .rbd_t        (rbd_t),
      .cnt_extract_t(cnt_extract_t)
  ) u_extract (
      .clk       (clk),
      .rst_n     (rst_n),
      .gcfg_i    (frame_config),
      .split_i   (message_map),
      .ctx_i     (context_state),
      .shadow_i  (shadow_write),
      .readback_i(readback_request),
      .readback_o(readback_extract),
      .slot_o    (slot_extract),
      .key_o     (key_request),
      .select_o  (lane_select),
      .field_o   (field_lanes),
      .count_o   (count_extract)
  );

  // Model configuration, as written through the shadow bus
  int         type_enable            [Copies] [CFG.types];
  int         type_code              [Copies] [CFG.types];
  int         type_key               [Copies] [CFG.types];
  int         type_trigger           [Copies] [CFG.types];
  int         desc_enable            [Copies] [CFG.types] [CFG.descriptors];
  int         desc_signed            [Copies] [CFG.types] [CFG.descriptors];
  int         desc_big               [Copies] [CFG.types] [CFG.descriptors];
  int         desc_length            [Copies] [CFG.types] [CFG.descriptors];
  int         desc_offset            [Copies] [CFG.types] [CFG.descriptors];

  int         hdr_len;
  int         len_offset;
  int         len_wide;
  int         len_big;
  int         len_adjust;
  int         type_offset;

  // Model state carried across frames
  int         model_sequence = 0;
  int         model_last_context = 0;
  int         model_seen = 0;
  int         model_tag = 0;

  // Context schedule: value set at the falling edge after edge n
  int         ctx_change_edge        [     $];
  int         ctx_change_value       [     $];

  // Expected outputs keyed by the transfer edge of the beat
  slot_t      exp_slot               [int];
  keyq_t      exp_key                [int];
  lsel_bus_t  exp_select             [int];
  field_bus_t exp_field              [int];

  typedef struct {
    int edge_number;
    int sequence_number;
    int context_id;
    int swap;
  } accept_exp_t;

  accept_exp_t exp_accept[$];

  // Expected and observed totals
  int exp_frames = 0, exp_discarded = 0, exp_filtered = 0, exp_truncated = 0, exp_fcs = 0;
  int exp_accepted = 0, exp_rejected = 0, exp_overflow = 0;
  int got_frames = 0, got_discarded = 0, got_filtered = 0, got_truncated = 0, got_fcs = 0;
  int got_accepted = 0, got_rejected = 0, got_overflow = 0;
  int got_starts = 0, got_finishes = 0, got_fcs_status = 0;
  logic [TimestampWidth-1:0] exp_timestamp[$];
  int total_frames = 0, total_accepted = 0;
  int errors = 0;
  int checked_slots = 0, checked_fields = 0, checked_keys = 0;

  // Coverage of the required cases
  int cover_alignment[BeatBytes];
  int cover_deferred = 0, cover_spanning = 0, cover_overflow_slots = 0, cover_shared = 0;
  int cover_ninth = 0, cover_remnant = 0, cover_truncated = 0, cover_cut_after_trigger = 0;
  int cover_no_trigger = 0, cover_unknown = 0, cover_no_model = 0, cover_swap = 0;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR at edge %0d: %s", edge_count, message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // Pick a random value in a range
  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(high - low, 0));
  endfunction

  // Context in force for an acceptance at edge k
  function automatic int ctx_at(input int k);
    int value = 0;
    foreach (ctx_change_edge[i]) begin
      if (ctx_change_edge[i] <= k) value = ctx_change_value[i];
    end
    return value;
  endfunction

  // Frame parse model
  typedef struct {
    int datagram;
    int processed;
    int truncated;
    int payload_start;
    int declared;
    int present;
  } parse_t;

  function automatic int get16(ref byte unsigned f[$], input int at);
    return (int'(f[at]) << 8) | int'(f[at+1]);
  endfunction

  function automatic parse_t parse_frame(ref byte unsigned f[$]);
    parse_t p = '{default: 0};
    int n = f.size();
    int h, ihl, u, sum, udp_length, port, address, ether_type;
    if ((n + 15) / 16 <= 1 || n < 14) return p;
    ether_type = get16(f, 12);
    h = 14;
    if (ether_type == 'h8100) begin
      if (n < 18) return p;
      ether_type = get16(f, 16);
      h = 18;
    end
    if (ether_type != 'h0800 || n <= h) return p;
    if (f[h] >> 4 != 4 || (f[h] & 15) < 5) return p;
    ihl = f[h] & 15;
    u   = h + 4 * ihl;
    if (n < u + 8) return p;
    sum = 0;
    for (int i = 0; i < 2 * ihl; i++) sum += get16(f, h + 2 * i);
    while (sum > 'hFFFF) sum = (sum & 'hFFFF) + (sum >> 16);
    if (sum != 'hFFFF) return p;
    if ((get16(f, h + 6) & 'h3FFF) != 0) return p;
    if (f[h+9] != 17) return p;
    udp_length = get16(f, u + 4);
    if (udp_length < 8) return p;
    p.datagram = 1;
    port = get16(f, u + 2);
    address = (get16(f, h + 16) << 16) | get16(f, h + 18);
    for (int k = 0; k < CFG.filters; k++) begin
      filter_t entry = global_config.filter[k];
      if (entry.enable && (!entry.port_enable || entry.port == 16'(port)) &&
          (!entry.group_enable || entry.group == 32'(address))) begin
        p.processed = 1;
      end
    end
    p.payload_start = u + 8;
    p.declared = udp_length - 8;
    p.present = (n - p.payload_start) < p.declared ? n - p.payload_start : p.declared;
    p.truncated = n < u + udp_length;
    return p;
  endfunction

  // Field value of a descriptor, sign- or zero-extended to 65 bits
  function automatic logic [FieldWidth-1:0] field_value(
      ref byte unsigned f[$], input int at, input int length, input int big, input int sign);
    logic [FieldWidth-1:0] value = '0;
    for (int i = 0; i < length; i++) begin
      value[8*i+:8] = big ? f[at+length-1-i] : f[at+i];
    end
    if (sign && value[8*length-1]) begin
      for (int b = 8 * length; b < FieldWidth; b++) value[b] = 1'b1;
    end
    return value;
  endfunction

  typedef struct {
    int slot_beat;
    int half;
    int finish;
    int desc;
  } lane_entry_t;

  // Expected outputs of one frame, with each beat's transfer edge
  function automatic void model_frame(ref byte unsigned f[$], ref int beat_edge[$]);
    parse_t p;
    int beats = beat_edge.size();
    int n = f.size();
    int message_start[$], message_length[$];
    int cursor, field, m, accepted;
    int owner[];
    int tag = model_tag;

    model_tag = (model_tag + 1) % 16;
    p = parse_frame(f);
    exp_frames++;
    if (!p.datagram) exp_discarded++;
    else if (!p.processed) exp_filtered++;
    else if (p.truncated) exp_truncated++;
    if (p.truncated && p.processed) cover_truncated++;

    // Default: no slot in any beat
    for (int b = 0; b < beats; b++) begin
      exp_slot[beat_edge[b]] = '0;
      exp_key[beat_edge[b]] = '0;
      exp_select[beat_edge[b]] = '0;
      exp_field[beat_edge[b]] = '0;
    end
    owner = new[beats];
    foreach (owner[b]) owner[b] = -1;
    if (!p.processed) return;

    // Delineation
    cursor   = hdr_len;
    accepted = 0;
    forever begin
      if (cursor >= p.declared || cursor >= p.present) break;
      if (accepted == MaxMessages) begin
        exp_rejected++;
        cover_ninth++;
        break;
      end
      if (cursor + 16 > p.present) begin
        exp_rejected++;
        cover_remnant++;
        break;
      end
      begin
        int at = p.payload_start + cursor + len_offset;
        int low = f[at];
        int high = (len_offset == 15) ? 0 : f[at+1];
        field = !len_wide ? low : len_big ? (low << 8) | high : (high << 8) | low;
      end
      m = field + len_adjust;
      if (m < 16) begin
        exp_rejected++;
        break;
      end
      message_start.push_back(cursor);
      message_length.push_back(m);
      accepted++;
      cursor += m;
    end

    // Messages
    foreach (message_start[i]) begin
      int s = p.payload_start + message_start[i];
      int e = p.payload_start + ((message_start[i] + message_length[i] < p.present) ?
          message_start[i] + message_length[i] : p.present);
      int first_beat = (s + 15) / 16;
      int last_beat = (e - 1) / 16;
      int accept_edge = beat_edge[first_beat];
      int ctx_value = ctx_at(accept_edge);
      int active = (ctx_value >> 1) & 1;
      int model_valid = ctx_value & 1;
      int swap = model_valid && (!model_seen || active != model_last_context);
      int sequence_number = model_sequence;
      int t = -1;
      int known;
      int outcome_beat, trigger;
      lane_entry_t entries[$];
      accept_exp_t a;

      exp_accepted++;
      cover_alignment[s%16]++;
      if (s % 16 != 0) cover_deferred++;
      if (i > 0 && (s % 16) != 0) cover_shared++;
      if (swap) cover_swap++;
      if (!model_valid) cover_no_model++;
      a.edge_number = accept_edge + 1;
      a.sequence_number = sequence_number;
      a.context_id = active;
      a.swap = swap;
      exp_accept.push_back(a);
      model_sequence = (model_sequence + 1) % (1 << SequenceWidth);
      model_last_context = active;
      if (model_valid) model_seen = 1;

      // Type lookup in the message's context
      if (model_valid) begin
        for (int k = CFG.types - 1; k >= 0; k--) begin
          if (type_enable[active][k] && type_code[active][k] == f[s+type_offset]) t = k;
        end
        if (t < 0) cover_unknown++;
      end
      known = model_valid && t >= 0;

      // Outcome
      outcome_beat = last_beat;
      trigger = 0;
      if (known) begin
        int d = type_trigger[active][t];
        int finish = desc_offset[active][t][d] + desc_length[active][t][d] - 1;
        if (desc_enable[active][t][d] && s + finish < e) begin
          outcome_beat = (s + finish) / 16 > first_beat ? (s + finish) / 16 : first_beat;
          trigger = 1;
        end else begin
          cover_no_trigger++;
        end
      end
      if (trigger && outcome_beat == last_beat && e < p.payload_start + p.present &&
          (e % 16) != 0 && i + 1 == message_start.size()) begin
        cover_cut_after_trigger++;
      end

      // Slots
      for (int b = first_beat; b <= last_beat; b++) begin
        slot_t slot = '0;
        if (owner[b] >= 0) fail($sformatf("model: beat %0d has two messages", b));
        owner[b] = i;
        slot.valid = 1'b1;
        slot.first = b == first_beat;
        slot.last = b == last_beat;
        slot.outcome = b == outcome_beat;
        slot.trigger = b == outcome_beat && trigger;
        slot.message_sequence = SequenceWidth'(sequence_number);
        slot.context_id = 1'(active);
        slot.parity = 1'(sequence_number);
        slot.tag = TagWidth'(tag);
        slot.swap = 1'(swap);
        slot.no_model = !model_valid;
        slot.unknown_type = model_valid && t < 0;
        slot.type_index = known ? TypeIndexWidth'(t) : '0;
        exp_slot[beat_edge[b]] = slot;
      end

      if (!known) continue;

      // Key
      begin
        int d = type_key[active][t];
        int finish = desc_offset[active][t][d] + desc_length[active][t][d] - 1;
        if (desc_enable[active][t][d] && s + finish < e) begin
          int b = (s + finish) / 16 > first_beat ? (s + finish) / 16 : first_beat;
          keyq_t key = '0;
          logic [FieldWidth-1:0] value;
          value = field_value(f, s + desc_offset[active][t][d], desc_length[active][t][d],
                              desc_big[active][t][d], 0);
          key.valid = 1'b1;
          key.key = value[KeyWidth-1:0];
          exp_key[beat_edge[b]] = key;
        end
      end

      // Fields that are present, in their slot and half
      for (int d = 0; d < CFG.descriptors; d++) begin
        int finish = desc_offset[active][t][d] + desc_length[active][t][d] - 1;
        lane_entry_t entry;
        if (!desc_enable[active][t][d] || s + finish >= e) continue;
        entry.finish = finish;
        entry.desc = d;
        entry.half = (s + finish) / 16 < first_beat ? 0 : 1;
        entry.slot_beat = entry.half == 0 ? first_beat : (s + finish) / 16;
        if ((s + desc_offset[active][t][d]) / 16 != (s + finish) / 16) cover_spanning++;
        entries.push_back(entry);
      end
      entries.sort() with (item.finish * 64 + item.desc);
      for (int b = first_beat; b <= last_beat; b++) begin
        lsel_bus_t select = '0;
        field_bus_t fields = '0;
        int trigger_finish = desc_offset[active][t][type_trigger[active][t]] +
            desc_length[active][t][type_trigger[active][t]] - 1;
        int key_finish = desc_offset[active][t][type_key[active][t]] +
            desc_length[active][t][type_key[active][t]] - 1;
        int spilled = 0;
        for (int half = 0; half < 2; half++) begin
          int used = 0;
          foreach (entries[j]) begin
            if (entries[j].slot_beat != b || entries[j].half != half) continue;
            if (used == Lanes) begin
              exp_overflow++;
              spilled = 1;
              continue;
            end
            begin
              int lane = half * Lanes + used;
              int d = entries[j].desc;
              select[lane].valid = 1'b1;
              select[lane].desc = DescIndexWidth'(d);
              select[lane].feeds = entries[j].finish <= trigger_finish;
              select[lane].after_key = entries[j].finish >= key_finish;
              fields[lane].select = select[lane];
              fields[lane].value = field_value(
                  f,
                  s + desc_offset[active][t][d],
                  desc_length[active][t][d],
                  desc_big[active][t][d],
                  desc_signed[active][t][d]
              );
            end
            used++;
          end
        end
        if (spilled) cover_overflow_slots++;
        exp_select[beat_edge[b]] = select;
        exp_field[beat_edge[b]]  = fields;
      end
    end
  endfunction

  // Checks, sampled at the falling edge after each rising edge
  always @(negedge clk) begin
    if (checking) begin
      slot_t      slot_expected;
      keyq_t      key_expected;
      lsel_bus_t  select_expected;
      field_bus_t field_expected;
      int         e2;
      int         e3;

      e2 = edge_count - 2;
      e3 = edge_count - 3;

      slot_expected = exp_slot.exists(e2) ? exp_slot[e2] : '0;
      key_expected = exp_key.exists(e2) ? exp_key[e2] : '0;
      select_expected = exp_select.exists(e2) ? exp_select[e2] : '0;
      field_expected = exp_field.exists(e3) ? exp_field[e3] : '0;

      if (slot_extract !== slot_expected) begin
        fail($sformatf(
             "slot of beat at edge %0d\n  got %p\n  exp %p", e2, slot_extract, slot_expected));
      end
      for (int g = 0; g < InstrumentCopies; g++) begin
        if (key_request[g] !== key_expected) begin
          fail(
              $sformatf(
              "key copy %0d of beat at edge %0d: got %p exp %p", g, e2, key_request[g], key_expected
              ));
        end
      end
      if (lane_select !== select_expected) begin
        fail($sformatf(
             "selects of beat at edge %0d\n  got %p\n  exp %p", e2, lane_select, select_expected));
      end
      if (field_lanes !== field_expected) begin
        fail($sformatf(
             "fields of beat at edge %0d\n  got %p\n  exp %p", e3, field_lanes, field_expected));
      end
      if (slot_expected.valid) checked_slots++;
      if (key_expected.valid) checked_keys++;
      for (int lane = 0; lane < 2 * Lanes; lane++) begin
        if (field_expected[lane].select.valid) checked_fields++;
      end
      if (exp_slot.exists(e3)) begin
        exp_slot.delete(e3);
        exp_key.delete(e3);
        exp_select.delete(e3);
      end
      if (exp_field.exists(e3 - 1)) exp_field.delete(e3 - 1);

      // Acceptance reports in order
      if (accept.accept) begin
        if (exp_accept.size() == 0) begin
          fail("unexpected acceptance");
        end else begin
          accept_exp_t a;
          a = exp_accept.pop_front();
          if (a.edge_number != edge_count || accept.context_id != 1'(a.context_id) ||
              accept.swap != 1'(a.swap) ||
              accept.next_sequence != SequenceWidth'(a.sequence_number + 1)) begin
            fail($sformatf(
                 "acceptance: got %p, exp edge %0d seq %0d ctx %0d swap %0d",
                 accept,
                 a.edge_number,
                 a.sequence_number,
                 a.context_id,
                 a.swap
                 ));
          end
        end
      end

      // Counters
      got_frames += int'(count_ingress.frame);
      got_discarded += int'(count_ingress.discarded);
      got_filtered += int'(count_ingress.filtered);
      got_truncated += int'(count_ingress.truncated);
      got_fcs += int'(count_ingress.fcs_error);
      got_accepted += int'(count_split.accepted);
      got_rejected += int'(count_split.rejected);
      got_overflow += int'(count_extract.field_overflow);
      if (frame_status.start) begin
        if (frame_status.tag != TagWidth'(got_starts) ||
            frame_status.timestamp != exp_timestamp[got_starts]) begin
          fail($sformatf(
               "frame %0d start: tag %0d timestamp %h",
               got_starts,
               frame_status.tag,
               frame_status.timestamp
               ));
        end
      end
      got_starts += int'(frame_status.start);
      got_finishes += int'(frame_status.finish);
      if (frame_status.finish && frame_status.fcs_error) got_fcs_status++;
    end
  end

  // Drive one cycle of the shadow bus
  task automatic shadow(input int copy, input int address, input logic [31:0] data);
    @(negedge clk);
    shadow_write.valid = 1'b1;
    shadow_write.copy = 1'(copy);
    shadow_write.address = ImageAddrWidth'(address);
    shadow_write.data = data;
    @(negedge clk);
    shadow_write = '0;
  endtask

  function automatic logic [31:0] cfg_word(input int c, input int t);
    return {
      1'(type_enable[c][t]), 15'h0, 4'(type_trigger[c][t]), 4'(type_key[c][t]), 8'(type_code[c][t])
    };
  endfunction

  function automatic logic [31:0] desc_word(input int c, input int t, input int d);
    return {
      1'(desc_enable[c][t][d]),
      1'(desc_signed[c][t][d]),
      1'(desc_big[c][t][d]),
      2'b00,
      3'(desc_length[c][t][d] - 1),
      16'h0,
      8'(desc_offset[c][t][d])
    };
  endfunction

  // Random type table that passes the ARM checks
  task automatic make_table(input int copy, input int enabled_types, input int dense,
                            input int far_offsets);
    for (int t = 0; t < CFG.types; t++) begin
      int trigger_finish;
      type_enable[copy][t] = t < enabled_types;
      type_code[copy][t]   = (t * 37 + copy * 11 + 5) % 256;
      if (t == enabled_types - 1 && t > 0) type_code[copy][t] = type_code[copy][0];
      type_key[copy][t] = pick(0, CFG.descriptors - 1);
      do
      type_trigger[copy][t] = pick(0, CFG.descriptors - 1);
      while (type_trigger[copy][t] == type_key[copy][t]);
      for (int d = 0; d < CFG.descriptors; d++) begin
        int length = pick(1, 8);
        int finish;
        if (dense) length = pick(1, 2);
        finish = far_offsets && pick(0, 7) == 0 ? pick(16, 255) :
            dense ? pick(16, 31) : pick(0, 47);
        if (finish < type_offset) finish = type_offset + pick(0, 3);
        if (finish < length - 1) finish = length - 1;
        if (finish > 255 + length - 1) finish = 255 + length - 1;
        desc_enable[copy][t][d] = pick(0, 5) != 0;
        desc_signed[copy][t][d] = pick(0, 1);
        desc_big[copy][t][d] = pick(0, 1);
        desc_length[copy][t][d] = length;
        desc_offset[copy][t][d] = finish - length + 1;
      end
      // Trigger ends at 15 or later and the key ends no later than the trigger
      desc_enable[copy][t][type_trigger[copy][t]] = 1;
      desc_enable[copy][t][type_key[copy][t]] = 1;
      trigger_finish = pick(15, dense ? 31 : 40);
      desc_offset[copy][t][type_trigger[copy][t]] =
          trigger_finish - desc_length[copy][t][type_trigger[copy][t]] + 1;
      if (desc_offset[copy][t][type_key[copy][t]] + desc_length[copy][t][type_key[copy][t]] - 1 >
          trigger_finish) begin
        desc_offset[copy][t][type_key[copy][t]] =
            trigger_finish - desc_length[copy][t][type_key[copy][t]] + 1;
        if (desc_offset[copy][t][type_key[copy][t]] < 0)
          desc_offset[copy][t][type_key[copy][t]] = 0;
        if (desc_offset[copy][t][type_key[copy][t]] + desc_length[copy][t][type_key[copy][t]] - 1 <
            type_offset) begin
          desc_length[copy][t][type_key[copy][t]] = 1;
          desc_offset[copy][t][type_key[copy][t]] = trigger_finish;
        end
      end
    end
    for (int t = 0; t < CFG.types; t++) begin
      shadow(copy, 32 * t, cfg_word(copy, t));
      for (int d = 0; d < CFG.descriptors; d++) shadow(copy, 32 * t + 1 + d, desc_word(copy, t, d));
    end
  endtask

  // Read back the type words of both copies
  task automatic check_readback();
    for (int c = 0; c < Copies; c++) begin
      for (int a = 0; a < 'h240; a += 4) begin
        logic [127:0] expected = '0;
        @(negedge clk);
        readback_request.valid = 1'b1;
        readback_request.copy = 1'(c);
        readback_request.address = ImageAddrWidth'(a);
        for (int k = 0; k < 4; k++) begin
          int t = (a + k) / 32;
          int w = (a + k) % 32;
          if (a + k < 'h200) begin
            if (w == 0) expected[32*k+:32] = cfg_word(c, t);
            else if (w <= 16) expected[32*k+:32] = desc_word(c, t, w - 1);
          end
        end
        @(negedge clk);
        readback_request = '0;
        if (readback_extract !== expected) begin
          fail($sformatf(
               "readback copy %0d word %0h: got %h exp %h", c, a, readback_extract, expected));
        end
      end
    end
  endtask

  // Framing registers
  task automatic set_framing(input int header, input int offset, input int wide, input int big,
                             input int adjust, input int type_at);
    hdr_len = header;
    len_offset = offset;
    len_wide = wide;
    len_big = big;
    len_adjust = adjust;
    type_offset = type_at;
    global_config.header_length = 8'(header);
    global_config.length_offset = 4'(offset);
    global_config.length_wide = 1'(wide);
    global_config.length_big_endian = 1'(big);
    global_config.length_adjust = 16'(adjust);
    global_config.type_offset = 4'(type_at);
    repeat (3) @(negedge clk);
  endtask

  // Frame construction
  typedef struct {
    int vlan;
    int ihl;
    int bad_checksum;
    int bad_type;
    int second_vlan;
    int fragment;
    int protocol;
    int port;
    int address;
    int declared_extra;
    int cut;
    int pad;
    int fcs;
  } frame_opts_t;

  function automatic frame_opts_t default_opts();
    frame_opts_t o;
    o.vlan = pick(0, 1);
    o.ihl = pick(0, 3) == 0 ? pick(5, 15) : 5;
    o.bad_checksum = 0;
    o.bad_type = 0;
    o.second_vlan = 0;
    o.fragment = 0;
    o.protocol = 17;
    o.port = 'h4D2;
    o.address = 'hE0000101;
    o.declared_extra = 0;
    o.cut = -1;
    o.pad = 0;
    o.fcs = pick(0, 15) == 0;
    return o;
  endfunction

  // Write a message with its length field and type byte
  function automatic void add_message(ref byte unsigned payload[$], input int m, input int code);
    int base = payload.size();
    int field = m - len_adjust;
    for (int i = 0; i < m; i++) payload.push_back(8'($urandom));
    if (code >= 0 && type_offset < m) payload[base+type_offset] = 8'(code);
    if (!len_wide) begin
      payload[base+len_offset] = 8'(field);
    end else if (len_big) begin
      payload[base+len_offset] = 8'(field >> 8);
      if (len_offset < 15) payload[base+len_offset+1] = 8'(field);
    end else begin
      payload[base+len_offset] = 8'(field);
      if (len_offset < 15) payload[base+len_offset+1] = 8'(field >> 8);
    end
  endfunction

  function automatic void build_frame(ref byte unsigned f[$], ref byte unsigned payload[$],
                                      input frame_opts_t o);
    int h, sum, udp_length;
    f.delete();
    for (int i = 0; i < 12; i++) f.push_back(8'($urandom));
    if (o.vlan) begin
      f.push_back(8'h81);
      f.push_back(8'h00);
      f.push_back(8'($urandom));
      f.push_back(8'($urandom));
    end
    if (o.second_vlan) begin
      f.push_back(8'h81);
      f.push_back(8'h00);
    end else if (o.bad_type) begin
      f.push_back(8'h86);
      f.push_back(8'hDD);
    end else begin
      f.push_back(8'h08);
      f.push_back(8'h00);
    end
    h = f.size();
    f.push_back(8'(8'h40 | o.ihl));
    f.push_back(8'h00);
    for (int i = 0; i < 4 * o.ihl - 2; i++) f.push_back(8'($urandom));
    udp_length = 8 + payload.size() + o.declared_extra;
    f[h+2] = 8'((4 * o.ihl + udp_length) >> 8);
    f[h+3] = 8'(4 * o.ihl + udp_length);
    f[h+6] = 8'(o.fragment == 1 ? 8'h20 : o.fragment == 2 ? 8'h00 : (pick(0, 1) ? 8'h40 : 8'h00));
    f[h+7] = 8'(o.fragment == 2 ? 8'h05 : 8'h00);
    f[h+8] = 8'h40;
    f[h+9] = 8'(o.protocol);
    f[h+10] = 8'h00;
    f[h+11] = 8'h00;
    f[h+16] = 8'(o.address >> 24);
    f[h+17] = 8'(o.address >> 16);
    f[h+18] = 8'(o.address >> 8);
    f[h+19] = 8'(o.address);
    sum = 0;
    for (int i = 0; i < 2 * o.ihl; i++) sum += get16(f, h + 2 * i);
    while (sum > 'hFFFF) sum = (sum & 'hFFFF) + (sum >> 16);
    sum = ~sum & 'hFFFF;
    if (o.bad_checksum) sum = sum ^ 'h0100;
    f[h+10] = 8'(sum >> 8);
    f[h+11] = 8'(sum);
    f.push_back(8'($urandom));
    f.push_back(8'($urandom));
    f.push_back(8'(o.port >> 8));
    f.push_back(8'(o.port));
    f.push_back(8'(udp_length >> 8));
    f.push_back(8'(udp_length));
    f.push_back(8'($urandom));
    f.push_back(8'($urandom));
    foreach (payload[i]) f.push_back(payload[i]);
    for (int i = 0; i < o.pad; i++) f.push_back(8'($urandom));
    if (o.cut >= 0 && o.cut < f.size()) begin
      while (f.size() > o.cut) void'(f.pop_back());
    end
  endfunction

  // Plan the beat edges of a frame, model it, then drive it
  int gap_percent = 0;
  int flip_percent = 0;

  task automatic send_frame(ref byte unsigned f[$], input int fcs);
    int beats = (f.size() + 15) / 16;
    int beat_edge[$];
    int gaps[$];
    int next_edge;
    int flip_edge = -1;
    int flip_value = 0;
    int start_edge;

    @(negedge clk);
    next_edge  = edge_count + 1;
    start_edge = next_edge;
    for (int b = 0; b < beats; b++) begin
      int gap = (b > 0 && pick(0, 99) < gap_percent) ? pick(1, 3) : 0;
      gaps.push_back(gap);
      next_edge += gap;
      beat_edge.push_back(next_edge);
      next_edge++;
    end

    // Flip the active context somewhere in the frame
    if (pick(0, 99) < flip_percent) begin
      int current = ctx_at(1 << 30);
      flip_edge  = pick(start_edge - 1, next_edge - 1);
      flip_value = (current ^ 2) | 1;
      ctx_change_edge.push_back(flip_edge);
      ctx_change_value.push_back(flip_value);
    end

    model_frame(f, beat_edge);

    // Drive; the transfer edge is the rising edge after each falling edge
    for (int b = 0; b < beats; b++) begin
      for (int g = 0; g < gaps[b]; g++) begin
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = {4{$urandom}};
        if (edge_count == flip_edge) context_state = ctxs_t'(flip_value);
        @(negedge clk);
      end
      if (edge_count + 1 != beat_edge[b]) $fatal(1, "beat schedule slipped");
      s_axis_tvalid = 1'b1;
      s_axis_tlast  = b == beats - 1;
      s_axis_tkeep  = '0;
      for (int i = 0; i < 16; i++) begin
        s_axis_tdata[8*i+:8] = (16 * b + i < f.size()) ? f[16*b+i] : 8'($urandom);
        s_axis_tkeep[i] = 16 * b + i < f.size();
      end
      s_axis_tuser = b == 0 ? {$urandom, $urandom} : {$urandom, 31'($urandom), 1'(fcs)};
      if (b == beats - 1) s_axis_tuser[0] = 1'(fcs);
      if (b == 0) exp_timestamp.push_back(s_axis_tuser);
      if (edge_count == flip_edge) context_state = ctxs_t'(flip_value);
      @(negedge clk);
    end
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
    if (edge_count == flip_edge) context_state = ctxs_t'(flip_value);
    if (fcs) exp_fcs++;
  endtask

  task automatic idle(input int cycles);
    s_axis_tvalid = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  // Random datagram with a mix of endings
  task automatic random_datagram(input int max_messages, input int min_length, input int max_length,
                                 input int unknown_percent);
    byte unsigned payload[$];
    byte unsigned f[$];
    frame_opts_t o = default_opts();
    int messages = pick(0, max_messages);
    int ending = pick(0, 9);
    for (int i = 0; i < hdr_len; i++) payload.push_back(8'($urandom));
    for (int i = 0; i < messages; i++) begin
      int t = pick(0, CFG.types - 1);
      int code = pick(0, 99) < unknown_percent ? 8'hEE : type_code[0][t%4];
      if (pick(0, 1)) code = type_code[1][t%4];
      add_message(payload, pick(min_length, max_length), code);
    end
    case (ending)
      0: for (int i = pick(1, 15); i > 0; i--) payload.push_back(8'($urandom));
      1: begin
        add_message(payload, pick(4, 15), type_code[0][0]);
        for (int i = pick(16, 30); i > 0; i--) payload.push_back(8'($urandom));
      end
      2: o.cut = pick(40, 42 + payload.size() + 20);
      3: o.declared_extra = pick(1, 40);
      4: o.pad = pick(1, 30);
      5: o.declared_extra = -pick(0, payload.size() > 8 ? 8 : payload.size());
      default: ;
    endcase
    build_frame(f, payload, o);
    send_frame(f, o.fcs);
  endtask

  // Datagram that ends 1 to 15 bytes into a message starting mid-beat in the trigger beat
  task automatic cut_after_trigger(input int into);
    byte unsigned payload[$];
    byte unsigned f[$];
    frame_opts_t o = default_opts();
    int trigger_finish = desc_offset[0][0][type_trigger[0][0]] +
        desc_length[0][0][type_trigger[0][0]] - 1;
    int first_length = trigger_finish + 1 + pick(0, 3);
    for (int i = 0; i < hdr_len; i++) payload.push_back(8'($urandom));
    add_message(payload, first_length, type_code[0][0]);
    add_message(payload, 16, type_code[0][0]);
    o.declared_extra = -(16 - into);
    build_frame(f, payload, o);
    send_frame(f, o.fcs);
  endtask

  // Back-to-back 16-byte messages
  task automatic dense_datagram();
    byte unsigned payload[$];
    byte unsigned f[$];
    frame_opts_t o = default_opts();
    o.fcs = 0;
    for (int i = 0; i < hdr_len; i++) payload.push_back(8'($urandom));
    for (int i = 0; i < MaxMessages; i++) add_message(payload, 16, type_code[0][pick(0, 3)]);
    build_frame(f, payload, o);
    send_frame(f, 0);
  endtask

  // Frames that the parser discards or the filter rejects
  task automatic bad_frame(input int kind);
    byte unsigned payload[$];
    byte unsigned f[$];
    frame_opts_t o = default_opts();
    for (int i = 0; i < hdr_len; i++) payload.push_back(8'($urandom));
    add_message(payload, 24, type_code[0][0]);
    add_message(payload, 24, type_code[0][0]);
    case (kind)
      0: o.bad_checksum = 1;
      1: o.bad_type = 1;
      2: o.second_vlan = 1;
      3: o.fragment = pick(1, 2);
      4: o.protocol = 6;
      5: o.port = 'h1111;
      6: o.address = 'hE0000202;
      7: o.cut = pick(1, 16);
      8: o.cut = pick(17, 48);
      default: o.declared_extra = -(payload.size() + pick(1, 7));
    endcase
    build_frame(f, payload, o);
    send_frame(f, o.fcs);
  endtask

  // Pass datagrams to port 0x4D2 or to group 224.0.1.1
  task automatic set_filters();
    global_config.filter = '0;
    global_config.filter[3].enable = 1'b1;
    global_config.filter[3].port_enable = 1'b1;
    global_config.filter[3].port = 16'h04D2;
    global_config.filter[3].group_enable = 1'b1;
    global_config.filter[3].group = 32'hE0000101;
    global_config.filter[9].enable = 1'b1;
    global_config.filter[9].port_enable = 1'b1;
    global_config.filter[9].port = 16'h2222;
    global_config.filter[12].enable = 1'b1;
    global_config.filter[12].group_enable = 1'b1;
    global_config.filter[12].group = 32'hE0000303;
  endtask

  task automatic set_context(input int value);
    @(negedge clk);
    context_state = ctxs_t'(value);
    ctx_change_edge.push_back(edge_count);
    ctx_change_value.push_back(value);
  endtask

  // Compare the totals, then start them again
  task automatic check_totals();
    if (exp_accept.size() != 0) fail($sformatf("%0d acceptances missing", exp_accept.size()));
    if (got_frames != exp_frames || got_discarded != exp_discarded ||
        got_filtered != exp_filtered || got_truncated != exp_truncated || got_fcs != exp_fcs) begin
      fail($sformatf(
           "ingress counts: got %0d %0d %0d %0d %0d exp %0d %0d %0d %0d %0d",
           got_frames,
           got_discarded,
           got_filtered,
           got_truncated,
           got_fcs,
           exp_frames,
           exp_discarded,
           exp_filtered,
           exp_truncated,
           exp_fcs
           ));
    end
    if (got_starts != exp_frames || got_finishes != exp_frames || got_fcs_status != exp_fcs) begin
      fail($sformatf(
           "frame status: %0d starts, %0d finishes, %0d FCS errors",
           got_starts,
           got_finishes,
           got_fcs_status
           ));
    end
    if (got_accepted != exp_accepted || got_rejected != exp_rejected) begin
      fail($sformatf(
           "split counts: got %0d %0d exp %0d %0d",
           got_accepted,
           got_rejected,
           exp_accepted,
           exp_rejected
           ));
    end
    if (got_overflow != exp_overflow) begin
      fail($sformatf("field overflow: got %0d exp %0d", got_overflow, exp_overflow));
    end
    total_frames += exp_frames;
    total_accepted += exp_accepted;
    exp_frames = 0;
    exp_discarded = 0;
    exp_filtered = 0;
    exp_truncated = 0;
    exp_fcs = 0;
    exp_accepted = 0;
    exp_rejected = 0;
    exp_overflow = 0;
    got_frames = 0;
    got_discarded = 0;
    got_filtered = 0;
    got_truncated = 0;
    got_fcs = 0;
    got_accepted = 0;
    got_rejected = 0;
    got_overflow = 0;
    got_starts = 0;
    got_finishes = 0;
    got_fcs_status = 0;
    exp_timestamp.delete();
  endtask

  // Reset in the middle of a frame, then send a frame in the first cycle with tready high
  task automatic reset_mid_frame(input int beats_before);
    byte unsigned payload[$];
    byte unsigned f[$];
    frame_opts_t o = default_opts();
    for (int i = 0; i < hdr_len; i++) payload.push_back(8'($urandom));
    for (int i = 0; i < 6; i++) add_message(payload, 20, type_code[0][0]);
    build_frame(f, payload, o);
    idle(12);
    check_totals();
    checking = 1'b0;
    for (int b = 0; b < beats_before; b++) begin
      s_axis_tvalid = 1'b1;
      s_axis_tlast  = 1'b0;
      s_axis_tkeep  = '1;
      for (int i = 0; i < 16; i++) s_axis_tdata[8*i+:8] = f[16*b+i];
      @(negedge clk);
    end
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    exp_slot.delete();
    exp_key.delete();
    exp_select.delete();
    exp_field.delete();
    exp_accept.delete();
    model_sequence = 0;
    model_last_context = 0;
    model_seen = 0;
    model_tag = 0;
    ctx_change_edge.delete();
    ctx_change_value.delete();
    repeat (3) @(negedge clk);
    if (s_axis_tready) fail("tready high in reset");
    rst_n = 1'b1;
    checking = 1'b1;
    // A model is valid in context 0, so the first message still counts as a swap.
    set_context(1);
    while (!s_axis_tready) @(negedge clk);
    f.delete();
    payload.delete();
    for (int i = 0; i < hdr_len; i++) payload.push_back(8'($urandom));
    for (int i = 0; i < 5; i++) add_message(payload, pick(16, 30), type_code[0][pick(0, 3)]);
    build_frame(f, payload, o);
    send_frame(f, o.fcs);
    for (int i = 0; i < 5; i++) random_datagram(6, 16, 40, 0);
  endtask

  task automatic report(input string phase);
    $display("[%0d] %s: %0d frames, %0d accepted, %0d slots, %0d fields checked, %0d errors",
             edge_count, phase, exp_frames, exp_accepted, checked_slots, checked_fields, errors);
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_msgsplit_extract: seed %0d", seed);

    set_filters();
    global_config.header_length = 8'h0;
    global_config.length_adjust = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    repeat (4) @(negedge clk);
    if (!s_axis_tready) fail("tready low after reset");

    // Type tables of both copies
    set_framing(0, 0, 1, 1, 0, 2);
    make_table(0, 4, 0, 1);
    make_table(1, 4, 0, 1);
    check_readback();
    report("readback");

    // Messages before any model is valid
    set_context(0);
    for (int i = 0; i < 20; i++) random_datagram(4, 16, 40, 0);
    idle(8);
    report("no model");

    // Model valid, context 1, then flips inside frames
    set_context(3);
    for (int i = 0; i < 60; i++) random_datagram(6, 16, 64, 10);
    flip_percent = 30;
    for (int i = 0; i < 60; i++) random_datagram(6, 16, 48, 10);
    flip_percent = 0;
    idle(8);
    report("type offset 2");

    // Every header length for the 16 start alignments
    for (int header = 0; header < 20; header++) begin
      idle(4);
      set_framing(header, 0, 1, 1, 0, 2);
      for (int i = 0; i < 3; i++) random_datagram(5, 16, 35, 0);
    end
    report("alignments");

    // Type byte at offset 0, little-endian wide length with an adjust
    idle(4);
    set_framing(3, 4, 1, 0, -4, 0);
    make_table(0, 5, 0, 1);
    make_table(1, 5, 0, 1);
    check_readback();
    gap_percent = 20;
    for (int i = 0; i < 80; i++) random_datagram(9, 16, 50, 5);
    gap_percent = 0;
    report("type offset 0");

    // One-byte length field at offset 15, header skip past one beat
    idle(4);
    set_framing(21, 15, 0, 0, 2, 0);
    for (int i = 0; i < 40; i++) random_datagram(9, 16, 60, 5);
    set_framing(5, 15, 1, 1, 0, 0);
    for (int i = 0; i < 20; i++) random_datagram(4, 16, 40, 5);
    report("length at offset 15");

    // Dense short fields for lane overflow, 16-byte messages back to back
    idle(4);
    set_framing(0, 1, 0, 0, 0, 0);
    make_table(0, 4, 1, 0);
    make_table(1, 4, 1, 0);
    for (int header = 0; header < 16; header++) begin
      idle(4);
      set_framing(header, 1, 0, 0, 0, 0);
      for (int i = 0; i < 4; i++) dense_datagram();
      for (int i = 0; i < 4; i++) random_datagram(9, 16, 24, 0);
    end
    report("dense");

    // A message cut 1 to 15 bytes in while the previous one triggers in that beat
    idle(4);
    set_framing(0, 0, 1, 1, 0, 2);
    make_table(0, 4, 0, 0);
    make_table(1, 4, 0, 0);
    set_context(1);
    for (int header = 0; header < 16; header++) begin
      idle(4);
      set_framing(header, 0, 1, 1, 0, 2);
      for (int into = 1; into < 16; into++) cut_after_trigger(into);
    end
    report("cut after trigger");

    // Discards and filter rejections
    for (int i = 0; i < 60; i++) bad_frame(i % 10);
    report("discards");

    // Long random run with gaps and context flips
    gap_percent  = 10;
    flip_percent = 20;
    for (int i = 0; i < 300; i++) random_datagram(9, 16, 70, 5);
    gap_percent  = 0;
    flip_percent = 0;
    idle(12);
    report("random");

    // Resets in the middle of frames
    for (int i = 0; i < 6; i++) begin
      int swaps_before;
      swaps_before = cover_swap;
      reset_mid_frame(i + 1);
      if (cover_swap == swaps_before) fail("first message after reset was not a swap");
    end
    idle(12);
    check_totals();
    report("reset");

    $display("coverage: deferred %0d, spanning %0d, overflow slots %0d, shared %0d",
             cover_deferred, cover_spanning, cover_overflow_slots, cover_shared);
    $display("coverage: ninth %0d, remnant %0d, truncated %0d, cut after trigger %0d", cover_ninth,
             cover_remnant, cover_truncated, cover_cut_after_trigger);
    $display("coverage: no trigger %0d, unknown %0d, no model %0d, swaps %0d", cover_no_trigger,
             cover_unknown, cover_no_model, cover_swap);
    for (int a = 0; a < BeatBytes; a++) begin
      if (cover_alignment[a] == 0) fail($sformatf("start alignment %0d not covered", a));
    end
    if (cover_deferred == 0 || cover_spanning == 0 || cover_overflow_slots == 0 ||
        cover_ninth == 0 || cover_remnant == 0 || cover_truncated == 0 ||
        cover_cut_after_trigger == 0 || cover_unknown == 0 || cover_no_model == 0 ||
        cover_swap == 0 || cover_no_trigger == 0) begin
      fail("a required case was not covered");
    end
    if (checked_keys == 0) fail("no key checked");
    $display("counts: %0d frames, %0d accepted, %0d keys on each of %0d copies", total_frames,
             total_accepted, checked_keys, InstrumentCopies);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

  // Watchdog
  always @(negedge clk) begin
    if (edge_count > 200000) $fatal(1, "timeout");
  end

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on BLKSEQ */
  /* verilator lint_on PROCASSINIT */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
