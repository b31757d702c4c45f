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

  localparam bit [17:0] unmapped[21] = '{
      18'h0000C,
      18'h00018,
      18'h0001C,
      18'h0002C,
      18'h00048,
      18'h0007C,
      18'h000C0,
      18'h000FC,
      18'h00180,
      18'h001FC,
      18'h00214,
      18'h003FC,
      18'h00588,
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

    // Draining: a probe counts when it is refused or the state is still DRAINING after it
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
      end else if (resp == 2'b10) begin
        // Count a refusal that the status read came too late to see. Every probe is accepted in
        // IDLE, so a refusal after DRAINING was read means that the probe ran while draining.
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

  // Edge of the first rise of irq since the watch was armed, -1 before it
  longint irq_rise = -1;
  bit irq_before;

  always @(posedge clk) begin
    if (irq_rise < 0 && irq === 1'b1 && !irq_before) irq_rise = edge_count;
    irq_before = irq === 1'b1;
  end

  // One swap of swap_drain, with the edges that bound its flip
  typedef struct {
    int unsigned seq;
    int unsigned previous_seq;
    longint flip_low;
    longint flip_high;
    longint swapped;
    longint arm_edge;
    int placed_kind;
    int last_kind;
    longint placed_idle;
    bit learned;
  } drain_swap_t;

  drain_swap_t drain_swaps[$];

  // Outcome kinds that must each be the old context's last message at some flip
  localparam int unsigned DrainKinds[5] = '{
      CNT_DEC_PASS,
      CNT_FLAGGED_PASS,
      CNT_DROP_NO_KEY,
      CNT_DROP_CAM_MISS,
      CNT_DROP_UNKNOWN
  };

  // Idle cycles kept in hand when a frame is queued ahead of a placed one
  localparam longint PlaceMargin = 3;

  // Outcome counter and beats of every message of each frame of the list, by the frame's line
  int unsigned plan_first[int unsigned];
  int unsigned plan_count[int unsigned];
  int unsigned plan_reason[$];
  int unsigned plan_accept[$];
  int unsigned plan_end[$];

  // Messages sent so far by sequence number, with the edges of their sixteenth and last bytes
  int unsigned sent_walked;
  int unsigned sent_reason[$];
  longint sent_accept[$];
  longint sent_end[$];

  // Cycles from the ARM write to the first edge at which an accepted message takes the new context
  longint flip_delay_low = -1;
  longint flip_delay_high = -1;

  // Latest edge, after the ARM write, at which the scan was seen running, and earliest at which
  // the first read after the scan was taken
  longint scan_seen_latest = -1;
  longint scan_idle_earliest = -1;

  // Kinds that were last of the old context, ending after the scan was last seen running
  bit drain_reached[int unsigned];
  int unsigned placements_missed;

  // Idle cycles on the line ahead of the frame placed for the current swap, -1 before it is queued
  longint placed_idle;

  // Run the frames of the list through a model of their own, to learn the outcome kind and beats of
  // every message. Types and keys are the same in every model of the test and no frame writes a
  // live table, so the outcomes of a frame do not depend on when it is sent.
  task automatic drain_plan(kw_image img);
    kw_model scratch = new();
    kw_swap_point sp = new();
    kw_global g = feed.global_cfg;
    longint at = edge_count + 64;
    sp.seq = 0;
    sp.ctx = active_copy;
    sp.image = img;
    scratch.writes = model.writes;
    scratch.swaps.push_back(sp);
    cover_muted = 1;
    foreach (items[i]) begin
      kw_frame fr;
      int unsigned first;
      if (items[i].framing != null) begin
        g = items[i].framing;
        continue;
      end
      if (items[i].frame.actions.size() > 0) fail("a frame of swap_drain writes a live table, so its outcomes would depend on when it is sent");
      fr = new(items[i].frame);
      fr.global_cfg = g;
      fr.number = i;
      fr.beats_sent = fr.beats();
      foreach (fr.beat_edge[b]) fr.beat_edge[b] = at + longint'(b);
      at += longint'(fr.beats()) + 16;
      first = scratch.accepted.size();
      scratch.process_frame(fr);
      plan_first[items[i].frame.line] = plan_reason.size();
      plan_count[items[i].frame.line] = scratch.accepted.size() - first;
      for (int unsigned k = first; k < scratch.accepted.size(); k++) begin
        plan_reason.push_back(scratch.accepted[k].reason);
        plan_accept.push_back(int'(scratch.accepted[k].accept_edge - fr.beat_edge[0]));
        plan_end.push_back(int'(scratch.accepted[k].end_edge - fr.beat_edge[0]));
      end
    end
    cover_muted = 0;
    $display("[tb] swap_drain: outcomes of %0d messages in %0d frame lines planned", plan_reason.size(), items.size());
  endtask

  // Number the messages of the frames sent since the last walk
  function automatic void drain_walk();
    while (sent_walked < stream.sent.size()) begin
      kw_frame fr = stream.sent[sent_walked];
      int unsigned line = fr.data.line;
      if (!plan_count.exists(line)) begin
        fail($sformatf("no planned outcomes for the frame of line %0d", line));
        return;
      end
      for (int unsigned k = 0; k < plan_count[line]; k++) begin
        int unsigned m = plan_first[line] + k;
        sent_reason.push_back(plan_reason[m]);
        sent_accept.push_back(fr.beat_edge[0] + longint'(plan_accept[m]));
        sent_end.push_back(fr.beat_edge[0] + longint'(plan_end[m]));
      end
      sent_walked++;
    end
  endfunction

  // Narrow the flip delay with every swap whose first new message has been sent
  function automatic void drain_learn();
    drain_walk();
    foreach (drain_swaps[j]) begin
      longint low;
      longint high;
      if (drain_swaps[j].learned || drain_swaps[j].seq == 0 || drain_swaps[j].seq >= sent_accept.size()) continue;
      low = sent_accept[drain_swaps[j].seq-1] - drain_swaps[j].arm_edge + 1;
      high = sent_accept[drain_swaps[j].seq] - drain_swaps[j].arm_edge;
      drain_swaps[j].learned = 1;
      if (flip_delay_high >= 0 && (low > flip_delay_high || high < flip_delay_low))
        $display("[tb] flip delay %0d to %0d of the swap at seq %0d misses %0d to %0d of the earlier swaps", low, high,
                 drain_swaps[j].seq, flip_delay_low, flip_delay_high);
      if (flip_delay_high < 0 || low > flip_delay_high || high < flip_delay_low) begin
        flip_delay_low = low;
        flip_delay_high = high;
      end else begin
        if (low > flip_delay_low) flip_delay_low = low;
        if (high < flip_delay_high) flip_delay_high = high;
      end
    end
  endfunction

  function automatic string drain_missing();
    string names = "";
    foreach (DrainKinds[i])
      if (!drain_reached.exists(DrainKinds[i])) names = {names, names == "" ? "" : ", ", counter_names[DrainKinds[i]]};
    return names;
  endfunction

  // Choose a frame and its first edge so that a message of a kind not yet seen last is the last
  // one accepted before the flip and still arriving when the scan was last seen running, for every
  // flip delay that the earlier swaps allow. Returns the kind, or -1 when nothing is placed.
  function automatic int drain_place(longint arm_edge);
    int width;
    int lead;
    int unsigned run_kind[$];
    kw_frame_data run_frame[$];
    int run_low[$];
    int run_high[$];
    int unsigned kinds_fit[$];
    int unsigned kinds_left[$];
    int unsigned kind;
    int pick = -1;
    drain_learn();
    if (flip_delay_high < 0 || drain_missing() == "") return -1;
    width = int'(flip_delay_high - flip_delay_low) + 1;

    // Beats by which the message must outlast the flip. The scan is taken to be seen running one
    // edge later than it was so far, but never as late as it was first seen idle.
    lead = int'(scan_seen_latest + 1 - flip_delay_low);
    if (scan_idle_earliest - 1 < scan_seen_latest + 1) lead = int'(scan_idle_earliest - 1 - flip_delay_low);

    // Runs of flip beats x, counted from the frame's first beat, that leave a message of a missing
    // kind last: accepted before x, the next one accepted at x or later, and ending at x + lead
    foreach (DrainKinds[d]) begin
      if (drain_reached.exists(DrainKinds[d])) continue;
      foreach (items[i]) begin
        int unsigned line;
        int low = -1;
        int high = -1;
        if (items[i].frame == null) continue;
        line = items[i].frame.line;
        for (int unsigned k = 0; k <= plan_count[line]; k++) begin
          int unsigned m = plan_first[line] + k;
          int window_low = 0;
          int window_high = -1;
          if (k < plan_count[line] && plan_reason[m] == DrainKinds[d]) begin
            int next = (k + 1 < plan_count[line]) ? int'(plan_accept[m+1]) : items[i].frame.bytes.size() / BeatBytes + 3;
            window_low = int'(plan_accept[m]) + 1;
            window_high = int'(plan_end[m]) - lead;
            if (window_high > next) window_high = next;
          end
          if (window_high >= window_low && low >= 0 && window_low == high + 1) high = window_high;
          else begin
            if (low >= 0) begin
              run_kind.push_back(DrainKinds[d]);
              run_frame.push_back(items[i].frame);
              run_low.push_back(low);
              run_high.push_back(high);
            end
            low = window_high >= window_low ? window_low : -1;
            high = window_high;
          end
        end
      end
    end

    // A random kind among those with a run wide enough for the delay, then a random such run, or
    // else the widest run of a random missing kind
    foreach (DrainKinds[d]) begin
      bit fits = 0;
      if (drain_reached.exists(DrainKinds[d])) continue;
      foreach (run_frame[r]) if (run_kind[r] == DrainKinds[d] && run_high[r] - run_low[r] + 1 >= width) fits = 1;
      if (fits) kinds_fit.push_back(DrainKinds[d]);
      else kinds_left.push_back(DrainKinds[d]);
    end
    if (kinds_fit.size() > 0) begin
      int fits[$];
      kind = kinds_fit[rng.below(kinds_fit.size())];
      foreach (run_frame[r]) if (run_kind[r] == kind && run_high[r] - run_low[r] + 1 >= width) fits.push_back(r);
      pick = fits[rng.below(fits.size())];
    end else begin
      kind = kinds_left[rng.below(kinds_left.size())];
      foreach (run_frame[r])
        if (run_kind[r] == kind && (pick < 0 || run_high[r] - run_low[r] > run_high[pick] - run_low[pick])) pick = r;
      if (pick < 0) return -1;
    end

    // Put the earliest possible flip two beats into the run, or centre the delay in a short run,
    // so that a long message goes on arriving after the flip
    begin
      int slack = run_high[pick] - run_low[pick] + 1 - width;
      int into = slack < 0 ? slack / 2 : (slack / 2 < 2 ? slack / 2 : 2);
      string narrow = "";
      if (slack < 0) narrow = ", narrower than the delay";
      placed_frame = run_frame[pick];
      placed_start = arm_edge + flip_delay_low - longint'(run_low[pick]) - longint'(into);
      $display("[tb] frame of line %0d placed at edge %0d for %s, flip %0d to %0d beats into it, run %0d to %0d%s",
               placed_frame.line, placed_start, counter_names[kind], run_low[pick] + into,
               run_low[pick] + into + width - 1, run_low[pick], run_high[pick], narrow);
    end
    return int'(kind);
  endfunction

  // Edge at which a frame queued now could send its first beat
  function automatic longint stream_free_edge();
    longint free_edge = edge_count + 1;
    if (stream.current != null) begin
      longint start = edge_count + 1 + longint'(stream.gap_left);
      if (stream.beat == 0 && stream.current.earliest > start) start = stream.current.earliest;
      free_edge = start + longint'(stream.current.beats()) - longint'(stream.beat);
    end
    foreach (stream.queue[q]) begin
      longint start = free_edge + longint'(stream.queue[q].data.gap);
      if (stream.queue[q].earliest > start) start = stream.queue[q].earliest;
      free_edge = start + longint'(stream.queue[q].beats());
    end
    return free_edge;
  endfunction

  function automatic int frame_span(kw_frame_data data);
    return int'(data.least_gap) + (data.bytes.size() + BeatBytes - 1) / BeatBytes;
  endfunction

  // Keep the line busy with frames that end before the placed frame is due, then queue the placed
  // frame to start at its edge
  task automatic place_frame(kw_frame_data next);
    while (placed_start >= 0) begin
      longint room = placed_start - stream_free_edge();
      kw_frame_data filler = null;
      int unsigned from = rng.below(items.size());
      if (longint'(frame_span(next)) + PlaceMargin <= room) return;
      if (room < longint'(placed_frame.least_gap)) begin
        $display("[tb] the frame placed at edge %0d is %0d cycles late", placed_start, longint'(placed_frame.least_gap) - room);
        placements_missed++;
        placed_start = -1;
        return;
      end
      for (int unsigned k = 0; k < items.size(); k++) begin
        kw_item it = items[(from+k)%items.size()];
        if (it.frame != null && longint'(frame_span(it.frame)) + PlaceMargin <= room &&
            (filler == null || frame_span(it.frame) > frame_span(filler)))
          filler = it.frame;
      end
      if (filler != null) stream.queue.push_back(make_frame(filler));
      else begin
        kw_frame fr = make_frame(placed_frame);
        fr.earliest = placed_start;
        stream.queue.push_back(fr);
        placed_idle = room;
        placed_start = -1;
      end
      while (stream.queue.size() > queue_limit) @(posedge clk);
    end
  endtask

  // Arm the shadow and follow the swap through the SWAPPED interrupt. The moment SWAPPED rises,
  // the bias of the new shadow is rewritten, because a message of the old context that was still
  // in flight would then show the new bias in its score.
  task automatic drain_arm(bit [31:0] crc);
    kw_axil_req req;
    drain_swap_t ds;
    kw_swap_point sp = new();
    kw_image poisoned;
    bit [31:0] status;
    bit [31:0] swap_seq;
    longint start;
    placed_start = -1;
    placed_idle = -1;
    reg_write(REG_IRQ_STATUS, 0, 32'(1) << IrqSwapped);
    wait_cycles(3);
    irq_rise = -1;
    reg_write(REG_CTX_CRC_EXPECT, 0, crc);
    axil_write(reg_addr(REG_CTX_ARM), 32'h1, req);
    if (req.resp != 2'b00) fail("CTX_ARM refused in IDLE");
    ds.arm_edge = req.accept_edge();
    ds.placed_kind = drain_place(ds.arm_edge);
    ds.last_kind = -1;
    ds.learned = 0;
    ds.flip_low = req.b_edge;
    do begin
      axil_read(reg_addr(REG_CTX_STATUS), req);
      status = req.rdata;
      if (status[1:0] == CTX_SCANNING) ds.flip_low = req.a_edge;
      else ds.flip_high = req.b_edge;
    end while (status[1:0] == CTX_SCANNING);
    if (status[5]) fail($sformatf("ARM failed with code %0d", status[11:8]));
    if (ds.flip_low - ds.arm_edge > scan_seen_latest) scan_seen_latest = ds.flip_low - ds.arm_edge;
    if (scan_idle_earliest < 0 || req.a_edge - ds.arm_edge < scan_idle_earliest)
      scan_idle_earliest = req.a_edge - ds.arm_edge;
    reg_read(REG_CTX_SWAP_SEQ, 0, swap_seq);
    ds.seq = swap_seq[28:0];
    ds.previous_seq = model.swaps[$].seq;
    sp.seq = swap_seq[28:0];
    sp.ctx = 1 - active_copy;
    sp.image = copy_img[1-active_copy];
    model.swaps.push_back(sp);
    active_copy = 1 - active_copy;
    swap_count++;

    // Rewrite the bias of the old copy as soon as SWAPPED is raised
    start = edge_count;
    while (irq_rise < 0) begin
      @(posedge clk);
      if (edge_count - start > 20000) fail($sformatf("SWAPPED not raised 20000 cycles after the flip of seq %0d", ds.seq));
    end
    ds.swapped = irq_rise;
    poisoned = copy_img[1-active_copy].clone(copy_img[1-active_copy].name);
    poisoned.set(ImageBiasAddr, 32'(rng.range(-20000, 20000)));
    axil_write(reg_addr(REG_SHADOW, ImageBiasAddr), poisoned.word[ImageBiasAddr], req);
    if (req.resp != 2'b00) fail($sformatf("shadow write after SWAPPED got response %0d", req.resp));
    poisoned.frozen = 1;
    copy_img[1-active_copy] = poisoned;
    reg_read(REG_CTX_STATUS, 0, status);
    if (status[1:0] != CTX_IDLE || !status[4] || status[5] || status[2] != active_copy[0] || !status[3])
      fail($sformatf("after SWAPPED CTX_STATUS is 0x%08h", status));

    // Note the kind of the old context's last message, as the final check will count it
    drain_walk();
    if (ds.seq != ds.previous_seq && ds.seq > 0 && ds.seq <= sent_reason.size()) begin
      ds.last_kind = int'(sent_reason[ds.seq-1]);
      if (sent_end[ds.seq-1] >= ds.flip_low) drain_reached[sent_reason[ds.seq-1]] = 1;
    end
    ds.placed_idle = placed_idle;
    drain_swaps.push_back(ds);
  endtask

  // Old-context messages of each swap against its SWAPPED edge
  task automatic check_drain_edges();
    kw_expect by_seq[int unsigned];
    longint due_of[int unsigned];
    int unsigned last_reason[int unsigned];
    int unsigned any_reason[int unsigned];
    int unsigned most_in_flight = 0;
    longint gap_low = 1 << 30;
    longint gap_high = -1;
    int unsigned measured = 0;
    int unsigned reasons[5] = '{CNT_DEC_PASS, CNT_FLAGGED_PASS, CNT_DROP_NO_KEY, CNT_DROP_CAM_MISS, CNT_DROP_UNKNOWN};
    foreach (model.accepted[i]) by_seq[int'(model.accepted[i].rec[63:35])] = model.accepted[i];
    foreach (model.expected[i])
      if (model.expected[i].rec[1:0] != KIND_RETRACT) due_of[int'(model.expected[i].rec[63:35])] = model.expected[i].due;
    foreach (drain_swaps[j]) begin
      drain_swap_t ds = drain_swaps[j];
      kw_expect last;
      longint limit;
      int unsigned in_flight = 0;
      if (ds.seq == ds.previous_seq) continue;
      if (!by_seq.exists(ds.seq - 1)) begin
        board.error($sformatf("swap at seq %0d: the model has no message %0d", ds.seq, ds.seq - 1));
        continue;
      end
      // A message is counted in flight when its last beat or its record comes after the flip began
      for (int unsigned s = ds.previous_seq; s < ds.seq; s++)
        if (by_seq.exists(s) && (by_seq[s].end_edge >= ds.flip_low || (due_of.exists(s) && due_of[s] >= ds.flip_low))) begin
          in_flight++;
          any_reason[by_seq[s].reason]++;
        end
      if (in_flight > most_in_flight) most_in_flight = in_flight;
      last = by_seq[ds.seq-1];

      // SWAPPED is set after the last beat of the frame of the last old message and at most 16
      // cycles after it or after the flip, whichever is later. irq is sampled one edge after the
      // status bit is set, and one more edge is allowed for a registered irq.
      limit = (last.frame_edge > ds.flip_high ? last.frame_edge : ds.flip_high) + 16 + 2;
      if (ds.swapped < last.frame_edge + 2)
        board.error($sformatf("swap at seq %0d: SWAPPED at edge %0d, before the last beat of the frame of seq %0d at %0d", ds.seq,
                              ds.swapped, ds.seq - 1, last.frame_edge));
      if (ds.swapped > limit)
        board.error($sformatf("swap at seq %0d: SWAPPED at edge %0d, last beat of the frame of seq %0d at %0d, flip by %0d", ds.seq,
                              ds.swapped, ds.seq - 1, last.frame_edge, ds.flip_high));
      if (last.end_edge >= ds.flip_low) last_reason[last.reason]++;
      if (last.frame_edge >= ds.flip_high) begin
        measured++;
        if (ds.swapped - last.frame_edge < gap_low) gap_low = ds.swapped - last.frame_edge;
        if (ds.swapped - last.frame_edge > gap_high) gap_high = ds.swapped - last.frame_edge;
      end
    end
    if (measured == 0)
      $display("[tb] %0d swaps, none with the last old message ending after the flip", drain_swaps.size());
    else
      $display("[tb] %0d swaps, %0d with the last old message ending after the flip, SWAPPED %0d to %0d edges after its frame's last beat",
               drain_swaps.size(), measured, gap_low, gap_high);
    $display("[tb] at most %0d old messages in flight at a flip", most_in_flight);
    foreach (reasons[i]) begin
      $display("[tb] %s: %0d in flight at a flip, %0d last of the old context", counter_names[reasons[i]],
               any_reason.exists(reasons[i]) ? any_reason[reasons[i]] : 0,
               last_reason.exists(reasons[i]) ? last_reason[reasons[i]] : 0);
      if (!last_reason.exists(reasons[i]))
        board.error($sformatf("no swap drained with a %s message last in flight", counter_names[reasons[i]]));
    end
    if (most_in_flight < MaxMessages) board.error($sformatf("at most %0d old messages in flight at a flip", most_in_flight));
    if (board.errors.size() > 0) fail(board.errors[0]);
  endtask

  // Swaps under full load with every drop kind in flight, failed ARMs before good ones, and the old
  // copy rewritten the moment SWAPPED rises
  task automatic test_swap_drain();
    kw_image img_a;
    kw_image img_b;
    kw_swap_point plan = new();
    int unsigned swaps = swaps_wanted > 0 ? swaps_wanted : 16;
    int unsigned most_swaps = swaps + swaps / 2;
    int unsigned placed = 0;
    int unsigned placed_last = 0;
    int unsigned planned_wrong = 0;

    // Load both models with four writes in flight, to keep the test short
    axil.max_writes = 4;
    setup(1, img_a);
    img_b = new_ensemble("model_b");
    load_shadow(img_b);
    axil.max_writes = 1;
    reg_write(REG_IRQ_ENABLE, 0, 32'(1) << IrqSwapped);
    drain_plan(img_a);

    // Hold bready and rready low at random while the line runs at full rate. One frame is queued
    // ahead of the driver, so that a frame can be placed at a flip.
    axil.rng = rng;
    axil.stall_pct = 20;
    axil.stall_max = 24;
    loop_frames = 1;
    queue_limit = 0;
    traffic_done = 0;
    fork
      feed_frames();
      run_actions();
      begin
        // Swap until every kind has been last of the old context, within half as many swaps again
        for (int n = 0; n < int'(most_swaps) && (n < int'(swaps) || drain_missing() != ""); n++) begin
          kw_axil_req req;
          string placed_text;
          if (n >= int'(swaps)) $display("[tb] swap %0d added: %s not yet last of the old context", n + 1, drain_missing());
          plan.time_in(traffic_rng);
          wait_cycles(plan.delay);
          case (n % 4)
            // One word of the shadow written wrong, refused by the CRC, then written again
            2: begin
              kw_image good = copy_img[1-active_copy];
              kw_image bad = good.clone($sformatf("%s_bad%0d", good.name, n));
              int unsigned w;
              bit [31:0] flip;
              do w = rng.below(ImageWords); while (kw_image::mask(w) == 0);
              do flip = 32'(rng.next()) & kw_image::mask(w); while (flip == 0);
              bad.set(w, bad.word[w] ^ flip);
              load_shadow(bad);
              arm(good.crc(), ARM_BAD_CRC, req);
              load_shadow(good);
              drain_arm(good.crc());
            end
            // Rollback armed first with a wrong CRC
            3: begin
              arm(~copy_img[1-active_copy].crc(), ARM_BAD_CRC, req);
              drain_arm(copy_img[1-active_copy].crc());
            end
            default: drain_arm(copy_img[1-active_copy].crc());
          endcase
          placed_text = drain_swaps[$].placed_kind < 0 ? "" :
              $sformatf(", frame placed for %s after %0d idle cycles", counter_names[drain_swaps[$].placed_kind],
                        drain_swaps[$].placed_idle);
          $display("[tb] swap %0d at seq %0d: flip between edges %0d and %0d, SWAPPED at %0d%s, last old %s", n + 1,
                   drain_swaps[$].seq, drain_swaps[$].flip_low, drain_swaps[$].flip_high, drain_swaps[$].swapped,
                   placed_text, drain_swaps[$].last_kind < 0 ? "none" : counter_names[drain_swaps[$].last_kind]);
        end
        traffic_done = 1;
      end
    join
    queue_limit = 64;
    axil.stall_pct = 0;
    drain();
    check_all("swap_drain");

    // The planned kinds placed the frames, so they must be the model's
    drain_walk();
    if (sent_reason.size() != model.accepted.size())
      board.error($sformatf("%0d messages planned, %0d accepted by the model", sent_reason.size(), model.accepted.size()));
    foreach (model.accepted[i]) begin
      int unsigned s = model.accepted[i].rec[63:35];
      if (s >= sent_reason.size() || sent_reason[s] != model.accepted[i].reason) planned_wrong++;
    end
    if (planned_wrong > 0) board.error($sformatf("%0d messages with a planned kind other than the model's", planned_wrong));
    foreach (drain_swaps[j])
      if (drain_swaps[j].placed_kind >= 0) begin
        placed++;
        if (drain_swaps[j].last_kind == drain_swaps[j].placed_kind) placed_last++;
      end
    $display("[tb] swap_drain: %0d frames placed at a flip, %0d of them with the kind last, %0d placed too late",
             placed, placed_last, placements_missed);
    $display("[tb] swap_drain: flip %0d to %0d cycles after the ARM write, scan seen running up to %0d and idle from %0d cycles after it",
             flip_delay_low, flip_delay_high, scan_seen_latest, scan_idle_earliest);
    check_drain_edges();
  endtask

  // Messages of a frame without tag or IP options: frame offset of each and its length
  function automatic void frame_messages(kw_frame_data fd, ref int unsigned base[$], ref int unsigned len[$]);
    kw_global g = feed.global_cfg;
    int unsigned udp = 34;
    int unsigned payload = {fd.bytes[udp+4], fd.bytes[udp+5]} - 8;
    int unsigned cursor = g.hdr_len;
    base.delete();
    len.delete();
    while (cursor + MinMessage <= payload && base.size() < MaxMessages) begin
      int unsigned at = udp + 8 + cursor + g.len_offset;
      int field = g.len_wide ? int'(g.len_be ? {fd.bytes[at], fd.bytes[at+1]} : {fd.bytes[at+1], fd.bytes[at]})
                             : int'(fd.bytes[at]);
      int m = field + g.len_adjust;
      if (m < int'(MinMessage)) break;
      base.push_back(udp + 8 + cursor);
      len.push_back(m);
      cursor += m;
    end
  endfunction

  // Beat of a message's key end, from the layout of its type byte
  function automatic int unsigned key_beat_of(kw_frame_data fd, int unsigned base);
    int unsigned code = fd.bytes[base+feed.global_cfg.type_offset];
    for (int t = 0; t < Types; t++) begin
      kw_layout lay = feed.layouts[t];
      if (lay.used && lay.code == code) return (base + lay.desc_off[lay.key] + lay.desc_len[lay.key] - 1) / BeatBytes;
    end
    fail($sformatf("frame line %0d: no layout for type code 0x%02h", fd.line, code));
    return 0;
  endfunction

  // Wait until the clock is low after edge n - 1, so that a request queued now is issued at edge n
  task automatic before_edge(longint n, string what);
    do @(negedge clk); while (edge_count < n);
    if (edge_count != n) fail($sformatf("%s: edge %0d has passed", what, n));
  endtask

  // Staging writes of a live write
  task automatic live_stage(kw_action act);
    if (act.kind == "act") reg_write(REG_ACT_BUY, act.index, 32'(act.buy));
    else begin
      reg_write(REG_CAM_KEY_LO, act.index, act.key[31:0]);
      reg_write(REG_CAM_KEY_HI, act.index, act.key[63:32]);
    end
  endtask

  // Queue the write that makes a live write take effect
  function automatic kw_axil_req live_commit(kw_action act, int unsigned addr_delay, int unsigned data_delay);
    kw_axil_req req = new();
    req.write = 1;
    req.strb = 4'hF;
    req.addr = act.kind == "act" ? reg_addr(REG_ACT_SELL, act.index) : reg_addr(REG_CAM_CTRL, act.index);
    req.data = act.kind == "act" ? 32'(act.sell) : {29'd0, act.clear, act.valid, 1'b1};
    req.addr_delay = addr_delay;
    req.data_delay = data_delay;
    axil.wq.push_back(req);
    return req;
  endfunction

  // Hand a finished live write to the model
  task automatic live_log(kw_action act, kw_axil_req req);
    kw_live_write wr = new();
    while (!req.done) @(posedge clk);
    if (req.resp != 2'b00) fail($sformatf("live write of 0x%05h got response %0d", req.addr, req.resp));
    wr.is_cam = act.kind == "cam";
    wr.index = act.index;
    wr.key = act.key;
    wr.valid = act.valid;
    wr.clear = act.clear;
    wr.buy = act.buy;
    wr.sell = act.sell;
    wr.w_edge = req.w_edge;
    wr.b_edge = req.b_edge;
    model.writes.push_back(wr);
  endtask

  localparam string timing_names[4] = '{"b = k - 8", "w = k + 8", "b = e - 8", "w = e + 8"};
  localparam string shape_names[4] = '{"together", "address first", "data first", "bready held"};
  localparam string live_kind_names[4] = '{"INST_ACT writes", "commits of the same key", "commits of a new key",
                                           "commits that invalidate"};
  localparam int unsigned SkewCycles = 24;
  localparam int unsigned HeldCycles = 40;

  // INST_CAM commits and INST_ACT writes placed exactly on the edges of the windows of a message of
  // their own instrument, with the address and data channels apart or the response held
  task automatic test_live_edges();
    kw_image img_a;
    int unsigned latency[2];
    int unsigned hits[2][4][4];
    int unsigned tries[2][4][4];
    int unsigned by_kind[4][4];
    int unsigned single = 0;
    int unsigned paired = 0;
    int unsigned spare = 0;
    setup(1, img_a);

    // Response latency of a SELL write and of a commit on a quiet line, to an entry without traffic
    while (feed.inst_key.exists(spare)) spare++;
    for (int kind = 0; kind < 2; kind++) begin
      kw_action act = new();
      kw_axil_req req;
      act.kind = kind == 0 ? "act" : "cam";
      act.index = spare;
      live_stage(act);
      req = live_commit(act, 0, 0);
      live_log(act, req);
      latency[kind] = int'(req.b_edge - req.accept_edge());
      $display("[tb] %s response %0d edges after address and data", kind == 0 ? "INST_ACT.SELL" : "INST_CAM.CTRL",
               latency[kind]);
    end

    foreach (items[i]) begin
      kw_frame_data fd = items[i].frame;
      kw_action act;
      kw_frame fr;
      kw_axil_req req;
      int unsigned base[$];
      int unsigned len[$];
      int unsigned timing;
      int unsigned channels;
      int unsigned addr_delay = 0;
      int unsigned data_delay = 0;
      int unsigned kind;
      bit pair;
      longint start;
      longint k;
      longint e;
      longint last_end;
      longint target;
      longint issue;
      longint response;
      if (fd == null) continue;
      while (!stream.idle()) @(posedge clk);
      if (fd.actions.size() == 0) begin
        stream.queue.push_back(make_frame(fd));
        continue;
      end

      // The write's edge and the shape of its channels
      act = fd.actions[0];
      kind = act.kind == "cam";
      frame_messages(fd, base, len);
      pair = base.size() > 1;
      if (pair) begin
        timing = 1 + paired % 2;
        channels = (paired / 2) % 4;
        paired++;
      end else begin
        timing = single % 4;
        channels = (single / 4) % 4;
        single++;
      end
      if (channels == 1) data_delay = SkewCycles;
      if (channels == 2) addr_delay = SkewCycles;
      live_stage(act);

      // Pin the frame, so that the key and last beats of its first message land at known edges
      start = edge_count + 100;
      fr = new(fd);
      fd.gap = 0;
      fr.earliest = start;
      k = start + key_beat_of(fd, base[0]);
      e = start + (base[0] + len[0] - 1) / BeatBytes;
      last_end = start + (base[$] + len[$] - 1) / BeatBytes;
      stream.queue.push_back(fr);
      case (timing)
        0: target = k - 8;
        1: target = k + 8;
        2: target = e - 8;
        default: target = e + 8;
      endcase
      if (timing % 2 == 1) issue = target - data_delay - 1;
      else if (channels == 3) issue = timing == 0 ? target - HeldCycles : k + 7;
      else issue = target - latency[kind] - 1 - (addr_delay > data_delay ? addr_delay : data_delay);
      response = timing % 2 == 0 ? target : timing == 1 ? e - 8 : target + HeldCycles;

      // Issue the write, and hold its response until the edge before the one it must land on
      if (channels == 3) axil.hold_bready = 1;
      before_edge(issue, "live write issue");
      req = live_commit(act, addr_delay, data_delay);
      if (channels == 3) begin
        before_edge(response - 1, "held response");
        if (s_axil_bvalid !== 1'b1) fail("the held response is not ready at its edge");
        axil.hold_bready = 0;
      end
      live_log(act, req);
      tries[pair][timing][channels]++;
      if ((timing % 2 == 0 ? req.b_edge : req.w_edge) == target) hits[pair][timing][channels]++;
      else
        $display("[tb] frame line %0d: %s %s missed, address %0d data %0d response %0d, key beat %0d, last beat %0d",
                 fd.line, timing_names[timing], shape_names[channels], req.a_edge, req.w_edge, req.b_edge, k, e);
      by_kind[act.kind == "act" ? 0 : !act.valid ? 3 : act.key == feed.inst_key[act.index] ? 1 : 2][timing]++;

      // Put the instrument's key back once its messages have ended
      while (!stream.idle() || edge_count < last_end + 24) @(posedge clk);
      if (act.kind == "cam" && (act.key != feed.inst_key[act.index] || !act.valid))
        cam_commit(act.index, feed.inst_key[act.index], 1'b1, 1'b0);
    end
    traffic_done = 1;
    drain();
    check_all("live_edges");
    $display("[tb] %0d discarded updates would have changed the state", model.lost_updates);
    if (model.lost_updates == 0) board.error("no discarded update would have changed the state");

    // Every edge with every shape of the channels, alone and with a second message after it
    for (int p = 0; p < 2; p++)
      for (int t = 0; t < 4; t++) begin
        string line = $sformatf("[tb] %s %s:", p ? "pair  " : "single", timing_names[t]);
        for (int s = 0; s < 4; s++) begin
          line = {line, $sformatf(" %s %0d/%0d", shape_names[s], hits[p][t][s], tries[p][t][s])};
          if ((p == 0 || t inside {1, 2}) && hits[p][t][s] == 0)
            board.error($sformatf("no %s write landed at %s with channels %s", p ? "paired" : "single",
                                  timing_names[t], shape_names[s]));
        end
        $display("%s", line);
      end
    foreach (by_kind[n])
      $display("[tb] %s by edge: %0d, %0d, %0d, %0d", live_kind_names[n], by_kind[n][0], by_kind[n][1], by_kind[n][2],
               by_kind[n][3]);
    if (board.errors.size() > 0) fail(board.errors[0]);
  endtask
