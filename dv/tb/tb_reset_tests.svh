// Reset tests of tb_top

  longint reset_low_edge;
  longint reset_high_edge;

  // First edges after a reset at which each ready was sampled high
  longint ready_edge_s;
  longint ready_edge_aw;
  longint ready_edge_w;
  longint ready_edge_ar;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_edge_s  = -1;
      ready_edge_aw = -1;
      ready_edge_w  = -1;
      ready_edge_ar = -1;
    end else begin
      if (ready_edge_s < 0 && s_axis_tready === 1'b1) ready_edge_s = edge_count;
      if (ready_edge_aw < 0 && s_axil_awready === 1'b1) ready_edge_aw = edge_count;
      if (ready_edge_w < 0 && s_axil_wready === 1'b1) ready_edge_w = edge_count;
      if (ready_edge_ar < 0 && s_axil_arready === 1'b1) ready_edge_ar = edge_count;
    end
  end

  // Drive rst_n low between edges, so that exactly edges_low rising edges sample it low
  task automatic drive_reset(int unsigned edges_low, bit aligned = 0);
    if (!aligned) @(negedge clk);
    rst_n = 1'b0;
    reset_low_edge = edge_count;
    stream.abandon();
    stream.current = null;
    stream.queue.delete();
    axil.abandon();
    axil.hold_bready = 0;
    axil.hold_rready = 0;
    repeat (edges_low) @(negedge clk);
    rst_n = 1'b1;
    reset_high_edge = edge_count;
    $display("[tb] rst_n sampled low at edges %0d to %0d", reset_low_edge, reset_high_edge - 1);
  endtask

  string release_error;

  // Wait for the end of the internal reset and check its length. The readies rise at the third
  // edge at which rst_n is high, so they are first sampled high, and the first beat can be taken,
  // at the fourth. A late s_axis_tready fails the test at its end, so that the rest still runs.
  task automatic wait_release();
    while (in_reset) @(posedge clk);
    @(negedge clk);
    if (ready_edge_s != reset_high_edge + 3 && release_error == "") begin
      release_error = $sformatf("s_axis_tready first high at edge %0d, rst_n first sampled high at %0d", ready_edge_s,
                                reset_high_edge);
      $display("[tb] %s", release_error);
    end
  endtask

  // Check the records of the traffic before the reset and that nothing left after it
  task automatic check_before_reset(output kw_model first, output int unsigned in_flight);
    longint cut = reset_low_edge;
    int unsigned di = 0;
    first = model;
    first.run(stream.sent);
    foreach (first.errors[i]) $display("[model] %s", first.errors[i]);
    if (first.errors.size() > 0) fail({"model: ", first.errors[0]});
    board.compare(first.expected, monitor.dec, cut);
    if (board.errors.size() > 0) fail({"before reset: ", board.errors[0]});
    foreach (monitor.dec[i])
      if (monitor.dec[i].due >= cut) fail($sformatf("record at edge %0d, after rst_n fell at %0d", monitor.dec[i].due, cut));

    // Log copies before the reset are records in order, and none leaves after it
    foreach (monitor.log[i]) begin
      if (monitor.log[i].due >= cut)
        fail($sformatf("log record at edge %0d, after rst_n fell at %0d", monitor.log[i].due, cut));
      while (di < monitor.dec.size() && monitor.dec[di].rec != monitor.log[i].rec) di++;
      if (di == monitor.dec.size()) fail($sformatf("log record at edge %0d is no record", monitor.log[i].due));
    end

    // Decisions whose trigger beat was taken but whose record was due after the cut
    in_flight = 0;
    foreach (first.expected[i])
      if (first.expected[i].rec[1:0] == KIND_DECISION && first.expected[i].outcome_edge < cut &&
          first.expected[i].due >= cut)
        in_flight++;
    $display("[tb] %0d records before the reset checked, %0d decisions in flight discarded", board.checked, in_flight);
  endtask

  // Start a fresh view after reset; INST_ACT and both image copies are kept
  task automatic restart_view(kw_model previous);
    model = new();
    model.act_buy = previous.act_buy;
    model.act_sell = previous.act_sell;
    model.act_known = previous.act_known;
    foreach (previous.writes[i]) if (!previous.writes[i].is_cam) model.apply_write(previous.writes[i]);
    monitor.dec.delete();
    monitor.log.delete();
    stream.sent.delete();
    stream.fired.delete();
    stream.frames_total = 0;
    stream.global_now = new();
    stream_b.global_now = stream.global_now;
    board = new();
    model_valid = 0;
    active_copy = 0;
    swap_count = 0;
    arm_failures = 0;
  endtask

  // Registers after reset
  task automatic check_reset_state(bit with_counters);
    expect_reg(REG_CTX_STATUS, 0, 0, "CTX_STATUS after reset");
    expect_reg(REG_CTX_CRC_EXPECT, 0, 0, "CTX_CRC_EXPECT after reset");
    expect_reg(REG_CTX_SWAP_SEQ, 0, 0, "CTX_SWAP_SEQ after reset");
    expect_reg(REG_CTX_CRC_SEEN, 0, 0, "CTX_CRC_SEEN after reset");
    expect_reg(REG_IRQ_STATUS, 0, 0, "IRQ_STATUS after reset");
    expect_reg(REG_IRQ_ENABLE, 0, 0, "IRQ_ENABLE after reset");
    expect_reg(REG_FRAME_HDR, 0, 0, "FRAME_HDR after reset");
    expect_reg(REG_FRAME_LEN, 0, 32'h300, "FRAME_LEN after reset");
    expect_reg(REG_TYPE_OFFSET, 0, 2, "TYPE_OFFSET after reset");
    check_line_reset("after reset");
    for (int k = 0; k < Filters; k++) begin
      expect_reg(REG_FILTER_CFG, k, 0, "FILTER.CFG after reset");
      expect_reg(REG_FILTER_GROUP, k, 0, "FILTER.GROUP after reset");
    end
    if (with_counters)
      for (int n = 0; n < Counters; n++) begin
        expect_reg(REG_COUNTER_LO, n, 0, $sformatf("%s.LO after reset", counter_names[n]));
        expect_reg(REG_COUNTER_HI, n, 0, $sformatf("%s.HI after reset", counter_names[n]));
      end
    for (int i = 0; i < Instruments; i++) expect_reg(REG_CAM_CTRL, i, 0, "INST_CAM.CTRL after reset");
    if (irq !== 1'b0) fail("irq high after reset");
    $display("[tb] state after reset checked");
  endtask

  function automatic kw_frame frame_of_bytes(byte unsigned bytes[$], bit [63:0] timestamp);
    kw_frame_data data = new();
    data.bytes = new[bytes.size()];
    foreach (bytes[i]) data.bytes[i] = bytes[i];
    data.timestamp = timestamp;
    return make_frame(data);
  endfunction

  // Queue the frames of items [from, to)
  function automatic void queue_items(int unsigned from, int unsigned to);
    for (int i = from; i < to && i < items.size(); i++) begin
      if (items[i].frame == null) continue;
      stream.queue.push_back(make_frame(items[i].frame));
    end
  endfunction

  // After a reset: dropped as no model, then the tables, a load or the kept copies, and traffic
  task automatic resume_after_reset(int unsigned from, bit full_load, bit both_copies);
    kw_axil_req req;
    int unsigned cut = from + (items.size() - from) / 8;

    // Messages before the first swap are dropped
    program_globals(feed.global_cfg);
    foreach (feed.inst_key[i]) cam_commit(i, feed.inst_key[i], 1'b1, 1'b0);
    queue_items(from, cut);
    while (!stream.idle()) @(posedge clk);
    wait_cycles(40);

    // Arm copy 1, the shadow after reset, loaded again or as kept
    if (full_load) begin
      copy_known[1] = 0;
      load_shadow(new_ensemble("model_after_reset"));
    end else if (!copy_known[1]) fail("copy 1 was never loaded");
    arm(copy_img[1].crc(), 0, req);
    if (both_copies && copy_known[0]) arm(copy_img[0].crc(), 0, req);

    queue_items(cut, items.size());
    traffic_done = 1;
    drain();
    check_all("after reset");
  endtask

  // Nothing may leave after rst_n falls
  task automatic check_quiet_after(longint cut);
    foreach (monitor.dec[i]) if (monitor.dec[i].due >= cut) fail($sformatf("record at edge %0d after the reset", monitor.dec[i].due));
    foreach (monitor.log[i]) if (monitor.log[i].due >= cut) fail($sformatf("log record at edge %0d after the reset", monitor.log[i].due));
  endtask

  // Reset on an idle block after some traffic, then a full load
  task automatic test_reset_idle();
    kw_image img_a;
    int unsigned half = items.size() / 2;
    setup(1, img_a);
    queue_items(0, half / 2);
    drain();
    check_all("before reset");
    wait_cycles(50);
    drive_reset(rng.range(1, 8));
    wait_release();
    wait_cycles(40);
    check_quiet_after(reset_low_edge);
    restart_view(model);
    check_reset_state(1);
    resume_after_reset(half, 1, 0);
  endtask

  // Decisions whose trigger beat was taken at or before edge now and whose record is due after it
  function automatic int unsigned decisions_pending(longint now);
    kw_model probe = new();
    int unsigned pending = 0;
    probe.writes = model.writes;
    probe.swaps = model.swaps;
    probe.run(stream.sent);
    foreach (probe.expected[i])
      if (probe.expected[i].rec[1:0] == KIND_DECISION && probe.expected[i].outcome_edge <= now &&
          probe.expected[i].due > now + 1)
        pending++;
    return pending;
  endfunction

  // Reset with traffic, a scan, a drain, responses or a full log in progress
  task automatic test_reset_mid(string where);
    kw_image img_a;
    kw_image img_b;
    kw_model first;
    bit [31:0] status;
    int unsigned in_flight;
    int unsigned half = items.size() / 2;
    bit caught = 0;
    setup(1, img_a);
    if (where == "scan" || where == "drain") begin
      img_b = new_ensemble("model_b");
      load_shadow(img_b);
    end
    if (where == "log") log_hold = 1;
    queue_items(0, half);

    case (where)
      // Messages in flight
      "datagram": begin
        for (int tries = 0; tries < 20000 && !caught; tries++) begin
          @(negedge clk);
          if (stream.current != null && stream.beat >= 3 && tries % 3 == 0) caught = decisions_pending(edge_count - 1) >= 2;
        end
      end

      // A CRC scan after ARM
      "scan": begin
        wait_cycles(rng.range(20, 200));
        reg_write(REG_CTX_CRC_EXPECT, 0, img_b.crc());
        reg_write(REG_CTX_ARM, 0, 1);
        wait_cycles(rng.range(10, 800));
        reg_read(REG_CTX_STATUS, 0, status);
        caught = status[1:0] == CTX_SCANNING;
      end

      // A swap draining behind a long message
      "drain": begin
        for (int tries = 0; tries < 16 && !caught; tries++) begin
          int unsigned shadow = 1 - active_copy;
          bit [31:0] swap_seq;
          if (stream.queue.size() < 20) queue_items(0, half);
          wait_cycles(rng.range(0, 300));
          reg_write(REG_CTX_CRC_EXPECT, 0, copy_img[shadow].crc());
          reg_write(REG_CTX_ARM, 0, 1);
          wait_state_not(CTX_SCANNING, status);
          if (status[5]) fail($sformatf("ARM failed with code %0d", status[11:8]));
          reg_read(REG_CTX_SWAP_SEQ, 0, swap_seq);
          begin
            kw_swap_point sp = new();
            sp.seq = swap_seq[28:0];
            sp.ctx = shadow;
            sp.image = copy_img[shadow];
            model.swaps.push_back(sp);
          end
          active_copy = shadow;
          model_valid = 1;
          swap_count++;
          reg_read(REG_CTX_STATUS, 0, status);
          caught = status[1:0] == CTX_DRAINING;
          $display("[tb] swap %0d at seq %0d, state %0d after it", tries, swap_seq[28:0], status[1:0]);
          if (!caught) while (status[1:0] != CTX_IDLE) wait_state_not(CTX_DRAINING, status);
        end
      end

      // A write response and a read response held back by bready and rready
      "axil": begin
        kw_axil_req wr = new();
        kw_axil_req rd = new();
        wait_cycles(rng.range(50, 400));
        axil.hold_bready = 1;
        wr.write = 1;
        wr.addr = reg_addr(REG_IRQ_ENABLE);
        wr.data = 32'hF;
        wr.strb = 4'hF;
        axil.wq.push_back(wr);
        while (s_axil_bvalid !== 1'b1) @(negedge clk);
        axil.hold_rready = 1;
        rd.addr = reg_addr(REG_CTX_STATUS);
        axil.rq.push_back(rd);
        while (s_axil_rvalid !== 1'b1) @(negedge clk);
        wait_cycles(rng.range(0, 5));
        @(negedge clk);
        caught = s_axil_bvalid === 1'b1 && s_axil_rvalid === 1'b1 && irq === 1'b1;
      end

      // The log FIFO full behind a low m_log_tready
      "log": begin
        while (monitor.dec.size() < Cfg.log_depth + 4) @(negedge clk);
        caught = 1;
      end

      // The middle of a frame
      default: begin
        while (!(stream.current != null && stream.beat > 0 && stream.frames_total > 4)) @(negedge clk);
        caught = 1;
      end
    endcase
    if (!caught) fail($sformatf("the stimulus never reached the case '%s' before the reset", where));

    drive_reset(rng.range(1, 8), where == "datagram" || where == "axil" || where == "log" || where == "frame");
    if (where == "log") begin
      // Keep m_log_tready low after the reset; the FIFO must be empty
      wait_release();
      repeat (30) begin
        @(posedge clk);
        if (m_log_tvalid === 1'b1) fail("m_log_tvalid high after reset with no new record");
      end
      log_hold = 0;
    end
    wait_release();
    wait_cycles(40);
    check_before_reset(first, in_flight);
    if (where == "datagram" && in_flight == 0) fail("no decision was in flight at the reset");
    restart_view(first);
    check_reset_state(1);
    resume_after_reset(half, 0, where == "scan" || where == "drain");
  endtask

  // Messages accepted from a frame on its own, under the feed's framing
  function automatic int unsigned messages_in(byte unsigned bytes[$]);
    kw_model probe = new();
    kw_frame fr = frame_of_bytes(bytes, 0);
    fr.beats_sent = fr.beats();
    foreach (fr.beat_edge[i]) fr.beat_edge[i] = i;
    fr.global_cfg = feed.global_cfg;
    probe.process_frame(fr);
    return probe.count[CNT_MSG_ACCEPTED];
  endfunction

  // The remainder of a cut frame is the first frame after reset
  task automatic test_reset_frame();
    kw_image img_a;
    kw_model first;
    kw_frame outer;
    byte unsigned bytes[$];
    byte unsigned inner[$];
    int unsigned in_flight;
    int unsigned half = items.size() / 2;
    int unsigned lead = rng.range(1, 3);
    int unsigned pick = half;
    setup(1, img_a);
    queue_items(0, half / 2);

    // Lead beats of filler, then a whole frame of the list that carries messages
    forever begin
      if (pick >= items.size()) fail("no frame with messages in the second half of the list");
      if (items[pick].frame != null && !items[pick].frame.fcs) begin
        inner.delete();
        foreach (items[pick].frame.bytes[i]) inner.push_back(items[pick].frame.bytes[i]);
        if (messages_in(inner) > 0) break;
      end
      pick++;
    end
    for (int i = 0; i < BeatBytes * lead; i++) bytes.push_back(8'(rng.next()));
    foreach (inner[i]) bytes.push_back(inner[i]);
    outer = frame_of_bytes(bytes, rng.next());
    stream.queue.push_back(outer);

    // Cut the frame once its lead beats are taken
    while (!(stream.current == outer && stream.valid && outer.beats_sent + 1 == lead)) @(negedge clk);
    drive_reset(rng.range(1, 8));
    if (outer.beats_sent != lead) fail($sformatf("frame cut after %0d beats, meant %0d", outer.beats_sent, lead));
    $display("[tb] frame cut after %0d beats, the rest follows the reset as a frame", lead);

    wait_release();
    wait_cycles(40);
    check_before_reset(first, in_flight);
    restart_view(first);
    check_reset_state(1);

    // Tables and the kept copy, then the remainder as the first beats after reset
    program_globals(feed.global_cfg);
    foreach (feed.inst_key[i]) cam_commit(i, feed.inst_key[i], 1'b1, 1'b0);
    begin
      kw_axil_req req;
      arm(copy_img[1].crc(), 0, req);
    end
    stream.queue.push_back(frame_of_bytes(inner, rng.next()));
    queue_items(pick + 1, items.size());
    traffic_done = 1;
    drain();
    if (stream.sent[0].data.bytes.size() != inner.size()) fail("the remainder was not the first frame sent");
    check_all("after reset");
  endtask

  // Transfers in the first cycle after reset on s_axis and on every AXI4-Lite channel
  task automatic test_reset_first_cycle();
    kw_image img_a;
    int unsigned next_item = 0;
    setup(1, img_a);
    for (int round = 0; round < 3; round++) begin
      kw_axil_req req = new();
      kw_frame fr;
      bit [31:0] value = 32'(rng.next());
      int unsigned k = rng.below(Filters);
      wait_cycles(rng.range(5, 50));
      drive_reset(rng.range(1, 6));
      restart_view(model);

      // Requests and a frame waiting from the edge after rst_n rises
      while (items[next_item].frame == null) next_item++;
      fr = make_frame(items[next_item].frame);
      fr.data.gap = 0;
      next_item++;
      stream.queue.push_back(fr);
      case (round)
        0: begin
          req.write = 1;
          req.addr = reg_addr(REG_FILTER_GROUP, k);
          req.data = value;
          req.strb = 4'hF;
          axil.wq.push_back(req);
        end
        1: begin
          req.write = 1;
          req.addr = reg_addr(REG_FILTER_GROUP, k);
          req.data = value;
          req.strb = 4'hF;
          req.addr_delay = 6;
          axil.wq.push_back(req);
        end
        default: begin
          req.addr = reg_addr(REG_FRAME_LEN);
          axil.rq.push_back(req);
        end
      endcase
      wait_release();
      while (!req.done) @(posedge clk);
      @(negedge clk);

      // Every handshake at the first edge its ready was high
      if (fr.beats_sent == 0 || fr.beat_edge[0] != ready_edge_s)
        fail($sformatf("round %0d: first beat at edge %0d, s_axis_tready first high at %0d", round,
                       fr.beats_sent > 0 ? fr.beat_edge[0] : -1, ready_edge_s));
      if (round < 2) begin
        if (req.w_edge != ready_edge_w)
          fail($sformatf("round %0d: write data at edge %0d, wready first high at %0d", round, req.w_edge,
                         ready_edge_w));
        if (round == 0 && req.a_edge != ready_edge_aw)
          fail($sformatf("round 0: write address at edge %0d, awready first high at %0d", req.a_edge,
                         ready_edge_aw));
        if (round == 1 && req.a_edge <= req.w_edge)
          fail($sformatf("round 1: write address at edge %0d, not after its data at %0d", req.a_edge, req.w_edge));
        if (req.resp != 2'b00) fail($sformatf("round %0d: write response %0d", round, req.resp));
        expect_reg(REG_FILTER_GROUP, k, value, "FILTER.GROUP written in the first cycle after reset");
      end else begin
        if (req.a_edge != ready_edge_ar)
          fail($sformatf("round 2: read address at edge %0d, arready first high at %0d", req.a_edge, ready_edge_ar));
        if (req.resp != 2'b00 || req.rdata != 32'h300)
          fail($sformatf("round 2: read response %0d data 0x%08h", req.resp, req.rdata));
      end
      $display("[tb] round %0d: rst_n high from edge %0d, first beat at %0d, address at %0d, data at %0d", round,
               reset_high_edge, fr.beat_edge[0], req.a_edge, round < 2 ? req.w_edge : req.b_edge);

      // The frame counts as one frame under the reset framing and filters
      while (!stream.idle()) @(posedge clk);
      wait_cycles(40);
      check_all($sformatf("round %0d", round));
      if (model.count[CNT_RX_FRAMES] != 1) fail("the first frame after reset is not one frame");
    end
    drive_reset(2);
    restart_view(model);
    wait_release();
    wait_cycles(10);
    check_reset_state(1);
    resume_after_reset(items.size() / 2, 0, 0);
  endtask

  // A reset of one edge, and second resets one and two edges after a release
  task automatic test_reset_pulse();
    kw_image img_a;
    kw_model first;
    int unsigned in_flight;
    int unsigned quarter = items.size() / 4;
    int unsigned next_item = quarter;
    setup(1, img_a);
    queue_items(0, quarter);
    while (!(stream.current != null && stream.beat > 0)) @(negedge clk);
    drive_reset(1, 1);
    wait_release();
    wait_cycles(40);
    check_before_reset(first, in_flight);
    restart_view(first);
    check_reset_state(1);

    for (int gap = 1; gap <= 2; gap++) begin
      kw_axil_req req = new();
      kw_frame fr;
      while (items[next_item].frame == null) next_item++;
      fr = make_frame(items[next_item].frame);
      fr.data.gap = 0;
      next_item++;
      drive_reset(3);
      req.addr = reg_addr(REG_ID);
      axil.rq.push_back(req);
      stream.queue.push_back(fr);

      // rst_n falls again after gap rising edges, with the requests waiting
      repeat (gap) @(negedge clk);
      rst_n = 1'b0;
      reset_low_edge = edge_count;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      reset_high_edge = edge_count;
      $display("[tb] rst_n high for %0d edges, then low again until edge %0d", gap, reset_high_edge - 1);
      wait_release();
      while (!req.done) @(posedge clk);
      @(negedge clk);
      if (req.a_edge != ready_edge_ar || req.a_edge < reset_high_edge + 2)
        fail($sformatf("read address at edge %0d, arready first high at %0d, rst_n high from %0d", req.a_edge,
                       ready_edge_ar, reset_high_edge));
      if (req.rdata != kw_reg_addr(REG_ID_VALUE, 0)) fail("ID read after a double reset");
      if (fr.beats_sent == 0 || fr.beat_edge[0] != ready_edge_s)
        fail("first beat not taken at the first ready edge after a double reset");
      while (!stream.idle()) @(posedge clk);
      wait_cycles(40);
      restart_view(model);
    end
    drive_reset(1);
    restart_view(model);
    wait_release();
    wait_cycles(10);
    check_reset_state(1);
    resume_after_reset(next_item, 0, 0);
  endtask

  // Edges from the AXI4-Lite handshake of a write to the end of its execution cycle, the cycle in
  // which the INST_ACT write port or the shadow write bus carries it
  localparam int unsigned ActExecuteEdges = 3;
  localparam int unsigned ShadowExecuteEdges = 4;

  // Post a write and lower rst_n between edges, so that the first edge that samples it low is
  // offset edges after the end of the write's execution cycle. The write is left open.
  task automatic write_into_reset(bit [17:0] addr, bit [31:0] data, int unsigned execute_edges, int offset,
                                  output longint execute_end);
    kw_axil_req req = new();
    longint handshake;
    req.write = 1;
    req.addr = addr;
    req.data = data;
    req.strb = 4'hF;
    axil.wq.push_back(req);
    do @(negedge clk); while (!(req.addr_done && req.data_done));
    handshake = req.a_edge > req.w_edge ? req.a_edge : req.w_edge;
    execute_end = handshake + execute_edges;
    while (edge_count < execute_end + offset) @(negedge clk);
    if (edge_count != execute_end + offset || req.done)
      fail($sformatf("write to 0x%05h: handshake at edge %0d, rst_n meant to fall before edge %0d, now before %0d",
                     addr, handshake, execute_end + offset, edge_count));
    drive_reset(rng.range(1, 4), 1);
  endtask

  // INST_ACT entry k holds the pair written or the pair it held, and every other entry is unchanged
  task automatic check_act_kept(int unsigned k, int old_buy, int old_sell, int new_buy, int new_sell,
                                output bit written);
    bit [31:0] buy;
    bit [31:0] sell;
    written = 0;
    for (int i = 0; i < Instruments; i++) begin
      reg_read(REG_ACT_BUY, i, buy);
      reg_read(REG_ACT_SELL, i, sell);
      if (i == k && buy == 32'(new_buy) && sell == 32'(new_sell)) written = 1;
      else if (i == k && (buy != 32'(old_buy) || sell != 32'(old_sell)))
        fail($sformatf("INST_ACT[%0d] after reset: buy %0d sell %0d, neither the old pair %0d %0d nor the new %0d %0d",
                       k, $signed(buy), $signed(sell), old_buy, old_sell, new_buy, new_sell));
      else if (i != k && (buy != 32'(model.act_buy[i]) || sell != 32'(model.act_sell[i])))
        fail($sformatf("INST_ACT[%0d] changed by a reset during a write to entry %0d: buy %0d sell %0d, expected %0d %0d",
                       i, k, $signed(buy), $signed(sell), model.act_buy[i], model.act_sell[i]));
    end
  endtask

  // Shadow word w holds the value written or the value it held, and its neighbours are unchanged
  task automatic check_shadow_kept(int unsigned w, bit [31:0] old_word, bit [31:0] new_word, output bit written);
    bit [31:0] data;
    written = 0;
    for (int n = int'(w) - 2; n <= int'(w) + 2; n++) begin
      if (n < 0 || n >= ImageWords || kw_image::mask(n) == 0) continue;
      reg_read(REG_SHADOW, n, data);
      if (n == w && data == (new_word & kw_image::mask(w))) written = 1;
      else if (n == w && data != (old_word & kw_image::mask(w)))
        fail($sformatf("SHADOW word %0d after reset: 0x%08h, neither the old 0x%08h nor the new 0x%08h", w, data,
                       old_word & kw_image::mask(w), new_word & kw_image::mask(w)));
      else if (n != w && data != (copy_img[1].word[n] & kw_image::mask(n)))
        fail($sformatf("SHADOW word %0d changed by a reset during a write to word %0d: 0x%08h, expected 0x%08h", n, w,
                       data, copy_img[1].word[n] & kw_image::mask(n)));
    end
  endtask

  // Writes to INST_ACT and SHADOW left open by a reset in mid-traffic, with rst_n falling one cycle
  // before, within and one cycle after their execution cycle. Copy 0 holds the live model, so that
  // copy 1 is the shadow before and after each reset, and each round arms both copies, whose CRC
  // scans find a word written anywhere else.
  task automatic test_reset_live_write();
    int unsigned span = items.size() / 16 + 1;
    int unsigned next_item = 0;
    int unsigned outcomes[2][2];
    kw_axil_req req;
    $display("[tb] live writes into a reset");

    // Start from a reset, so that the model of each round sees only the traffic since the last one
    drive_reset(2);
    wait_release();
    wait_cycles(10);
    restart_view(model);

    for (int round = 0; round < 6; round++) begin
      bit shadow_round = round >= 3;
      int offset = int'(round % 3) - 1;
      longint execute_end;
      kw_model first;
      int unsigned in_flight;
      int unsigned k;
      int unsigned w;
      bit [31:0] old_buy;
      bit [31:0] old_sell;
      int new_buy;
      int new_sell;
      bit [31:0] old_word;
      bit [31:0] new_word;
      bit written;
      int unsigned waited = 0;

      // Tables, then both copies armed, the live model in copy 0 last
      program_globals(feed.global_cfg);
      foreach (feed.inst_key[i]) cam_commit(i, feed.inst_key[i], 1'b1, 1'b0);
      arm(copy_img[1].crc(), 0, req);
      if (!copy_known[0]) load_shadow(new_ensemble("model_live"));
      arm(copy_img[0].crc(), 0, req);

      // Traffic in flight, then the write
      for (int n = 0; n < 4 * span && stream.queue.size() < span; n++) begin
        queue_items(next_item, next_item + 1);
        next_item = (next_item + 1) % items.size();
      end
      while (!(stream.current != null && stream.beat > 0)) begin
        @(negedge clk);
        if (++waited > 100000) fail("no frame in flight for the live write");
      end
      if (shadow_round) begin
        do w = rng.range(1, ImageWords - 1); while (kw_image::mask(w) == 0);
        old_word = copy_img[1].word[w];
        do new_word = 32'(rng.next()); while ((new_word & kw_image::mask(w)) == 0 ||
                                              (new_word & kw_image::mask(w)) == (old_word & kw_image::mask(w)));
        write_into_reset(reg_addr(REG_SHADOW, w), new_word, ShadowExecuteEdges, offset, execute_end);
      end else begin
        k = rng.range(1, Instruments - 1);
        reg_read(REG_ACT_BUY, k, old_buy);
        reg_read(REG_ACT_SELL, k, old_sell);
        do new_buy = rng.range(1, 200000); while (32'(new_buy) == old_buy);
        do new_sell = -rng.range(1, 200000); while (32'(new_sell) == old_sell);
        reg_write(REG_ACT_BUY, k, 32'(new_buy));
        write_into_reset(reg_addr(REG_ACT_SELL, k), 32'(new_sell), ActExecuteEdges, offset, execute_end);
      end

      // Records before the reset, then the entry or word and its neighbours
      wait_release();
      wait_cycles(40);
      check_before_reset(first, in_flight);
      restart_view(first);
      if (shadow_round) begin
        check_shadow_kept(w, old_word, new_word, written);
        if (written) begin
          reg_write(REG_SHADOW, w, old_word);
          expect_reg(REG_SHADOW, w, old_word & kw_image::mask(w), "SHADOW word restored after the reset");
        end
      end else begin
        check_act_kept(k, $signed(old_buy), $signed(old_sell), new_buy, new_sell, written);
        if (written) act_write(k, $signed(old_buy), $signed(old_sell));
      end
      outcomes[shadow_round][written]++;
      $display("[tb] round %0d: %s write, rst_n low from edge %0d, %0d cycles from its execution cycle: %s", round,
               shadow_round ? $sformatf("SHADOW word %0d", w) : $sformatf("INST_ACT[%0d] SELL", k), reset_low_edge,
               offset, written ? "taken" : "not taken");
    end
    $display("[tb] live writes: INST_ACT %0d taken, %0d not; SHADOW %0d taken, %0d not", outcomes[0][1],
             outcomes[0][0], outcomes[1][1], outcomes[1][0]);

    check_reset_state(1);
    resume_after_reset(items.size() / 2, 0, 1);
  endtask
