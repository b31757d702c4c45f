// AXI4-Lite handshake and ARM pool tests of tb_top

  // Writes logged per address, for the values that reads may return
  kw_axil_req axil_log[bit [17:0]][$];
  bit [31:0] axil_initial[bit [17:0]];
  int unsigned axil_free_reads;

  function automatic bit [31:0] rw_mask(bit [17:0] addr);
    if (addr >= reg_addr(REG_SHADOW, 0)) return kw_image::mask((addr - reg_addr(REG_SHADOW, 0)) / 4);
    return 32'hFFFF_FFFF;
  endfunction

  // A read must return the last write whose response came at or before its address, or a later
  // write whose address and data were taken before its data
  function automatic string read_verdict(kw_axil_req rd);
    bit [31:0] allowed[$];
    bit [31:0] mask = rw_mask(rd.addr);
    kw_axil_req writes[$];
    string history = "";
    if (axil_log.exists(rd.addr)) writes = axil_log[rd.addr];
    allowed.push_back(axil_initial[rd.addr]);
    foreach (writes[i]) begin
      if (!writes[i].done || writes[i].resp != 2'b00) continue;
      if (writes[i].b_edge <= rd.a_edge) begin
        allowed.delete();
        allowed.push_back(writes[i].data & mask);
      end else if (writes[i].accept_edge() < rd.b_edge) allowed.push_back(writes[i].data & mask);
      if (writes[i].b_edge + 64 > rd.a_edge && writes[i].accept_edge() < rd.b_edge + 64)
        history = {history, $sformatf("\n  write 0x%08h address %0d data %0d response %0d", writes[i].data,
                                      writes[i].a_edge, writes[i].w_edge, writes[i].b_edge)};
    end
    if (allowed.size() > 1) axil_free_reads++;
    foreach (allowed[i]) if (allowed[i] == rd.rdata) return "";
    return $sformatf("read of 0x%05h (address at %0d, data at %0d) returned 0x%08h, expected 0x%08h%s", rd.addr,
                     rd.a_edge, rd.b_edge, rd.rdata, allowed[0], history);
  endfunction

  function automatic kw_axil_req post_write(bit [17:0] addr, bit [31:0] data, int unsigned addr_delay = 0,
                                            int unsigned data_delay = 0);
    kw_axil_req req = new();
    req.write = 1;
    req.addr = addr;
    req.data = data;
    req.strb = 4'hF;
    req.addr_delay = addr_delay;
    req.data_delay = data_delay;
    axil.wq.push_back(req);
    axil_log[addr].push_back(req);
    return req;
  endfunction

  function automatic kw_axil_req post_read(bit [17:0] addr, int unsigned addr_delay = 0);
    kw_axil_req req = new();
    req.addr = addr;
    req.addr_delay = addr_delay;
    axil.rq.push_back(req);
    return req;
  endfunction

  // Wait for requests and check responses and read values
  task automatic settle(kw_axil_req reqs[$], string what);
    foreach (reqs[i]) while (!reqs[i].done) @(posedge clk);
    foreach (reqs[i]) begin
      if (reqs[i].resp != 2'b00)
        fail($sformatf("%s: %s of 0x%05h got response %0d", what, reqs[i].write ? "write" : "read", reqs[i].addr,
                       reqs[i].resp));
      if (!reqs[i].write) begin
        string verdict = read_verdict(reqs[i]);
        if (verdict != "") fail({what, ": ", verdict});
      end
    end
    // Write responses in order
    for (int i = 1; i < reqs.size(); i++)
      foreach (reqs[j])
        if (j < i && reqs[i].write && reqs[j].write && reqs[i].b_edge <= reqs[j].b_edge)
          fail($sformatf("%s: write responses out of order", what));
  endtask

  function automatic int unsigned short_delay();
    case (rng.below(6))
      0: return 1;
      1: return 2;
      2: return rng.range(3, 8);
      default: return 0;
    endcase
  endfunction

  // Handshakes with random stalls, delays and several requests in flight
  task automatic axil_random_phase(int unsigned ops);
    bit [17:0] addrs[$];
    kw_axil_req reqs[$];
    for (int k = 0; k < Filters; k++) addrs.push_back(reg_addr(REG_FILTER_GROUP, k));
    while (addrs.size() < 24) begin
      int unsigned w = rng.below(ImageWords);
      if (kw_image::mask(w) != 0) addrs.push_back(reg_addr(REG_SHADOW, w));
    end

    // Known values first
    foreach (addrs[i]) begin
      kw_axil_req req;
      bit [31:0] value = 32'(rng.next());
      axil_write(addrs[i], value, req);
      if (req.resp != 2'b00) fail("seeding write refused");
      axil_initial[addrs[i]] = value & rw_mask(addrs[i]);
    end
    copy_known[1-active_copy] = 0;

    axil.rng = rng;
    axil.stall_pct = 25;
    axil.stall_max = 30;
    axil.max_writes = 3;
    axil.max_reads = 3;
    for (int n = 0; n < ops; n++) begin
      bit [17:0] addr = addrs[rng.below(addrs.size())];
      if (rng.chance(50)) reqs.push_back(post_write(addr, 32'(rng.next()), short_delay(), short_delay()));
      else reqs.push_back(post_read(addr, short_delay()));
      if (rng.chance(30)) wait_cycles(rng.range(0, 6));
      while (axil.wq.size() + axil.rq.size() > 6) @(posedge clk);
    end
    settle(reqs, "random handshakes");
    axil.stall_pct = 0;
    axil.max_writes = 1;
    axil.max_reads = 1;
    $display("[tb] %0d random accesses checked, %0d reads overlapped a write", ops, axil_free_reads);
  endtask

  // Directed handshake cases
  task automatic axil_directed_phase();
    bit [17:0] a = reg_addr(REG_FILTER_GROUP, 3);
    bit [17:0] b = reg_addr(REG_FILTER_GROUP, 7);
    kw_axil_req reqs[$];
    kw_axil_req w1;
    kw_axil_req w2;
    kw_axil_req r1;
    kw_axil_req r2;

    // A read and a write of one register in the same cycle
    for (int n = 0; n < 8; n++) begin
      reqs.delete();
      w1 = post_write(a, 32'(rng.next()), n % 2, n / 4);
      r1 = post_read(a, (n / 2) % 2);
      reqs.push_back(w1);
      reqs.push_back(r1);
      settle(reqs, "read and write together");
      if (r1.a_edge == w1.accept_edge() && r1.rdata != w1.data)
        fail($sformatf("read taken with a write at edge %0d returned 0x%08h, not the written 0x%08h", r1.a_edge,
                       r1.rdata, w1.data));
      $display("[tb] together: write address %0d data %0d, read address %0d, read 0x%08h", w1.a_edge, w1.w_edge,
               r1.a_edge, r1.rdata);
    end

    // Back to back, one and four in flight
    for (int depth = 1; depth <= 4; depth += 3) begin
      reqs.delete();
      axil.max_writes = depth;
      axil.max_reads = depth;
      for (int n = 0; n < 16; n++) reqs.push_back(post_write(n % 2 ? a : b, 32'(rng.next())));
      for (int n = 0; n < 16; n++) reqs.push_back(post_read(n % 2 ? a : b));
      settle(reqs, $sformatf("back to back, %0d in flight", depth));
      $display("[tb] back to back with %0d in flight: 16 writes from edge %0d to %0d, 16 reads to %0d", depth,
               reqs[0].a_edge, reqs[15].b_edge, reqs[31].b_edge);
    end
    axil.max_writes = 1;
    axil.max_reads = 1;

    // Address before data and data before address
    for (int n = 0; n < 6; n++) begin
      reqs.delete();
      w1 = post_write(b, 32'(rng.next()), n % 2 ? 0 : 2 + n, n % 2 ? 2 + n : 0);
      reqs.push_back(w1);
      reqs.push_back(post_read(b, 12));
      settle(reqs, "address and data apart");
      if ((n % 2 == 1 && w1.a_edge >= w1.w_edge) || (n % 2 == 0 && w1.w_edge >= w1.a_edge))
        fail($sformatf("write address at %0d and data at %0d are not in the order asked", w1.a_edge, w1.w_edge));
    end

    // A second write while the first response is held
    reqs.delete();
    axil.max_writes = 2;
    axil.max_reads = 2;
    axil.hold_bready = 1;
    w1 = post_write(a, 32'(rng.next()));
    while (s_axil_bvalid !== 1'b1) @(negedge clk);
    w2 = post_write(a, 32'(rng.next()));
    r1 = post_read(a);
    wait_cycles(24);
    if (w1.done || w2.done) fail("write response taken while bready was low");
    axil.hold_bready = 0;
    reqs.push_back(w1);
    reqs.push_back(w2);
    reqs.push_back(r1);
    settle(reqs, "second write with a response pending");
    reqs.delete();
    reqs.push_back(post_read(a));
    settle(reqs, "read after two writes");
    if (reqs[0].rdata != w2.data) fail("the second write did not land last");
    $display("[tb] second write: first response at %0d, second write address %0d data %0d response %0d", w1.b_edge,
             w2.a_edge, w2.w_edge, w2.b_edge);

    // A second read while the first data is held
    reqs.delete();
    axil.hold_rready = 1;
    r1 = post_read(a);
    while (s_axil_rvalid !== 1'b1) @(negedge clk);
    r2 = post_read(b);
    wait_cycles(24);
    if (r1.done || r2.done) fail("read data taken while rready was low");
    axil.hold_rready = 0;
    reqs.push_back(r1);
    reqs.push_back(r2);
    settle(reqs, "second read with data pending");
    axil.max_writes = 1;
    axil.max_reads = 1;
    $display("[tb] directed handshakes checked");
  endtask

  localparam bit [17:0] unmapped[18] = '{
      18'h0000C,
      18'h00018,
      18'h0001C,
      18'h0002C,
      18'h000FC,
      18'h00180,
      18'h001FC,
      18'h00214,
      18'h003FC,
      18'h004A8,
      18'h00FFC,
      18'h0100C,
      18'h01FFC,
      18'h02000,
      18'h03800,
      18'h1FFFC,
      18'h26000,
      18'h3FFFC
  };

  // SLVERR outside the swap
  task automatic axil_error_phase();
    bit [31:0] previous;
    bit [31:0] status;
    bit [17:0] a = reg_addr(REG_FILTER_GROUP, 9);
    bit [3:0] strobes[5] = '{4'h0, 4'h1, 4'h7, 4'hE, 4'h8};
    foreach (unmapped[i]) begin
      expect_slverr_write(unmapped[i], 32'h5A5A_5A5A, $sformatf("unmapped 0x%05h", unmapped[i]));
      expect_slverr_read(unmapped[i], $sformatf("unmapped 0x%05h", unmapped[i]));
    end
    expect_reg(REG_ID, 0, kw_reg_addr(REG_ID_VALUE, 0), "ID");
    begin
      kw_axil_req req;
      axil_read(reg_addr(REG_ID) | 18'h3, req);
      if (req.resp != 2'b00 || req.rdata != kw_reg_addr(REG_ID_VALUE, 0)) fail("address bits 1:0 are not ignored");
    end
    reg_read(REG_FILTER_GROUP, 9, previous);
    foreach (strobes[i]) expect_slverr_write(a, ~previous, $sformatf("strobe 0x%h", strobes[i]), strobes[i]);
    expect_reg(REG_FILTER_GROUP, 9, previous, "FILTER.GROUP after refused strobes");
    expect_slverr_write(reg_addr(REG_BUILD1), 32'h0, "BUILD1");
    expect_slverr_write(reg_addr(REG_COUNTER_LO, 20), 32'h0, "COUNTER.LO");

    // ARM with bit 0 clear in IDLE does nothing
    reg_read(REG_CTX_STATUS, 0, previous);
    reg_write(REG_CTX_ARM, 0, 32'hFFFF_FFFE);
    wait_cycles(8);
    reg_read(REG_CTX_STATUS, 0, status);
    if (status != previous) fail($sformatf("CTX_ARM with bit 0 clear changed CTX_STATUS from 0x%08h to 0x%08h", previous, status));
    $display("[tb] SLVERR outside the swap checked");
  endtask

  // One access refused while the swap is pending; returns the response
  task automatic pending_probe(int unsigned kind, int unsigned word, bit [31:0] value, output bit [1:0] resp);
    kw_axil_req req;
    case (kind)
      0: axil_write(reg_addr(REG_SHADOW, word), value, req);
      1: axil_read(reg_addr(REG_SHADOW, word), req);
      2: axil_write(reg_addr(REG_CTX_CRC_EXPECT), value, req);
      3: axil_write(reg_addr(REG_CTX_ARM), 32'h1, req);
      default: axil_write(reg_addr(REG_CTX_ARM), 32'h0, req);
    endcase
    resp = req.resp;
  endtask

  localparam string probe_names[5] = '{"shadow write", "shadow read", "CTX_CRC_EXPECT write", "ARM", "ARM with bit 0 clear"};

  // Arm the shadow and probe the refused accesses while scanning and draining
  task automatic arm_with_probes(bit scan_probes, ref int unsigned drained[5]);
    int unsigned shadow = 1 - active_copy;
    int unsigned word;
    bit [31:0] status;
    bit [31:0] swap_seq;
    bit [31:0] crc = copy_img[shadow].crc();
    bit [1:0] resp;
    kw_axil_req req;
    do word = rng.below(ImageWords); while (kw_image::mask(word) == 0);
    reg_write(REG_CTX_CRC_EXPECT, 0, crc);
    axil_write(reg_addr(REG_CTX_ARM), 32'h1, req);
    if (req.resp != 2'b00) fail("CTX_ARM refused in IDLE");

    // Scanning: every probe refused, nothing changed
    if (scan_probes) begin
      for (int kind = 0; kind < 5; kind++) begin
        pending_probe(kind, word, ~copy_img[shadow].word[word], resp);
        if (resp != 2'b10) fail($sformatf("%s while scanning got response %0d", probe_names[kind], resp));
      end
      expect_reg(REG_CTX_CRC_EXPECT, 0, crc, "CTX_CRC_EXPECT after refused writes");
      reg_read(REG_CTX_STATUS, 0, status);
      if (status[1:0] != CTX_SCANNING) fail("the scan ended before its probes did");
      $display("[tb] every access refused while scanning");
    end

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

    // Draining: a probe counts when the state is still DRAINING after it
    reg_read(REG_CTX_STATUS, 0, status);
    while (status[1:0] == CTX_DRAINING) begin
      int unsigned kind = 0;
      bit [31:0] after;
      bit [31:0] keep = copy_img[1-active_copy].word[word];
      for (int k = 1; k < 5; k++) if (drained[k] < drained[kind]) kind = k;
      pending_probe(kind, word, ~keep, resp);
      reg_read(REG_CTX_STATUS, 0, after);
      if (after[1:0] == CTX_DRAINING) begin
        if (resp != 2'b10) fail($sformatf("%s while draining got response %0d", probe_names[kind], resp));
        drained[kind]++;
      end else if (resp == 2'b00) begin
        // The swap ended first; undo what the access did
        if (kind == 0) reg_write(REG_SHADOW, word, keep);
        if (kind == 3) begin
          bit [31:0] failed;
          wait_state_not(CTX_SCANNING, failed);
          if (!failed[5] || failed[11:8] != ARM_BAD_CRC) fail($sformatf("late ARM: CTX_STATUS 0x%08h", failed));
          arm_failures++;
        end
      end
      status = after;
    end
    while (status[1:0] != CTX_IDLE) wait_state_not(CTX_DRAINING, status);
    if (!status[4] && !status[5]) fail($sformatf("after the swap CTX_STATUS is 0x%08h", status));
    expect_reg(REG_SHADOW, word, copy_img[1-active_copy].word[word], "shadow word after refused writes");
  endtask

  task automatic test_axil_handshake();
    kw_image img_a;
    kw_image img_b;
    int unsigned drained[5];
    int unsigned half = items.size() / 2;
    axil_random_phase(400);
    axil_directed_phase();
    axil_error_phase();

    // Refusals while a swap is pending, with long messages on the line
    setup(1, img_a);
    img_b = new_ensemble("model_b");
    load_shadow(img_b);
    queue_items(0, half);
    for (int n = 0; n < 24; n++) begin
      bit done = 1;
      if (stream.queue.size() < 20) queue_items(0, half);
      arm_with_probes(n == 0, drained);
      foreach (drained[k]) if (drained[k] == 0) done = 0;
      if (done) break;
    end
    foreach (drained[k]) begin
      $display("[tb] %s refused %0d times while draining", probe_names[k], drained[k]);
      if (drained[k] == 0) fail($sformatf("%s was never tried while draining", probe_names[k]));
    end
    traffic_done = 1;
    drain();
    check_all("axil_handshake");
  endtask

  // Pool layout with runs at known places: feature 0 holds 31 entries, runs alternate between adjacent
  // and one apart, and one feature has none
  function automatic kw_image pool_image(kw_image from, string name, output int unsigned start[Features],
                                         output int unsigned len[Features], output int unsigned tail);
    kw_image img = from.clone(name);
    int unsigned cursor = 0;
    for (int p = 0; p < PoolSize; p++) img.set(ImagePoolBase + p, 0);
    for (int f = 0; f < Features; f++) begin
      int vals[$];
      len[f] = (f == 0) ? Cfg.thresholds : (f == 5) ? 0 : rng.range(2, 5);
      // Leave the last features without a run where a reduced build's pool is too small for all
      if (f > 0 && cursor + len[f] + 12 > Cfg.comparators) len[f] = 0;
      start[f] = cursor;
      // Sort offset values, which are never negative. Verilator sorts an int queue as unsigned, which
      // would put negative thresholds after positive ones and break the pool rule.
      for (int k = 0; k < len[f]; k++)
        vals.push_back(k > 0 && rng.chance(15) ? vals[k-1] : 3000 + rng.range(-3000, 3000));
      vals.sort();
      for (int k = 0; k < len[f]; k++)
        img.set(ImagePoolBase + cursor + k, {1'b1, 2'd0, 5'(f), 3'd0, 5'(k), 16'(vals[k] - 3000)});
      cursor += len[f] + ((f % 2 == 0 && len[f] > 0) ? 1 : 0);
    end
    tail = cursor + 2;
    if (tail + 8 > Cfg.comparators) $fatal(1, "pool layout does not fit");
    return img;
  endfunction

  function automatic bit [31:0] pool_entry(int unsigned f, int unsigned rank, int threshold);
    return {1'b1, 2'd0, 5'(f), 3'd0, 5'(rank), 16'(threshold)};
  endfunction

  // Images that break the pool rule, then a correct one
  task automatic test_arm_pool();
    kw_image img_a;
    kw_image good;
    kw_image bad[$];
    kw_axil_req req;
    int unsigned start[Features];
    int unsigned len[Features];
    int unsigned tail;
    int unsigned third = items.size() / 3;
    bit [31:0] seq_before;
    setup(1, img_a);
    queue_items(0, third);
    good = pool_image(new_ensemble("model_b"), "pool_good", start, len, tail);

    // Feature 3 gets a second run of one entry past the last run
    bad.push_back(good.clone("pool_second_run"));
    bad[$].set(ImagePoolBase + tail, pool_entry(3, 0, 0));

    // Feature 8 continues its ranks after a one-entry hole
    bad.push_back(good.clone("pool_split_run"));
    bad[$].set(ImagePoolBase + start[8] + len[8] - 1, 0);
    bad[$].set(ImagePoolBase + start[8] + len[8], pool_entry(8, len[8] - 1, 32767));

    // Two neighbouring thresholds of feature 0 in descending order
    bad.push_back(good.clone("pool_descending"));
    begin
      int unsigned k = rng.range(1, len[0] - 1);
      bad[$].set(ImagePoolBase + start[0] + k - 1, pool_entry(0, k - 1, 2000));
      bad[$].set(ImagePoolBase + start[0] + k, pool_entry(0, k, 1999));
    end

    // Descending as signed, ascending as unsigned
    bad.push_back(good.clone("pool_signed_descending"));
    bad[$].set(ImagePoolBase + start[1], pool_entry(1, 0, 1));
    for (int k = 1; k < len[1]; k++) bad[$].set(ImagePoolBase + start[1] + k, pool_entry(1, k, -1));

    // Feature 0 with 32 entries, rank 31 last
    bad.push_back(good.clone("pool_32_entries"));
    bad[$].set(ImagePoolBase + start[0] + len[0], pool_entry(0, len[0], 32767));

    // Two runs interleaved past the last run
    bad.push_back(good.clone("pool_interleaved"));
    for (int k = 0; k < len[10]; k++) bad[$].set(ImagePoolBase + start[10] + k, 0);
    for (int k = 0; k < len[11]; k++) bad[$].set(ImagePoolBase + start[11] + k, 0);
    bad[$].set(ImagePoolBase + tail, pool_entry(10, 0, -5));
    bad[$].set(ImagePoolBase + tail + 1, pool_entry(11, 0, -5));
    bad[$].set(ImagePoolBase + tail + 2, pool_entry(10, 1, 5));
    bad[$].set(ImagePoolBase + tail + 3, pool_entry(11, 1, 5));

    // One run nested inside another
    bad.push_back(good.clone("pool_nested"));
    for (int k = 0; k < len[12]; k++) bad[$].set(ImagePoolBase + start[12] + k, 0);
    for (int k = 0; k < len[13]; k++) bad[$].set(ImagePoolBase + start[13] + k, 0);
    bad[$].set(ImagePoolBase + tail, pool_entry(12, 0, -100));
    bad[$].set(ImagePoolBase + tail + 1, pool_entry(13, 0, 0));
    bad[$].set(ImagePoolBase + tail + 2, pool_entry(13, 1, 10));
    bad[$].set(ImagePoolBase + tail + 3, pool_entry(12, 1, 100));

    // Each refused with the pool code while traffic runs on the active model
    queue_items(third, 2 * third);
    reg_read(REG_CTX_SWAP_SEQ, 0, seq_before);
    foreach (bad[i]) begin
      bit [31:0] swaps_lo;
      load_shadow(bad[i]);
      arm(bad[i].crc(), ARM_BAD_POOL, req);
      reg_read(REG_COUNTER_LO, CNT_SWAPS, swaps_lo);
      if (swaps_lo != swap_count) fail($sformatf("SWAPS is %0d after %s", swaps_lo, bad[i].name));
      expect_reg(REG_CTX_SWAP_SEQ, 0, seq_before, $sformatf("CTX_SWAP_SEQ after %s", bad[i].name));
      $display("[tb] %s refused with the pool code", bad[i].name);
    end

    // The correct image swaps in, and the untouched active copy swaps back
    load_shadow(good);
    arm(good.crc(), 0, req);
    queue_items(2 * third, items.size());
    wait_cycles(rng.range(200, 2000));
    arm(copy_img[1-active_copy].crc(), 0, req);
    traffic_done = 1;
    drain();
    check_all("arm_pool");
  endtask
