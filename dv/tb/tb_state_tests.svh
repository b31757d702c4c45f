// State commit tests

  // Read the state words of instrument i from the state RAM; an entry that is not valid reads as zero
`ifdef KW_NETLIST
  // The gate-level netlist keeps neither the RAM array nor the valid flags by name
  function automatic void backdoor_state(int unsigned i, output bit [63:0] words[StateWords]);
    words = '{default: '0};
    $fatal(1, "backdoor_state: instrument %0d, the state RAM cannot be read in the netlist", i);
  endfunction
`else
  function automatic void backdoor_state(int unsigned i, output bit [63:0] words[StateWords]);
    bit [64*StateWords-1:0] row = dut.u_state.u_state_ram.memory[i];
    bit valid = dut.u_state.entry_valid_q[i];
    for (int w = 0; w < StateWords; w++) words[w] = valid ? row[64*w+:64] : '0;
  endfunction
`endif

  // Compare every instrument's state words with a second model run over the frames sent, or with
  // two lines over the copies accepted into the merged stream, so that a state difference is
  // reported ahead of the records it changes
  task automatic check_state(string label);
    kw_model probe = new();
    int unsigned differ = 0;
    int unsigned nonzero = 0;
    probe.writes = model.writes;
    probe.swaps = model.swaps;
    cover_muted = 1;
    if (two_lines) begin
      probe.skip_rx = 1;
      probe.run(merged_copies);
    end else probe.run(stream.sent);

    // Apply the commits that no later lookup has brought in
    while (probe.write_ptr < probe.writes.size()) begin
      probe.apply_write(probe.writes[probe.write_ptr]);
      probe.write_ptr++;
    end
    cover_muted = 0;
    foreach (probe.errors[i]) $display("[model] %s", probe.errors[i]);
    if (probe.errors.size() > 0) fail({"model: ", probe.errors[0]});
    for (int i = 0; i < Instruments; i++) begin
      bit [63:0] seen[StateWords];
      bit same = 1;
      backdoor_state(i, seen);
      for (int w = 0; w < StateWords; w++) begin
        if (probe.state[i][w] != 0) nonzero++;
        if (seen[w] === probe.state[i][w]) continue;
        if (same && differ < 10)
          $display("[tb] state of instrument %0d word %0d is 0x%016h, expected 0x%016h", i, w, seen[w], probe.state[i][w]);
        same = 0;
      end
      if (!same) differ++;
    end
    if (differ > 0) board.error($sformatf("state of %0d instruments differs from the model", differ));
    $display("[tb] %s: state of %0d instruments compared, %0d differ, %0d nonzero words expected", label, Instruments,
             differ, nonzero);
    $display("[tb] %s: held updates %0d applied at a good last beat, %0d dropped at an errored one (%0d would have changed the state), %0d dropped for a CAM commit after the message ended",
             label, probe.held_committed, probe.held_discarded, probe.fcs_lost_updates, probe.late_discards);
    check_update_ops(label);
    if (probe.fcs_lost_updates == 0) board.error("no update of an errored frame would have changed the state");
    if (probe.count[CNT_RETRACTS] == 0) board.error("no errored frame had a record retracted");
    if (probe.count[CNT_DROP_FCS] == 0) board.error("no errored frame had an outcome suppressed");
    if (test_name == "fcs_state_cam" && probe.late_discards == 0)
      board.error("no CAM commit discarded an update after its message had ended");
  endtask

  // Update ops of the types in use in the first model, which must include add and increment. The
  // fixed rules of the edge types do not count.
  task automatic check_update_ops(string label);
    kw_ctx_cfg c;
    int unsigned uses[8] = '{default: 0};
    if (model.swaps.size() == 0) return;
    c = model.swaps[0].image.decode();
    for (int t = 0; t < Types; t++) begin
      if (!feed.layouts[t].used || t == feed.option("edge_writer", -1) || t == feed.option("edge_reader", -1)) continue;
      for (int w = 0; w < StateWords; w++) uses[c.upd_op[t][w]]++;
    end
    $display("[tb] %s: update rules: %0d load, %0d add, %0d subtract, %0d increment, %0d clear", label, uses[1], uses[2],
             uses[3], uses[4], uses[5]);
    if (uses[2] == 0 || uses[4] == 0) board.error("the model has no add or no increment rule");
  endtask

  // Commits placed on an edge of a later message's lookup, by side (0 before, 1 after)
  int unsigned edge_placed[2];
  int unsigned edge_exact[2];

  // Response latency of a commit on a quiet line, to an entry that no message uses
  task automatic commit_latency(output int unsigned latency);
    kw_action act = new();
    kw_axil_req req;
    act.kind = "cam";
    while (feed.inst_key.exists(act.index)) act.index++;
    live_stage(act);
    req = live_commit(act, 0, 0);
    live_log(act, req);
    latency = int'(req.b_edge - req.accept_edge());
    $display("[tb] INST_CAM.CTRL response %0d edges after address and data", latency);
  endtask

  // Pin the frame's start and issue its commit so that the data lands at w = k + 8 (the message
  // looks up before the commit) or the response at b = k - 8 (after it), k being the edge of the
  // message's key beat
  task automatic place_edge_commit(kw_frame_data fd, int unsigned latency);
    kw_action act = fd.edge_commit;
    bit after = act.edge_after;
    int unsigned base[$];
    int unsigned len[$];
    kw_frame fr;
    kw_axil_req req;
    longint start;
    longint k;
    longint target;
    frame_messages(fd, base, len);
    if (act.edge_message < 0 || act.edge_message >= base.size())
      fail($sformatf("frame line %0d: no message %0d for its commit", fd.line, act.edge_message));
    live_stage(act);
    start = edge_count + 100;
    fr = new(fd);
    fd.gap = 0;
    fr.earliest = start;
    k = start + longint'(key_beat_of(fd, base[act.edge_message]));
    target = after ? k - 8 : k + 8;
    stream.queue.push_back(fr);
    before_edge(after ? target - longint'(latency) - 1 : target - 1, "edge commit issue");
    req = live_commit(act, 0, 0);
    live_log(act, req);
    edge_placed[after]++;
    if ((after ? req.b_edge : req.w_edge) == target) edge_exact[after]++;
    $display("[tb] frame line %0d: commit of entry %0d (clear %0d), data at %0d, response at %0d, message %0d key beat at %0d, %s",
             fd.line, act.index, act.clear, req.w_edge, req.b_edge, act.edge_message, k,
             after ? "b = k - 8" : "w = k + 8");
  endtask

  // Feed the frames in order. A frame with a placed commit waits for a quiet line.
  task automatic feed_state_frames();
    int latency = -1;
    foreach (items[i]) begin
      kw_frame_data fd = items[i].frame;
      if (items[i].framing != null) begin
        while (!stream.idle()) @(posedge clk);
        wait_cycles(4);
        program_globals(items[i].framing);
        continue;
      end
      if (fd.edge_commit == null) begin
        while (stream.queue.size() > queue_limit) @(posedge clk);
        stream.queue.push_back(make_frame(fd));
        continue;
      end
      while (!stream.idle() || stream.fired.size() > 0 || action_running || !axil.idle()) @(posedge clk);
      if (latency < 0) begin
        int unsigned measured;
        commit_latency(measured);
        latency = int'(measured);
      end
      place_edge_commit(fd, latency);
    end
    while (!stream.idle()) @(posedge clk);
  endtask

  // The message of each placed commit must look up on its side, and on each side some lookup must
  // give a record that the other side would change
  task automatic check_edge_reads(string label);
    kw_model probe = new();
    int unsigned reads[2] = '{0, 0};
    int unsigned matters[2] = '{0, 0};
    int unsigned wrong = 0;
    probe.writes = model.writes;
    probe.swaps = model.swaps;
    cover_muted = 1;
    probe.run(stream.sent);
    cover_muted = 0;
    foreach (stream.sent[i]) begin
      kw_action act = stream.sent[i].data.edge_commit;
      int n = 0;
      if (act == null) continue;
      foreach (probe.accepted[j]) begin
        if (probe.accepted[j].frame_number != stream.sent[i].number) continue;
        if (n == act.edge_message) begin
          kw_read_side_e want = act.edge_after ? READ_AFTER_COMMIT : READ_BEFORE_COMMIT;
          if (probe.accepted[j].read_side != want) begin
            wrong++;
            $display("[tb] seq %0d of frame line %0d reads as %s, expected %s", probe.accepted[j].rec[63:35],
                     stream.sent[i].data.line, probe.accepted[j].read_side.name(), want.name());
          end else begin
            reads[act.edge_after]++;
            if (probe.accepted[j].read_side_matters) matters[act.edge_after]++;
          end
        end
        n++;
      end
    end
    $display("[tb] %s: commits at w = k + 8: %0d placed, %0d exact, %0d later messages read the pending update, %0d records changed by it",
             label, edge_placed[0], edge_exact[0], reads[0], matters[0]);
    $display("[tb] %s: commits at b = k - 8: %0d placed, %0d exact, %0d later messages read without the update, %0d records changed by it",
             label, edge_placed[1], edge_exact[1], reads[1], matters[1]);
    for (int side = 0; side < 2; side++) begin
      if (edge_placed[side] == 0 || edge_exact[side] != edge_placed[side])
        board.error($sformatf("%0d of %0d commits landed exactly at %s", edge_exact[side], edge_placed[side],
                              side == 1 ? "b = k - 8" : "w = k + 8"));
      if (matters[side] == 0)
        board.error($sformatf("no later message whose record depends on it read %s the commit",
                              side == 1 ? "after" : "before"));
    end
    if (wrong > 0) board.error($sformatf("%0d later messages did not read on the side of their commit", wrong));
  endtask

  // Traffic with errored frames and live commits, then the state RAM and the records
  task automatic test_fcs_state();
    kw_image img_a;
    setup(1, img_a);
    traffic_done = 0;
    fork
      begin
        if (test_name == "fcs_state_cam") feed_state_frames();
        else feed_frames();
        traffic_done = 1;
      end
      run_actions();
    join
    drain();
    check_state(test_name);
    if (test_name == "fcs_state_cam") check_edge_reads(test_name);
    check_all(test_name);
  endtask

  initial begin
    wait (dispatch);
    if (test_name == "fcs_state" || test_name == "fcs_state_cam") begin
      test_fcs_state();
      finish_test();
    end
  end
