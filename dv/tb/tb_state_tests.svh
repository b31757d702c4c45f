// State commit tests

  // Read the state words of instrument i from the state RAM; an entry that is not valid reads as zero
  function automatic void backdoor_state(int unsigned i, output bit [63:0] words[StateWords]);
    bit [64*StateWords-1:0] row = dut.u_state.u_state_ram.memory[i];
    bit valid = dut.u_state.entry_valid_q[i];
    for (int w = 0; w < StateWords; w++) words[w] = valid ? row[64*w+:64] : '0;
  endfunction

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

  // Update ops of the types in use in the first model, which must include add and increment
  task automatic check_update_ops(string label);
    kw_ctx_cfg c;
    int unsigned uses[8] = '{default: 0};
    if (model.swaps.size() == 0) return;
    c = model.swaps[0].image.decode();
    for (int t = 0; t < Types; t++)
      if (feed.layouts[t].used) for (int w = 0; w < StateWords; w++) uses[c.upd_op[t][w]]++;
    $display("[tb] %s: update rules: %0d load, %0d add, %0d subtract, %0d increment, %0d clear", label, uses[1], uses[2],
             uses[3], uses[4], uses[5]);
    if (uses[2] == 0 || uses[4] == 0) board.error("the model has no add or no increment rule");
  endtask

  // Traffic with errored frames and live commits, then the state RAM and the records
  task automatic test_fcs_state();
    kw_image img_a;
    setup(1, img_a);
    traffic_done = 0;
    fork
      begin
        feed_frames();
        traffic_done = 1;
      end
      run_actions();
    join
    drain();
    check_state(test_name);
    check_all(test_name);
  endtask

  initial begin
    wait (dispatch);
    if (test_name == "fcs_state" || test_name == "fcs_state_cam") begin
      test_fcs_state();
      finish_test();
    end
  end
