  // Two-line tests

  // Settings of the run, each from the edge at which the arbiter acts on it
  kw_merge     merge;
  bit          two_lines;
  bit [9:0]    sequence_word;
  longint      enable_at[$];
  bit [1:0]    enable_to[$];
  longint      enable_data_at[$];
  longint      enable_timer_at[$];
  longint      resync_at[$];
  bit [31:0]   resync_to[$];
  longint      resync_data_at[$];
  longint      limit_at[$];
  int unsigned limit_to[$];
  longint      irq_clear_at[$];
  longint      irq_clear_data_at[$];
  bit [1:0]    irq_clear_lines[$];
  longint      ab_base;
  bit          ab_sampling;

  // LINE_STATUS reads during the traffic, checked against the merge model afterwards
  kw_axil_req  status_reads[$];

  // Copies in the merged stream, in merged order, and the waits seen in them
  kw_frame     merged_copies[$];
  bit [1:0]    down_seen;
  int unsigned lead_changes;

  function automatic kw_reg_e line_reg(string name);
    case (name)
      "LINE_CTRL": return REG_LINE_CTRL;
      "SEQUENCE_FIELD": return REG_SEQUENCE_FIELD;
      "IDLE_LIMIT": return REG_IDLE_LIMIT;
      "RESYNC": return REG_RESYNC;
      "IRQ_STATUS": return REG_IRQ_STATUS;
      default: return REG_LONGEST_WAIT;
    endcase
  endfunction

  // Write a second-line register, or clear IRQ_STATUS bits, and note when it takes effect. The
  // idle timers act on a LINE_CTRL or IDLE_LIMIT write from edge v, the edge before its bvalid is
  // first sampled high.
  task automatic line_write(string name, bit [31:0] value);
    kw_axil_req req;
    if (!(name inside {"LINE_CTRL", "SEQUENCE_FIELD", "IDLE_LIMIT", "RESYNC", "LONGEST_WAIT", "IRQ_STATUS"}))
      fail({"stimulus: unknown register ", name});
    axil_write(reg_addr(line_reg(name)), value, req);
    if (req.resp != 2'b00) fail($sformatf("write of %s got response %0d", name, req.resp));
    $display("[tb] %s = 0x%08h, data at edge %0d, response at %0d", name, value, req.w_edge, req.b_edge);
    case (name)
      "LINE_CTRL": begin
        enable_at.push_back(req.b_edge + 2);
        enable_to.push_back(value[1:0]);
        enable_data_at.push_back(req.w_edge);
        enable_timer_at.push_back(req.bvalid_edge - 1);
      end
      "RESYNC": begin
        resync_at.push_back(req.b_edge + 2);
        resync_to.push_back(value);
        resync_data_at.push_back(req.w_edge);
      end
      "IDLE_LIMIT": begin
        limit_at.push_back(req.bvalid_edge - 1);
        limit_to.push_back(value);
      end
      "IRQ_STATUS": begin
        irq_clear_at.push_back(req.b_edge);
        irq_clear_data_at.push_back(req.w_edge);
        irq_clear_lines.push_back(value[IrqLineDownB:IrqLineDownA]);
      end
      "SEQUENCE_FIELD": sequence_word = value[9:0];
      default: ;
    endcase
  endtask

  // Globals, tables, one model and the line settings of the feed
  task automatic ab_setup(output kw_image img_a);
    setup(1, img_a);
    two_lines = 1;
    line_write("SEQUENCE_FIELD", 32'(feed.option("sequence_field")));
    if (feed.option("lines", 1) != 1) line_write("LINE_CTRL", 32'(feed.option("lines")));
  endtask

  // Read LINE_STATUS now and then while the lines run
  task automatic sample_status();
    while (ab_sampling) begin
      kw_axil_req req;
      axil_read(reg_addr(REG_LINE_STATUS), req);
      if (req.resp != 2'b00) fail("LINE_STATUS read refused");
      status_reads.push_back(req);
      wait_cycles(rng.range(5, 60));
    end
  endtask

  // Queue every copy at its edge and carry out the register steps
  task automatic ab_run_items();
    kw_reg_step steps[$];
    ab_base = edge_count + 32;
    foreach (items[i]) begin
      if (items[i].step != null) steps.push_back(items[i].step);
      else if (items[i].frame != null && items[i].frame.copy) begin
        kw_frame fr = new(items[i].frame);
        fr.earliest = ab_base + items[i].frame.start;
        if (items[i].frame.port == 0) stream.queue.push_back(fr);
        else stream_b.queue.push_back(fr);
      end
    end
    $display("[tb] %0d copies on line A and %0d on line B from edge %0d", stream.queue.size(), stream_b.queue.size(),
             ab_base);
    foreach (steps[i]) begin
      while (edge_count + 2 < ab_base + steps[i].at) @(posedge clk);
      line_write(steps[i].name, steps[i].value);
    end
    while (!stream.idle() || !stream_b.idle()) @(posedge clk);
  endtask

  // Two-line traffic, optionally with LINE_STATUS reads and swaps
  task automatic ab_traffic(bit sample);
    kw_image img_a;
    kw_image img_b;
    ab_setup(img_a);
    if (swaps_wanted > 0) img_b = new_ensemble("model_b");
    traffic_done = 0;
    ab_sampling = sample;
    fork
      begin
        ab_run_items();
        ab_sampling = 0;
        if (swaps_wanted == 0) traffic_done = 1;
      end
      if (sample) sample_status();
      if (swaps_wanted > 0) run_swaps(img_a, img_b);
    join
    drain();
    if (feed.option("starve_number", -1) >= 0) check_starved_datagrams();
    check_all(test_name);
  endtask

  // Datagram w of ab_starve, whose sequence beat is beat 5, and w + 4, both delivered by line B
  // alone, checked from the ports and counters without the merge model
  task automatic check_starved_datagrams();
    bit [31:0] starved = 32'(feed.option("starve_number"));
    kw_frame copies[2];
    string names[2] = '{"w", "w + 4"};
    longint bound;
    for (int l = 0; l < 2; l++) begin
      bit [31:0] lo;
      bit [31:0] hi;
      reg_read(REG_COUNTER_LO, CNT_LINE_OVERFLOW + LineCounters * l, lo);
      reg_read(REG_COUNTER_HI, CNT_LINE_OVERFLOW + LineCounters * l, hi);
      $display("[tb] starve: LINE_OVERFLOW of line %s is %0d", l == 0 ? "A" : "B", {hi, lo});
      if ({hi, lo} != 0)
        board.error($sformatf("starve: LINE_OVERFLOW of line %s is %0d, expected 0", l == 0 ? "A" : "B", {hi, lo}));
    end

    // Line B's copies of w and w + 4
    foreach (stream_b.sent[i]) begin
      bit [31:0] number;
      int unsigned sequence_beat;
      if (kw_model::frame_channel(stream_b.sent[i], sequence_word, number, sequence_beat) != 0) continue;
      if (number == starved) copies[0] = stream_b.sent[i];
      if (number == starved + 4) copies[1] = stream_b.sent[i];
    end
    if (copies[0] == null || copies[1] == null) fail("stimulus: line B did not send datagram w or w + 4");

    // Preempted at most once, and at the latest at the merged edge of its sequence beat while it
    // passes through, w waits for the 4 beats of line A's frame and G = 2 idle edges. Its play then
    // enters beat 5, which holds its trigger, 5 edges after its first beat, so the trigger beat
    // waits at most 3 + 2 + 5 edges after its capture.
    bound = 3 + 2 + 5;
    foreach (copies[k]) begin
      kw_frame fr = copies[k];
      longint trigger_edge = fr.beat_edge[fr.beats() - 1];
      int unsigned seen = 0;
      foreach (monitor.dec[i]) begin
        longint delay;
        if (monitor.dec[i].rec[127:64] != fr.data.timestamp || monitor.dec[i].rec[1:0] == KIND_RETRACT) continue;
        seen++;
        delay = monitor.dec[i].due - trigger_edge - Latency;
        $display("[tb] starve: datagram %s (number %0d) has a record at edge %0d, trigger beat captured at %0d, wait %0d",
                 names[k], starved + 32'(k * 4), monitor.dec[i].due, trigger_edge, delay);
        if (k == 0 && delay > bound)
          board.error($sformatf("starve: datagram w waited %0d cycles, at most %0d expected", delay, bound));
      end
      if (seen == 0)
        board.error($sformatf("starve: datagram %s (number %0d) was delivered good by line B and has no record", names[k],
                              starved + 32'(k * 4)));
    end
  endtask

  // Merge model of the run, then the transaction-level model over the copies it accepts
  task automatic ab_model();
    kw_frame port_frames[$];
    kw_frame counted[$];
    kw_frame both[2][$];
    longint last_edge = 0;
    int unsigned next_read = 0;
    bit lead_before = 0;
    merge = new(Cfg.sequence_window, Filters, Cfg.line_buffer_beats, Cfg.line_buffer_frames);
    merge.set_reset_release(first_ready_edge - 2);
    foreach (enable_at[i]) merge.set_enable(enable_at[i], enable_to[i], enable_timer_at[i]);
    foreach (resync_at[i]) merge.resync(resync_at[i], resync_to[i]);
    foreach (limit_at[i]) merge.set_idle_limit(limit_at[i], limit_to[i]);
    both[0] = stream.sent;
    both[1] = stream_b.sent;

    // Port frames, with the channel and number that the merge judges them by
    for (int l = 0; l < 2; l++)
      foreach (both[l][i]) begin
        kw_frame fr = both[l][i];
        longint capture[$];
        bit [31:0] number;
        int unsigned sequence_beat;
        int channel;
        kw_merge_frame mf;
        if (fr.beats_sent == 0) continue;
        for (int b = 0; b < fr.beats_sent; b++) capture.push_back(fr.beat_edge[b]);
        channel = kw_model::frame_channel(fr, sequence_word, number, sequence_beat);
        mf = merge.add_frame(l, capture, channel, sequence_beat, number, fr.data.fcs && fr.beats_sent == fr.beats());
        mf.user = port_frames.size();
        port_frames.push_back(fr);
        if (capture[$] > last_edge) last_edge = capture[$];
      end

    // Step the merge to the end, checking LINE_STATUS reads on the way
    down_seen = 0;
    lead_changes = 0;
    while (merge.now < last_edge + 400 || next_read < status_reads.size()) begin
      merge.run_until(merge.now + 1);
      if (merge.lead != lead_before) begin
        lead_changes++;
        cover_lead_change(merge.lead);
      end
      lead_before = merge.lead;
      while (next_read < status_reads.size() && status_reads[next_read].b_edge <= merge.now) begin
        kw_axil_req rd = status_reads[next_read];
        check_status_read(rd);
        next_read++;
      end
    end
    if ($test$plusargs("MERGE_TRACE"))
      foreach (merge.frames[i]) begin
        kw_merge_frame mf = merge.frames[i];
        $display("[merge] %s: state %s verdict %s at %0d, passes %0d, cuts %0d, played %0d, first merged %0d, overflow %0d",
                 mf.describe(), mf.state.name(), mf.verdict.name(), mf.verdict_edge, mf.passes, mf.cuts, mf.played,
                 mf.merged[0], mf.overflow);
      end
    foreach (merge.free_orders[i])
      if (i < 10) $display("[tb] merge model: order free at edge %0d: %s", merge.free_orders[i].at,
                           merge.free_orders[i].what);

    // RX counters from every frame that a line did not ignore
    foreach (merge.frames[i]) if (merge.frames[i].state != MERGE_IGNORED) counted.push_back(port_frames[merge.frames[i].user]);
    model.rx_only = 1;
    model.run(counted);
    model.rx_only = 0;

    // Messages from the accepted copies, at their merged edges
    merged_copies.delete();
    foreach (merge.frames[i]) begin
      kw_merge_frame mf = merge.frames[i];
      cover_merge_frame(mf);
      if (mf.accepted()) begin
        kw_frame port = port_frames[mf.user];
        kw_frame fr;
        // Give a copy past 96 beats its first 96 beats only, the last one with the FCS-error flag
        if (mf.dual && port.beats_sent > merge.frame_beats) fr = new(overlong_data(port.data, merge.frame_beats));
        else fr = new(port.data);
        fr.beats_sent = fr.beats() < port.beats_sent ? fr.beats() : port.beats_sent;
        fr.global_cfg = port.global_cfg;
        fr.port_edge = port.beat_edge;
        foreach (fr.beat_edge[b]) fr.beat_edge[b] = mf.merged[b];
        merged_copies.push_back(fr);
      end
    end
    merged_copies.sort() with (item.beat_edge[0]);
    foreach (merged_copies[i]) merged_copies[i].number = i;
    model.skip_rx = 1;
    model.run(merged_copies);
    model.skip_rx = 0;
    cover_held_twins();

    // Arbiter counters and status
    for (int l = 0; l < 2; l++) begin
      longint cleared = -1;
      for (int k = 0; k < LineCounters; k++) model.count[CNT_LINE_ACCEPTED+LineCounters*l+k] = merge.counters[l][k];

      // Line-down interrupts since the latest clear of their bit
      foreach (irq_clear_at[i]) if (irq_clear_lines[i][l] && irq_clear_at[i] > cleared) cleared = irq_clear_at[i];
      down_seen[l] = 0;
      foreach (merge.down_events[l][k]) if (merge.down_events[l][k] > cleared) down_seen[l] = 1;
      if (merge.down_events[l].size() > 0) cover_line_down(l);
    end
    for (int c = 0; c < Filters; c++) model.count[CNT_LOST+c] = merge.lost[c];
    $display("[tb] merge model: %0d copies in the merged stream, %0d accepted, %0d lead changes",
             merge.beats.size() > 0 ? merged_stream_frames() : 0, merged_copies.size(), lead_changes);
  endtask

  // Frame content of a copy that leaves the merged stream after a beat limit
  function automatic kw_frame_data overlong_data(kw_frame_data data, int unsigned limit);
    kw_frame_data cut = new();
    cut.bytes = new[BeatBytes * limit];
    foreach (cut.bytes[i]) cut.bytes[i] = data.bytes[i];
    cut.gap = data.gap;
    cut.least_gap = data.least_gap;
    cut.fcs = 1;
    cut.timestamp = data.timestamp;
    cut.actions = data.actions;
    cut.edge_commit = data.edge_commit;
    cut.line = data.line;
    cut.copy = data.copy;
    cut.port = data.port;
    cut.start = data.start;
    return cut;
  endfunction

  function automatic int unsigned merged_stream_frames();
    int unsigned n = 0;
    foreach (merge.beats[i]) if (merge.beats[i].first) n++;
    return n;
  endfunction

  // A LINE_STATUS read returns the status of an edge from its address to its data
  function automatic void check_status_read(kw_axil_req rd);
    bit [31:0] want = {merge.seeded_mask()[15:0], 11'd0, merge.lead, 2'd0, merge.down};
    // Reads span a few edges, so a read that differs is replayed over its span later
    if (rd.rdata != want) status_mismatches.push_back(rd);
  endfunction

  kw_axil_req status_mismatches[$];

  // Status, NEWEST and LONGEST_WAIT after the traffic, and the reads that differed from the model
  task automatic check_line_status();
    bit [31:0] data;
    bit [31:0] want;
    int unsigned unexplained = 0;
    foreach (status_mismatches[i]) begin
      kw_axil_req rd = status_mismatches[i];
      if (!status_seen(rd)) begin
        unexplained++;
        if (unexplained <= 5)
          board.error($sformatf("LINE_STATUS read between edges %0d and %0d is 0x%08h, which the model never shows then",
                                rd.a_edge, rd.b_edge, rd.rdata));
        else $display("[tb] LINE_STATUS read between edges %0d and %0d is 0x%08h, which the model never shows then",
                      rd.a_edge, rd.b_edge, rd.rdata);
      end
    end
    $display("[tb] %0d LINE_STATUS reads during the traffic, %0d of them checked over their span, %0d never seen in the model",
             status_reads.size(), status_mismatches.size(), unexplained);
    want = {merge.seeded_mask()[15:0], 11'd0, merge.lead, 2'd0, merge.down};
    reg_read(REG_LINE_STATUS, 0, data);
    if (data != want) board.error($sformatf("LINE_STATUS is 0x%08h, expected 0x%08h", data, want));
    for (int c = 0; c < Filters; c++) begin
      reg_read(REG_NEWEST, c, data);
      if (data != merge.newest[c]) board.error($sformatf("NEWEST[%0d] is %0d, expected %0d", c, data, merge.newest[c]));
    end
    reg_read(REG_LONGEST_WAIT, 0, data);
    if (data != 32'(merge.longest_wait))
      board.error($sformatf("LONGEST_WAIT is %0d, expected %0d", data, merge.longest_wait));
  endtask

  // Replay the merge model over a read's span and look for the value read
  function automatic bit status_seen(kw_axil_req rd);
    kw_merge replay = new(Cfg.sequence_window, Filters, Cfg.line_buffer_beats, Cfg.line_buffer_frames);
    bit upper_seen = 0;
    bit down_seen_in_span = 0;
    replay.set_reset_release(first_ready_edge - 2);
    foreach (enable_at[i]) replay.set_enable(enable_at[i], enable_to[i], enable_timer_at[i]);
    foreach (resync_at[i]) replay.resync(resync_at[i], resync_to[i]);
    foreach (limit_at[i]) replay.set_idle_limit(limit_at[i], limit_to[i]);
    foreach (merge.frames[i])
      void'(replay.add_frame(merge.frames[i].line, merge.frames[i].capture, merge.frames[i].channel,
                             merge.frames[i].sequence_beat, merge.frames[i].number, merge.frames[i].fcs_error));
    // The lead and seeded bits may come from a few edges around the read. DOWN comes from an edge
    // from the read's address transfer to the edge before its response.
    replay.run_until(rd.a_edge - 3);
    for (longint e = rd.a_edge - 3; e <= rd.b_edge; e++) begin
      bit [31:0] want;
      replay.run_until(e);
      want = {replay.seeded_mask()[15:0], 11'd0, replay.lead, 2'd0, replay.down};
      if (want[31:2] == rd.rdata[31:2]) upper_seen = 1;
      if (e >= rd.a_edge && e < rd.b_edge && want[1:0] == rd.rdata[1:0]) down_seen_in_span = 1;
    end
    return upper_seen && down_seen_in_span;
  endfunction

  // A twin held in its buffer while its first copy ended errored, by how the twin ended
  function automatic void cover_held_twins();
    longint errored_first[string];
    foreach (merge.frames[i]) begin
      kw_merge_frame first = merge.frames[i];
      string key = $sformatf("%0d/%0d/%0d", first.line, first.channel, first.number);
      if (first.verdict != MERGE_NEW || !first.fcs_error) continue;
      if (!errored_first.exists(key) || first.verdict_edge < errored_first[key]) errored_first[key] = first.verdict_edge;
    end
    foreach (merge.frames[i]) begin
      kw_merge_frame twin = merge.frames[i];
      string key = $sformatf("%0d/%0d/%0d", 1 - twin.line, twin.channel, twin.number);
      if (!twin.played || twin.verdict != MERGE_NEW) continue;
      if (errored_first.exists(key) && errored_first[key] < twin.verdict_edge) cover_twin(twin.fcs_error);
    end
  endfunction

  // Checks that the stimulus asks for through feed options, on the merge model's prediction,
  // which the records and counters have already matched
  task automatic check_ab_requirements();
    if (feed.option("no_delay_counters") != 0) check_no_delay_counters();
    if (feed.option("expect_exposed_cut") != 0) check_exposed_cut();
    if (feed.option("runt_rounds") != 0) check_runt_rounds();
    else if (feed.option("records_at_latency") != 0) begin
      longint no_wait[bit [63:0]];
      void'(check_record_waits("latency", no_wait));
    end
    if (feed.option("no_loss") != 0) check_delivery();
    check_no_wait();
    if (feed.option("expect_overflow") != 0) check_overflow_cases();
    if (feed.option("expect_overlong") != 0) check_overlong_cases();
    if (feed.option("expect_play_drop") != 0) check_play_drop_cases();
    if (feed.option("expect_released_overflow") != 0) check_released_overflow();
    if (feed.option("expect_preemption_refused") != 0 && merge.preemptions_refused == 0)
      board.error("stimulus: no leading first beat met the play of a frame preempted before");
    if (feed.option("expect_places_out_of_order") != 0 && merge.places_out_of_order == 0)
      board.error("stimulus: no first beat found a frame place given back out of arrival order");
    check_write_windows();
  endtask

  // Read one 64-bit counter
  task automatic read_counter(int unsigned index, output longint unsigned value);
    bit [31:0] lo;
    bit [31:0] hi;
    reg_read(REG_COUNTER_LO, index, lo);
    reg_read(REG_COUNTER_HI, index, hi);
    value = {hi, lo};
  endtask

  // Read a per-line counter of both lines and require a value of each
  task automatic expect_line_counter(string name, int unsigned index, longint unsigned want_a, longint unsigned want_b);
    longint unsigned want[2] = '{want_a, want_b};
    for (int l = 0; l < 2; l++) begin
      longint unsigned value;
      read_counter(index + LineCounters * l, value);
      $display("[tb] %s_%s is %0d", name, l == 0 ? "A" : "B", value);
      if (value != want[l]) board.error($sformatf("%s_%s is %0d, expected %0d", name, l == 0 ? "A" : "B", value, want[l]));
    end
  endtask

  // Identical lines with the lead on line A, checked at the registers without the merge model: no
  // frame is delayed or overflows, and the lead never leaves line A
  task automatic check_no_delay_counters();
    bit [31:0] data;
    expect_line_counter("LINE_DELAYED", CNT_LINE_DELAYED, 0, 0);
    expect_line_counter("LINE_OVERFLOW", CNT_LINE_OVERFLOW, 0, 0);
    reg_read(REG_LONGEST_WAIT, 0, data);
    $display("[tb] LONGEST_WAIT is %0d", data);
    if (data != 0) board.error($sformatf("LONGEST_WAIT is %0d, expected 0", data));
    reg_read(REG_LINE_STATUS, 0, data);
    if (data[4]) board.error("LINE_STATUS shows the lead on line B, expected line A");
  endtask

  // Line-B copies cut by line A before their sequence beat, read from LINE_CUT_B, and among them
  // those that a short frame of line A cut early enough for a play to start before rule 8 of the
  // merge can drop the copy, with a first beat of line A captured while that play would hold the
  // stream
  task automatic check_exposed_cut();
    longint unsigned cuts;
    int unsigned exposed = 0;
    read_counter(CNT_LINE_CUT + LineCounters, cuts);
    foreach (merge.frames[i]) begin
      kw_merge_frame copy = merge.frames[i];
      kw_merge_frame cutter = null;
      longint sequence_edge;
      longint play;
      bit met = 0;
      if (copy.line != 1 || copy.cuts == 0 || !copy.numbered()) continue;
      sequence_edge = copy.capture[copy.sequence_beat];
      foreach (merge.frames[k])
        if (merge.frames[k].line == 0 && merge.frames[k].first_edge() > copy.first_edge() &&
            merge.frames[k].first_edge() <= sequence_edge &&
            (cutter == null || merge.frames[k].first_edge() < cutter.first_edge()))
          cutter = merge.frames[k];
      if (cutter == null) continue;
      play = cutter.last_edge() + 2;
      if (play > sequence_edge + 1) continue;
      foreach (merge.frames[k])
        if (merge.frames[k].line == 0 && merge.frames[k].first_edge() >= play &&
            merge.frames[k].first_edge() <= play + copy.sequence_beat)
          met = 1;
      if (met) exposed++;
    end
    $display("[tb] LINE_CUT_B is %0d, %0d line-B copies cut early enough to play before their number is checked, with a first beat of line A during that play",
             cuts, exposed);
    if (cuts == 0 || exposed == 0) board.error("stimulus: no line-B copy was cut early enough to play before its number is checked");
  endtask

  // Wait of every record beyond L after its trigger beat at its own port. The record's timestamp
  // names the copy it came from, and the model of that copy gives the capture edge of each record's
  // trigger beat (the last beat of the message for a flagged pass), in order. A copy not named in
  // want_wait must have none. Returns the number of records checked.
  function automatic int unsigned check_record_waits(string label, longint want_wait[bit [63:0]]);
    longint trigger_edges[bit [63:0]][$];
    int unsigned checked = 0;
    int unsigned wrong = 0;
    int unsigned unknown = 0;
    longint longest = 0;
    foreach (model.expected[i])
      if (model.expected[i].rec[1:0] != KIND_RETRACT)
        trigger_edges[model.expected[i].rec[127:64]].push_back(model.expected[i].outcome_edge - model.expected[i].lag);
    foreach (monitor.dec[i]) begin
      bit [63:0] stamp = monitor.dec[i].rec[127:64];
      longint delay;
      longint want;
      if (monitor.dec[i].rec[1:0] == KIND_RETRACT) continue;
      if (!trigger_edges.exists(stamp) || trigger_edges[stamp].size() == 0) begin
        unknown++;
        if (unknown <= 5)
          board.error($sformatf("%s: record at edge %0d (%s) comes from no copy that the model accepts", label,
                                monitor.dec[i].due, rec_text(monitor.dec[i].rec)));
        continue;
      end
      delay = monitor.dec[i].due - trigger_edges[stamp].pop_front() - Latency;
      want = want_wait.exists(stamp) ? want_wait[stamp] : 0;
      checked++;
      if (delay > longest) longest = delay;
      if (delay != want) begin
        wrong++;
        if (wrong <= 5)
          board.error($sformatf("%s: record of seq %0d leaves at edge %0d, %0d cycles after its trigger beat at its port, expected %0d",
                                label, monitor.dec[i].rec[63:35], monitor.dec[i].due, delay + Latency, want + Latency));
      end
    end
    $display("[tb] %s: %0d records checked against their trigger beat at their own port, %0d off, %0d from no accepted copy, longest wait %0d cycles",
             label, checked, wrong, unknown, longest);
    if (checked == 0) board.error($sformatf("%s: no record checked", label));
    return checked;
  endfunction

  // Runts of line A 0 to 4 edges after the first beat of a frame that line B alone delivers. A
  // runt never preempts, so that frame is never cut. It passes through, or, when the runt comes in
  // the same edge, waits behind it and plays from G = 2 edges later with a wait of 2.
  task automatic check_runt_rounds();
    int unsigned per_offset[5] = '{0, 0, 0, 0, 0};
    bit on_a[string];
    longint want_wait[bit [63:0]];
    int unsigned alone = 0;
    int unsigned played = 0;
    bit [31:0] data;
    foreach (stream.sent[i]) begin
      bit [31:0] number;
      int unsigned sequence_beat;
      int channel = kw_model::frame_channel(stream.sent[i], sequence_word, number, sequence_beat);
      if (channel >= 0) on_a[$sformatf("%0d/%0d", channel, number)] = 1;
    end
    foreach (stream_b.sent[i]) begin
      kw_frame fr = stream_b.sent[i];
      bit [31:0] number;
      int unsigned sequence_beat;
      int channel = kw_model::frame_channel(fr, sequence_word, number, sequence_beat);
      int offset = -1;
      int unsigned records = 0;
      if (channel < 0 || on_a.exists($sformatf("%0d/%0d", channel, number))) continue;
      alone++;
      foreach (stream.sent[k])
        if (stream.sent[k].beats() == 1 && stream.sent[k].beat_edge[0] >= fr.beat_edge[0] &&
            stream.sent[k].beat_edge[0] <= fr.beat_edge[0] + 4)
          offset = int'(stream.sent[k].beat_edge[0] - fr.beat_edge[0]);
      if (offset >= 0) per_offset[offset]++;
      if (offset == 0) begin
        want_wait[fr.data.timestamp] = 2;
        played++;
      end
      foreach (monitor.dec[k]) if (monitor.dec[k].rec[127:64] == fr.data.timestamp) records++;
      if (records == 0)
        board.error($sformatf("runt: datagram %0d, delivered by line B alone, has no record", number));
    end
    $display("[tb] runt: %0d datagrams of line B alone, runts of line A 0 to 4 edges after their first beat: %0d, %0d, %0d, %0d, %0d",
             alone, per_offset[0], per_offset[1], per_offset[2], per_offset[3], per_offset[4]);
    foreach (per_offset[k])
      if (per_offset[k] == 0) board.error($sformatf("stimulus: no runt of line A %0d edges after a first beat of line B", k));
    expect_line_counter("LINE_CUT", CNT_LINE_CUT, 0, 0);
    expect_line_counter("LINE_DELAYED", CNT_LINE_DELAYED, 0, played);
    reg_read(REG_LONGEST_WAIT, 0, data);
    $display("[tb] LONGEST_WAIT is %0d", data);
    if (data != (played > 0 ? 2 : 0))
      board.error($sformatf("LONGEST_WAIT is %0d, expected %0d", data, played > 0 ? 2 : 0));
    void'(check_record_waits("runt", want_wait));
  endtask

  // Every datagram with a good copy on a line is accepted exactly once from a good copy, and no
  // buffer overflows
  function automatic void check_delivery();
    int unsigned sent_good[string];
    int unsigned taken_good[string];
    int unsigned missing = 0;
    int unsigned twice = 0;
    for (int l = 0; l < 2; l++)
      if (merge.counters[l][MERGE_OVERFLOWS] != 0)
        board.error($sformatf("line %s overflowed %0d times with identical lines at the line rate", l == 0 ? "A" : "B",
                              merge.counters[l][MERGE_OVERFLOWS]));
    foreach (merge.frames[i]) begin
      kw_merge_frame mf = merge.frames[i];
      string key = $sformatf("channel %0d number %0d", mf.channel, mf.number);
      if (mf.state == MERGE_IGNORED || !mf.numbered() || mf.fcs_error) continue;
      if (!sent_good.exists(key)) sent_good[key] = 0;
      sent_good[key]++;
      if (mf.accepted() && !mf.overflow) begin
        if (!taken_good.exists(key)) taken_good[key] = 0;
        taken_good[key]++;
      end
    end
    foreach (sent_good[key]) begin
      int unsigned taken = taken_good.exists(key) ? taken_good[key] : 0;
      if (taken == 0) begin
        missing++;
        if (missing <= 5) board.error($sformatf("datagram %s arrived good on a line and was never accepted", key));
      end else if (taken > 1) begin
        twice++;
        if (twice <= 5) board.error($sformatf("datagram %s was accepted %0d times", key, taken));
      end
    end
    $display("[tb] %0d datagrams arrived good on at least one line, %0d never accepted, %0d accepted twice",
             sent_good.size(), missing, twice);
  endfunction

  // Stretches of identical lines with a settled lead, where no accepted copy may wait
  function automatic void check_no_wait();
    for (int w = 0; w < 8; w++) begin
      longint from = longint'(feed.option($sformatf("no_wait_from%0d", w), -1));
      longint to = longint'(feed.option($sformatf("no_wait_to%0d", w), -1));
      int unsigned copies = 0;
      if (from < 0) continue;
      foreach (merge.frames[i]) begin
        kw_merge_frame mf = merge.frames[i];
        longint start = mf.first_edge() - ab_base;
        if (start < from || start >= to || !mf.accepted()) continue;
        copies++;
        if (mf.played)
          board.error($sformatf("%s waited %0d cycles between offsets %0d and %0d, where the lines are identical",
                                mf.describe(), mf.wait_of(0), from, to));
      end
      $display("[tb] %0d accepted copies between offsets %0d and %0d checked for no wait", copies, from, to);
      if (copies == 0) board.error($sformatf("stimulus: no accepted copy between offsets %0d and %0d", from, to));
    end
  endfunction

  // A buffer filled on purpose: a frame dropped at its first beat and one at its 97th beat
  function automatic void check_overflow_cases();
    int unsigned at_first = 0;
    int unsigned too_long = 0;
    foreach (merge.frames[i]) begin
      if (!merge.frames[i].overflow) continue;
      if (merge.frames[i].buffered) too_long++;
      else at_first++;
    end
    $display("[tb] overflow: %0d frames found the buffer full, %0d reached their 97th beat", at_first, too_long);
    if (at_first == 0 || too_long == 0) board.error("stimulus: the buffer was not filled, or no frame reached its 97th beat");
  endfunction

  // Dual-line frames past 96 beats that passed through, were played or were dropped waiting, each
  // alone and with a twin on the other line, and the 96th merged beat as the last of each one
  // that entered
  function automatic void check_overlong_cases();
    int unsigned seen[string];
    string kinds[$] = '{"passed through", "played", "dropped waiting"};
    foreach (merge.frames[i]) begin
      kw_merge_frame mf = merge.frames[i];
      string kind;
      bit twin = 0;
      if (mf.state == MERGE_IGNORED || !mf.dual || mf.beats() <= merge.frame_beats || !mf.buffered) continue;
      foreach (merge.frames[k])
        if (merge.frames[k].line != mf.line && merge.frames[k].state != MERGE_IGNORED && merge.frames[k].numbered() &&
            merge.frames[k].channel == mf.channel && merge.frames[k].number == mf.number)
          twin = 1;
      if (mf.accepted() && mf.played) kind = "played";
      else if (mf.accepted()) kind = "passed through";
      else if (mf.state == MERGE_DROPPED && mf.verdict == MERGE_UNJUDGED) kind = "dropped waiting";
      else kind = "other";
      if (mf.accepted() && (mf.merged[merge.frame_beats-1] < 0 || mf.merged[merge.frame_beats] >= 0))
        board.error($sformatf("model: %s does not end at its 96th merged beat", mf.describe()));
      kind = {kind, twin ? " with a twin" : " alone"};
      if (!seen.exists(kind)) seen[kind] = 0;
      seen[kind]++;
    end
    foreach (seen[kind]) $display("[tb] overlong: %0d dual-line frames %s", seen[kind], kind);
    foreach (kinds[i])
      for (int twin = 0; twin < 2; twin++) begin
        string kind = {kinds[i], twin ? " with a twin" : " alone"};
        if (!seen.exists(kind)) board.error({"stimulus: no dual-line frame past 96 beats ", kind});
      end
  endfunction

  function automatic string line_names(bit [1:0] lines);
    case (lines)
      2'b01: return "line A";
      2'b10: return "line B";
      2'b11: return "both lines";
      default: return "no line";
    endcase
  endfunction

  // Waiting frames whose 97th beat arrives at an edge at which a play can start. As the first
  // candidate, no play starts there, with a frame of the other line waiting or a first beat at a
  // port in that edge. Behind an earlier frame of its own line, that frame plays there. A second
  // waiting frame of its own line cannot stand behind the first candidate, because the frames of a
  // line wait in arrival order.
  function automatic void check_play_drop_cases();
    int unsigned seen[string];
    string forms[$] = '{"first candidate, a frame of the other line waiting", "first candidate, a first beat at that edge",
                        "behind an earlier frame of its own line"};
    foreach (merge.limit_plays[i]) begin
      kw_merge_limit_play item = merge.limit_plays[i];
      string line = item.frame.line == 0 ? "A" : "B";
      longint next_play = -1;
      string found[$];
      foreach (merge.beats[k])
        if (merge.beats[k].at > item.at && merge.beats[k].first && next_play < 0) next_play = merge.beats[k].at;
      if (item.played == null) begin
        if (item.own_waits) board.error($sformatf("model: %s is the first candidate at edge %0d behind a waiting frame of its line",
                                                  item.frame.describe(), item.at));
        if (item.other_waits) found.push_back(forms[0]);
        if (item.first_beat != 0) found.push_back(forms[1]);
        if (found.size() == 0) found.push_back("first candidate alone");
      end else if (item.played.line == item.frame.line) found.push_back(forms[2]);
      else found.push_back("behind a frame of the other line");
      foreach (found[k]) begin
        string key = {found[k], ", line ", line};
        if (!seen.exists(key)) seen[key] = 0;
        seen[key]++;
      end
      $display("[tb] play drop: %s reaches its 97th beat at offset %0d (%s), first beats at that edge on %s, passed through on %s, next merged first beat %0d edges later",
               item.frame.describe(), item.at - ab_base, found[0], line_names(item.first_beat), line_names(item.passed),
               next_play < 0 ? -1 : next_play - item.at);
    end
    foreach (seen[key]) $display("[tb] play drop: %0d times %s", seen[key], key);
    foreach (forms[i]) begin
      bit reached = 0;
      foreach (seen[key]) if (key.substr(0, forms[i].len() - 1) == forms[i]) reached = 1;
      if (!reached) board.error({"stimulus: no waiting frame reached its 97th beat as ", forms[i]});
    end
  endfunction

  // Frames counted in LINE_OVERFLOW at a 97th beat that came after their release: judged new while
  // passing through, cut at a duplicate or stale verdict, or dropped waiting as already received
  function automatic void check_released_overflow();
    int unsigned seen[string];
    string kinds[$] = '{"judged new", "cut at its verdict", "dropped as already received"};
    foreach (merge.frames[i]) begin
      kw_merge_frame mf = merge.frames[i];
      string kind = released_kind(mf);
      if (kind == "") continue;
      kind = {kind, ", line ", mf.line == 0 ? "A" : "B"};
      if (!seen.exists(kind)) seen[kind] = 0;
      seen[kind]++;
    end
    foreach (seen[kind]) $display("[tb] released overflow: %0d frames %s", seen[kind], kind);
    foreach (kinds[i])
      for (int l = 0; l < 2; l++) begin
        string kind = {kinds[i], ", line ", l == 0 ? "A" : "B"};
        if (!seen.exists(kind)) board.error({"stimulus: no frame reached its 97th beat after its release, ", kind});
      end
  endfunction

  // How a frame released before its 97th beat left, or "" for any other frame
  function automatic string released_kind(kw_merge_frame mf);
    if (mf.limit_status != MERGE_LIMIT_RELEASED) return "";
    if (mf.received_drop) return "dropped as already received";
    if (mf.verdict == MERGE_NEW) return "judged new";
    if (mf.verdict inside {MERGE_DUPLICATE, MERGE_STALE}) return "cut at its verdict";
    return "released otherwise";
  endfunction

  // No first beat may fall where a LINE_CTRL write's order is free, no verdict or sequence beat
  // of a channel where a RESYNC write's order is free, and no line may go down near a clear of its
  // interrupt bit
  function automatic void check_write_windows();
    foreach (irq_clear_at[i])
      for (int l = 0; l < 2; l++)
        foreach (merge.down_events[l][k])
          if (irq_clear_lines[i][l] && merge.down_events[l][k] >= irq_clear_data_at[i] - 2 &&
              merge.down_events[l][k] <= irq_clear_at[i] + 2)
            board.error($sformatf("stimulus: line %s goes down at edge %0d, next to the IRQ_STATUS clear at %0d",
                                  l == 0 ? "A" : "B", merge.down_events[l][k], irq_clear_at[i]));
    foreach (enable_at[i]) begin
      longint low = enable_data_at[i];
      longint high = enable_at[i] + 2;
      foreach (merge.frames[k])
        if (merge.frames[k].first_edge() >= low && merge.frames[k].first_edge() < high)
          board.error($sformatf("stimulus: first beat of %s inside the free order of a LINE_CTRL write, edges %0d to %0d",
                                merge.frames[k].describe(), low, high - 1));
    end
    foreach (resync_at[i]) begin
      longint low = resync_data_at[i];
      longint high = resync_at[i] + 2;
      foreach (merge.frames[k]) begin
        kw_merge_frame mf = merge.frames[k];
        if (!mf.numbered() || !resync_to[i][mf.channel]) continue;
        if (mf.verdict_edge > low && mf.verdict_edge < high ||
            mf.capture[mf.sequence_beat] >= low && mf.capture[mf.sequence_beat] < high)
          board.error($sformatf("stimulus: %s meets a RESYNC write inside its free order, edges %0d to %0d",
                                mf.describe(), low, high - 1));
      end
    end
  endfunction

  // Figures of a two-line run
  function automatic void print_line_figures(string label);
    for (int l = 0; l < 2; l++)
      $display("[tb] %s: line %s: %0d accepted, %0d duplicate, %0d stale, %0d overflow, %0d cut, %0d delayed", label,
               l == 0 ? "A" : "B", merge.counters[l][MERGE_ACCEPTED], merge.counters[l][MERGE_DUPLICATES],
               merge.counters[l][MERGE_STALES], merge.counters[l][MERGE_OVERFLOWS], merge.counters[l][MERGE_CUTS],
               merge.counters[l][MERGE_DELAYED]);
    $display("[tb] %s: delayed frames %0d, longest wait %0d cycles, %0d records left after a wait (longest %0d), %0d lead changes",
             label, merge.counters[0][MERGE_DELAYED] + merge.counters[1][MERGE_DELAYED], merge.longest_wait,
             board.waited, board.longest_wait, lead_changes);
    $display("[tb] %s: %0d leading first beats waited behind a play preempted before, %0d first beats found a frame place given back out of arrival order",
             label, merge.preemptions_refused, merge.places_out_of_order);
  endfunction

  // Reset in mid-traffic with both lines, then a frame on each line and an access in the first
  // cycle after it
  task automatic test_ab_reset();
    kw_image img_a;
    kw_model first_model;
    kw_item rest[$];
    longint cut;
    int unsigned seen = 0;
    ab_setup(img_a);
    foreach (items[i]) begin
      if (items[i].frame == null || !items[i].frame.copy) continue;
      if (seen++ < items.size() / 2) begin
        kw_frame fr = new(items[i].frame);
        fr.earliest = edge_count + 32 + items[i].frame.start;
        if (items[i].frame.port == 0) stream.queue.push_back(fr);
        else stream_b.queue.push_back(fr);
      end else rest.push_back(items[i]);
    end
    while (stream.frames_total < stream.queue.size() / 2 + 2) @(posedge clk);
    while (!(stream.valid && stream.beat > 0 && stream_b.valid && stream_b.beat > 0)) @(posedge clk);

    // Reset with a frame in progress on both lines
    cut = edge_count;
    $display("[tb] reset at edge %0d, line A frame %0d beat %0d, line B frame %0d beat %0d", cut, stream.frames_total,
             stream.beat, stream_b.frames_total, stream_b.beat);
    @(posedge clk);
    rst_n <= 1'b0;
    in_reset = 1;
    wait_cycles(3);
    stream.abandon();
    stream_b.abandon();
    stream.queue.delete();
    stream_b.queue.delete();
    axil.abandon();
    wait_cycles(64);
    ab_model();
    first_model = model;
    board.compare(first_model.expected, monitor.dec, cut + 2);
    if (first_model.errors.size() > 0) fail({"model: ", first_model.errors[0]});
    if (board.errors.size() > 0) fail({"before reset: ", board.errors[0]});
    $display("[tb] %0d records before the reset checked", board.checked);
    foreach (monitor.dec[i]) if (monitor.dec[i].due > cut + 1 && monitor.dec[i].due < edge_count) fail("record during reset");

    // Fresh view after reset; INST_ACT and both image copies are kept
    model = new();
    model.act_buy = first_model.act_buy;
    model.act_sell = first_model.act_sell;
    model.act_known = first_model.act_known;
    monitor.dec.delete();
    monitor.log.delete();
    stream.sent.delete();
    stream_b.sent.delete();
    stream.frames_total = 0;
    stream_b.frames_total = 0;
    stream.global_now = new();
    stream_b.global_now = stream.global_now;
    board = new();
    model_valid = 0;
    active_copy = 0;
    swap_count = 0;
    enable_at.delete();
    enable_to.delete();
    enable_data_at.delete();
    enable_timer_at.delete();
    irq_clear_at.delete();
    irq_clear_data_at.delete();
    irq_clear_lines.delete();
    resync_at.delete();
    resync_to.delete();
    resync_data_at.delete();
    limit_at.delete();
    limit_to.delete();
    status_reads.delete();
    status_mismatches.delete();
    sequence_word = 0;

    // A frame on each line and a read in the first cycle after reset
    begin
      int first[2] = '{-1, -1};
      kw_frame first_a;
      kw_frame first_b;
      kw_axil_req id_req = new();
      foreach (rest[i]) if (first[rest[i].frame.port] < 0) first[rest[i].frame.port] = i;
      if (first[0] < 0 || first[1] < 0) fail("stimulus: no copy left on a line for the first cycle after reset");
      first_a = new(rest[first[0]].frame);
      first_b = new(rest[first[1]].frame);
      first_a.earliest = 0;
      first_b.earliest = 0;
      stream.queue.push_back(first_a);
      stream_b.queue.push_back(first_b);
      rst_n <= 1'b1;
      @(posedge clk);
      id_req.addr = reg_addr(REG_ID);
      axil.rq.push_back(id_req);
      while (in_reset) @(posedge clk);
      while (!id_req.done) @(posedge clk);
      if (id_req.rdata != kw_reg_addr(REG_ID_VALUE, 0)) fail("ID read in the first cycle after reset");
      if (id_req.a_edge != first_ar_edge)
        fail($sformatf("first AXI4-Lite address accepted at %0d, arready first high at %0d", id_req.a_edge, first_ar_edge));
      if (stream.sent.size() == 0 || stream.sent[0].beat_edge[0] != first_ready_edge)
        fail($sformatf("line A frame not accepted in the first cycle after reset (tready high at %0d)", first_ready_edge));
      if (stream_b.sent.size() == 0 || stream_b.sent[0].beat_edge[0] != first_ready_edge)
        fail($sformatf("line B frame not accepted in the first cycle after reset (tready high at %0d)", first_ready_edge));
      $display("[tb] first transfers after reset at edge %0d on both lines", first_ready_edge);
    end
    while (!stream.idle() || !stream_b.idle()) @(posedge clk);

    // Line B is disabled after reset, so its frame was ignored; enable both and run the rest
    check_line_reset("after reset");
    expect_reg(REG_CTX_STATUS, 0, 0, "CTX_STATUS after reset");
    program_globals(feed.global_cfg);
    foreach (feed.inst_key[i]) cam_commit(i, feed.inst_key[i], 1'b1, 1'b0);
    begin
      kw_axil_req arm_req;
      copy_img[1] = img_a;
      arm(img_a.crc(), 0, arm_req);
    end
    line_write("SEQUENCE_FIELD", 32'(feed.option("sequence_field")));
    line_write("LINE_CTRL", 32'h3);
    begin
      longint base = edge_count + 32 - rest[0].frame.start;
      for (int i = 0; i < rest.size(); i++) begin
        kw_frame fr = new(rest[i].frame);
        fr.earliest = base + rest[i].frame.start;
        if (rest[i].frame.port == 0) stream.queue.push_back(fr);
        else stream_b.queue.push_back(fr);
      end
    end
    while (!stream.idle() || !stream_b.idle()) @(posedge clk);
    traffic_done = 1;
    drain();
    check_all("after reset");
  endtask

  // The line-down interrupt reaches irq once enabled, and clears with its status bits
  task automatic check_line_down_irq();
    bit [31:0] status;
    if (down_seen != 2'b11) fail($sformatf("stimulus: lines down %b, both expected", down_seen));
    if (irq !== 1'b0) fail("irq high with IRQ_ENABLE clear");
    reg_write(REG_IRQ_ENABLE, 0, 32'(1) << IrqLineDownB);
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq low with LINE_DOWN_B set and enabled");
    reg_write(REG_IRQ_STATUS, 0, 32'(1) << IrqLineDownA);
    reg_read(REG_IRQ_STATUS, 0, status);
    if (status[IrqLineDownB:IrqLineDownA] != 2'b10) fail($sformatf("IRQ_STATUS 0x%08h after clearing LINE_DOWN_A", status));
    reg_write(REG_IRQ_STATUS, 0, 32'(1) << IrqLineDownB);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq high after LINE_DOWN_B was cleared");
    reg_read(REG_IRQ_STATUS, 0, status);
    if (status[IrqLineDownB:IrqLineDownA] != 0) fail($sformatf("IRQ_STATUS 0x%08h after clearing both lines", status));
    reg_write(REG_IRQ_ENABLE, 0, 0);
    $display("[tb] line-down interrupt checked");
  endtask

  // Cover points of the merge, from the model's view of each frame
  function automatic void cover_merge_frame(kw_merge_frame mf);
    int verdict = -1;
    int drop = 0;
    if (mf.state == MERGE_IGNORED || !mf.dual) return;
    if (mf.verdict != MERGE_UNJUDGED) verdict = int'(mf.verdict);
    else if (!mf.numbered() && mf.beats() > 1 && (mf.buffered || mf.passes > 0)) verdict = 0;
    if (mf.overflow) drop = mf.buffered ? 2 : 1;
    else if (mf.received_drop) drop = 3;
    else if (mf.state == MERGE_DROPPED && mf.fcs_error && mf.verdict == MERGE_UNJUDGED && mf.numbered()) drop = 4;
    cover_line_frame(mf.line, verdict, mf.passes > 0 && !mf.played, mf.played, mf.cuts > 0,
                     mf.passes > 0 && !mf.received_drop && mf.verdict inside {MERGE_DUPLICATE, MERGE_STALE}, mf.delayed,
                     mf.overflow, drop);
    case (released_kind(mf))
      "judged new": cover_released_overflow(mf.line, 1);
      "cut at its verdict": cover_released_overflow(mf.line, 2);
      "dropped as already received": cover_released_overflow(mf.line, 3);
      default: ;
    endcase
  endfunction
