// Configuration ordering test of tb_top

  // Shadow words that the ordering checks write and read
  int unsigned probe_at[$];
  int unsigned probe_reads = 0;
  int unsigned probe_together = 0;
  int unsigned arms_after_write = 0;
  int unsigned arms_held = 0;
  int unsigned live_reads = 0;

  // A ternary of two literals pads the shorter one, so text is chosen between strings
  function automatic string choose(bit condition, string yes, string no);
    return condition ? yes : no;
  endfunction

  function automatic string image_word_name(int unsigned w);
    if (w < ImageFeatureBase) begin
      int unsigned slot = w % ImageTypeStride;
      if (slot == 0) return $sformatf("TYPE[%0d].CFG", w / ImageTypeStride);
      if (slot < ImageTypeUpdateBase) return $sformatf("TYPE[%0d].DESC[%0d]", w / ImageTypeStride, slot - ImageTypeDescBase);
      if (slot < ImageTypeUpdateBase + StateWords)
        return $sformatf("TYPE[%0d].UPDATE[%0d]", w / ImageTypeStride, slot - ImageTypeUpdateBase);
    end else if (w < ImageBiasAddr) begin
      return $sformatf("FEAT[%0d].%s", (w - ImageFeatureBase) / 2, choose(w % 2, "OFFSET", "CFG"));
    end else if (w == ImageBiasAddr) begin
      return "BIAS";
    end else if (w >= ImagePoolBase && w < ImageNodeBase) begin
      return $sformatf("POOL[%0d]", w - ImagePoolBase);
    end else if (w >= ImageNodeBase && w < ImageLeafBase) begin
      return $sformatf("NODE[%0d][%0d]", (w - ImageNodeBase) / ImageNodeStride, (w - ImageNodeBase) % ImageNodeStride);
    end else if (w >= ImageLeafBase && w < ImageWords) begin
      return $sformatf("LEAF[%0d][%0d]", (w - ImageLeafBase) / ImageLeafStride, (w - ImageLeafBase) % ImageLeafStride);
    end
    return $sformatf("unlisted word 0x%04h", w);
  endfunction

  function automatic void add_probe(int unsigned w);
    foreach (probe_at[i]) if (probe_at[i] == w) return;
    probe_at.push_back(w);
  endfunction

  // First and last words of every region, both sides of 32-entry boundaries, the first and last
  // tree of the build and of the image, unlisted words, and a few drawn words per region
  function automatic void list_probes();
    int unsigned last_tree = Cfg.trees - 1;
    int unsigned type_last = ImageTypeStride * (Types - 1);
    add_probe(0);
    add_probe(ImageTypeDescBase);
    add_probe(ImageTypeDescBase + Descs - 1);
    add_probe(type_last);
    add_probe(type_last + ImageTypeDescBase + Descs - 1);
    add_probe(ImageTypeUpdateBase);
    add_probe(ImageTypeUpdateBase + StateWords - 1);
    add_probe(type_last + ImageTypeUpdateBase + StateWords - 1);
    add_probe(ImageTypeUpdateBase + StateWords);
    add_probe(ImageFeatureBase - 1);
    add_probe(ImageFeatureBase);
    add_probe(ImageFeatureBase + 1);
    add_probe(ImageBiasAddr - 2);
    add_probe(ImageBiasAddr - 1);
    add_probe(ImageBiasAddr);
    add_probe(ImageBiasAddr + 1);
    add_probe(ImagePoolBase - 1);
    add_probe(ImagePoolBase);
    add_probe(ImagePoolBase + 31);
    add_probe(ImagePoolBase + 32);
    add_probe(ImagePoolBase + Cfg.comparators - 1);
    add_probe(ImagePoolBase + PoolSize - 1);
    for (int t = 0; t < Trees; t++) begin
      if (!(t inside {0, 1, last_tree, Trees - 1})) continue;
      add_probe(ImageNodeBase + ImageNodeStride * t);
      add_probe(ImageNodeBase + ImageNodeStride * t + TreeNodes - 1);
      add_probe(ImageLeafBase + ImageLeafStride * t);
      add_probe(ImageLeafBase + ImageLeafStride * t + Leaves - 1);
    end
    add_probe(ImageNodeBase + ImageNodeStride - 1);
    add_probe(ImageLeafBase - 1);
    add_probe(ImageWords - 1);
    for (int n = 0; n < 3; n++) begin
      add_probe(rng.below(ImageFeatureBase));
      add_probe(ImageFeatureBase + rng.below(ImageBiasAddr - ImageFeatureBase));
      add_probe(ImagePoolBase + rng.below(Cfg.comparators));
      add_probe(ImageNodeBase + rng.below(ImageNodeStride * Cfg.trees));
      add_probe(ImageLeafBase + rng.below(ImageLeafStride * Cfg.trees));
    end
  endfunction

  task automatic wait_done(kw_axil_req req);
    while (!req.done) @(posedge clk);
  endtask

  function automatic string edges_of(kw_axil_req req);
    if (req.write)
      return $sformatf("address at %0d, data at %0d, response at %0d", req.a_edge, req.w_edge, req.b_edge);
    return $sformatf("address at %0d, data at %0d", req.a_edge, req.b_edge);
  endfunction

  function automatic void expect_okay(kw_axil_req req, string what);
    if (req.resp != 2'b00)
      fail($sformatf("%s: %s of 0x%05h got response %0d", what, choose(req.write, "write", "read"), req.addr, req.resp));
  endfunction

  // A value whose implemented bits differ from the last one written, where the word has any
  function automatic bit [31:0] new_value(int unsigned w, bit [31:0] now);
    bit [31:0] mask = kw_image::mask(w);
    bit [31:0] value;
    do value = 32'(rng.next()); while (mask != 0 && (value & mask) == (now & mask));
    return value;
  endfunction

  // Reads of the shadow that follow a write: issued in the cycle after the write's response, and
  // issued with the write so that the address is taken at the edge of the write's address and data
  // or one to three edges later. Each must return the written value.
  task automatic shadow_write_then_read(string copy_label);
    bit [31:0] now[int unsigned];
    foreach (probe_at[i]) begin
      int unsigned w = probe_at[i];
      bit [17:0] addr = reg_addr(REG_SHADOW, w);
      bit [31:0] mask = kw_image::mask(w);
      string what = $sformatf("%s of copy %0d", image_word_name(w), 1 - active_copy);
      kw_axil_req wr;
      kw_axil_req rd;
      if (!now.exists(w)) now[w] = copy_known[1-active_copy] ? copy_img[1-active_copy].word[w] : 0;

      // Read issued at the edge of the write's response
      wr = post_write(addr, new_value(w, now[w]));
      rd = post_read(addr);
      rd.after = wr;
      wait_done(rd);
      expect_okay(wr, what);
      expect_okay(rd, what);
      now[w] = wr.data;
      if (rd.a_edge != wr.b_edge + 1)
        fail($sformatf("%s: read address taken at %0d, not at the edge after the write response at %0d", what,
                       rd.a_edge, wr.b_edge));
      if (rd.rdata != (wr.data & mask))
        fail($sformatf("%s: read right after the write response returned 0x%08h, written 0x%08h (write %s, read %s)",
                       what, rd.rdata, wr.data & mask, edges_of(wr), edges_of(rd)));
      probe_reads++;

      // Read address with the write's address and data, or up to three edges later
      for (int delay = 0; delay < 4; delay++) begin
        wr = post_write(addr, new_value(w, now[w]));
        rd = post_read(addr, delay);
        wait_done(wr);
        wait_done(rd);
        expect_okay(wr, what);
        expect_okay(rd, what);
        now[w] = wr.data;
        if (wr.a_edge != wr.w_edge || rd.a_edge != wr.accept_edge() + delay)
          fail($sformatf("%s: the slave did not take a write and a read %0d edges apart as driven (write %s, read %s)",
                         what, delay, edges_of(wr), edges_of(rd)));
        if (rd.rdata != (wr.data & mask))
          fail($sformatf("%s: read taken %0d edges after the write's address and data returned 0x%08h, written 0x%08h (write %s, read %s)",
                         what, delay, rd.rdata, wr.data & mask, edges_of(wr), edges_of(rd)));
        probe_together++;
      end
    end
    copy_known[1-active_copy] = 0;
    $display("[tb] %s: %0d shadow words read back right after their write response and with their write", copy_label,
             probe_at.size());
  endtask

  // Shadow reads back to back, each address valid from the edge after the one before it was
  // taken, so the slave sets the rate; global registers and regions of different units interleave
  task automatic shadow_reads_back_to_back(kw_image img, string copy_label);
    kw_axil_req reads[$];
    bit [31:0] expected[$];
    int unsigned words[$];
    int unsigned runs[7] = '{ImageFeatureBase - 8, ImageBiasAddr - 6, ImagePoolBase - 6,
                             ImagePoolBase + Cfg.comparators - 6, ImageNodeBase - 6, ImageLeafBase - 6, ImageWords - 12};
    int unsigned bases[5] = '{0, ImageFeatureBase, ImagePoolBase, ImageNodeBase, ImageLeafBase};
    int unsigned spans[5] = '{ImageFeatureBase, ImageBiasAddr + 1 - ImageFeatureBase, Cfg.comparators,
                              ImageNodeStride * Cfg.trees, ImageLeafStride * Cfg.trees};
    longint address_gap_min = 1 << 30;
    longint address_gap_max = 0;
    longint data_gap_min = 1 << 30;
    longint data_gap_max = 0;

    // Probe words in a drawn order, runs across region ends, then one unit after another
    foreach (probe_at[i]) words.push_back(probe_at[i]);
    words.shuffle();
    foreach (runs[r]) for (int k = 0; k < 12; k++) words.push_back(runs[r] + k);
    for (int n = 0; n < 40; n++) words.push_back(bases[n%5] + rng.below(spans[n%5]));
    foreach (words[i]) begin
      kw_axil_req rd = post_read(reg_addr(REG_SHADOW, words[i]));
      reads.push_back(rd);
      expected.push_back(img.word[words[i]]);
    end

    // Shadow words and global registers in turn
    for (int k = 0; k < Filters; k++) begin
      int unsigned w = bases[k%5] + rng.below(spans[k%5]);
      reads.push_back(post_read(reg_addr(REG_SHADOW, w)));
      expected.push_back(img.word[w]);
      reads.push_back(post_read(reg_addr(k % 2 ? REG_FILTER_GROUP : REG_FILTER_CFG, k)));
      expected.push_back(k % 2 ? feed.global_cfg.filter_group[k] : feed.global_cfg.filter_cfg_word(k));
      reads.push_back(post_read(reg_addr(REG_ID)));
      expected.push_back(kw_reg_addr(REG_ID_VALUE, 0));
    end

    axil.max_reads = reads.size();
    foreach (reads[i]) wait_done(reads[i]);
    axil.max_reads = 1;
    foreach (reads[i]) begin
      expect_okay(reads[i], "back-to-back read");
      if (reads[i].rdata != expected[i])
        fail($sformatf("back-to-back read %0d of 0x%05h returned 0x%08h, expected 0x%08h (%s)", i, reads[i].addr,
                       reads[i].rdata, expected[i], edges_of(reads[i])));
      if (i == 0) continue;
      if (reads[i].a_edge - reads[i-1].a_edge < address_gap_min) address_gap_min = reads[i].a_edge - reads[i-1].a_edge;
      if (reads[i].a_edge - reads[i-1].a_edge > address_gap_max) address_gap_max = reads[i].a_edge - reads[i-1].a_edge;
      if (reads[i].b_edge - reads[i-1].b_edge < data_gap_min) data_gap_min = reads[i].b_edge - reads[i-1].b_edge;
      if (reads[i].b_edge - reads[i-1].b_edge > data_gap_max) data_gap_max = reads[i].b_edge - reads[i-1].b_edge;
    end
    $display("[tb] %s: %0d reads back to back from edge %0d to %0d, addresses %0d to %0d edges apart, data %0d to %0d",
             copy_label, reads.size(), reads[0].a_edge, reads[$].b_edge, address_gap_min, address_gap_max, data_gap_min,
             data_gap_max);
  endtask

  // A change of word w that keeps the ARM checks passing: another type code, another sign or byte
  // order of a descriptor, a threshold between its neighbours, any value elsewhere
  function automatic bit safe_change(kw_image img, int unsigned w, output bit [31:0] value);
    bit [31:0] old = img.word[w];
    bit [31:0] mask = kw_image::mask(w);
    value = old;
    if (mask == 0) return 0;
    if (w < ImageFeatureBase && w % ImageTypeStride == 0) begin
      value = old ^ 32'(rng.range(1, 255));
    end else if (w < ImageFeatureBase && w % ImageTypeStride < ImageTypeUpdateBase) begin
      value = old ^ (32'(rng.range(1, 3)) << 29);
    end else if (w >= ImagePoolBase && w < ImageNodeBase && old[31]) begin
      int unsigned c = w - ImagePoolBase;
      int low = -32768;
      int high = 32767;
      int threshold = int'(signed'(old[15:0]));
      int next;
      if (c > 0 && img.word[w-1][31] && img.word[w-1][28:24] == old[28:24]) low = int'(signed'(img.word[w-1][15:0]));
      if (c + 1 < PoolSize && img.word[w+1][31] && img.word[w+1][28:24] == old[28:24])
        high = int'(signed'(img.word[w+1][15:0]));
      if (low == high) return 0;
      do next = rng.range(low, high); while (next == threshold);
      value = {old[31:16], 16'(next)};
    end else begin
      bit [31:0] keep = (w >= ImagePoolBase && w < ImageNodeBase) ? 32'h7FFF_FFFF : 32'hFFFF_FFFF;
      do value = 32'(rng.next()) & mask & keep; while (value == old);
    end
    return 1;
  endfunction

  // ARM written after the last shadow write: at the edge after its response, or held by the
  // slave while that write is executed. With the CRC of the image that includes the write the swap
  // must succeed, and with the CRC of the image before it the ARM must fail the CRC check.
  task automatic arm_after_last_write(int unsigned w, bit include_write, bit held, kw_image spare);
    int unsigned shadow = 1 - active_copy;
    kw_image original;
    kw_image written;
    kw_axil_req crc_req;
    kw_axil_req shadow_req;
    kw_axil_req arm_req;
    bit [31:0] value;
    string what;
    if (!copy_known[shadow]) load_shadow(spare);
    original = copy_img[shadow];
    while (!safe_change(original, w, value)) begin
      if (!(w >= ImagePoolBase && w + 1 < ImagePoolBase + Cfg.comparators))
        fail($sformatf("stimulus: no change of %s keeps the ARM checks", image_word_name(w)));
      w++;
    end
    what = $sformatf("ARM after %s of copy %0d%s", image_word_name(w), shadow, choose(held, ", held", ""));
    written = original.clone(original.name);
    written.set(w, value);
    written.frozen = 1;

    // CTX_CRC_EXPECT, the shadow word and CTX_ARM, each issued when the slave may take it
    axil.max_writes = held ? 2 : 1;
    crc_req = post_write(reg_addr(REG_CTX_CRC_EXPECT), include_write ? written.crc() : original.crc());
    shadow_req = post_write(reg_addr(REG_SHADOW, w), value);
    arm_req = post_write(reg_addr(REG_CTX_ARM), 32'h1);
    wait_done(arm_req);
    axil.max_writes = 1;
    expect_okay(crc_req, what);
    expect_okay(shadow_req, what);
    expect_okay(arm_req, what);
    if (!held && (arm_req.a_edge != shadow_req.b_edge + 1 || arm_req.w_edge != shadow_req.b_edge + 1))
      fail($sformatf("%s: ARM not taken at the edge after the shadow write response (shadow %s, ARM %s)", what,
                     edges_of(shadow_req), edges_of(arm_req)));
    if (held && arm_req.accept_edge() <= shadow_req.b_edge) arms_held++;
    copy_img[shadow] = written;
    copy_known[shadow] = 1;

    // The scan must see the write either way
    follow_arm(include_write ? 0 : ARM_BAD_CRC);
    arms_after_write++;
    $display("[tb] %s with the CRC %s it: %s (shadow write %s, ARM %s)", what, choose(include_write, "including", "before"),
             choose(include_write, "swapped", "CRC failure"), edges_of(shadow_req), edges_of(arm_req));
  endtask

  // INST_CAM and INST_ACT reads issued at the edge after the response of the write that commits
  // the entry, and a staging write that must not show in the entry's readback
  task automatic live_write_then_read();
    int unsigned candidates[12] = '{0, 1, 31, 32, 63, 64, 127, 128, 191, 192, Cfg.instruments - 2,
                                    Cfg.instruments - 1};
    int unsigned indices[$];
    foreach (candidates[i]) begin
      bit listed = candidates[i] >= Cfg.instruments;
      foreach (indices[j]) if (indices[j] == candidates[i]) listed = 1;
      if (!listed) indices.push_back(candidates[i]);
    end
    foreach (indices[n]) begin
      int unsigned i = indices[n];
      for (int round = 0; round < 3; round++) begin
        bit [63:0] key = rng.next();
        bit valid = round != 1;
        bit clear = rng.chance(50);
        int buy = rng.range(-(1 << 21), (1 << 21) - 1);
        int sell = rng.range(-(1 << 21), (1 << 21) - 1);
        kw_reg_e order[3];
        bit [31:0] expected[3];
        kw_axil_req commit;
        kw_axil_req stage;
        kw_axil_req reads[$];
        kw_live_write wr;
        string what = $sformatf("INST_CAM[%0d] commit %0d", i, round);

        // Commit, then the entry's three words, the first at the edge after the response
        reg_write(REG_CAM_KEY_LO, (i + round) % Cfg.instruments, key[31:0]);
        reg_write(REG_CAM_KEY_HI, (i + 2 * round) % Cfg.instruments, key[63:32]);
        order[0] = round == 0 ? REG_CAM_KEY_LO : round == 1 ? REG_CAM_CTRL : REG_CAM_KEY_HI;
        order[1] = round == 0 ? REG_CAM_KEY_HI : round == 1 ? REG_CAM_KEY_LO : REG_CAM_CTRL;
        order[2] = round == 0 ? REG_CAM_CTRL : round == 1 ? REG_CAM_KEY_HI : REG_CAM_KEY_LO;
        commit = post_write(reg_addr(REG_CAM_CTRL, i), {29'd0, clear, valid, 1'b1});
        foreach (order[k]) begin
          reads.push_back(post_read(reg_addr(order[k], i)));
          expected[k] = order[k] == REG_CAM_KEY_LO ? key[31:0] : order[k] == REG_CAM_KEY_HI ? key[63:32] :
              {30'd0, valid, 1'b0};
        end
        reads[0].after = commit;

        // A staging write, then the committed low word at the edge after its response
        stage = post_write(reg_addr(REG_CAM_KEY_LO, i), ~key[31:0]);
        stage.after = reads[2];
        reads.push_back(post_read(reg_addr(REG_CAM_KEY_LO, i)));
        reads[3].after = stage;
        wait_done(reads[3]);
        expect_okay(commit, what);
        expect_okay(stage, what);
        foreach (reads[k]) begin
          bit [31:0] want = k < 3 ? expected[k] : key[31:0];
          expect_okay(reads[k], what);
          if (reads[k].rdata != want)
            fail($sformatf("%s: read of 0x%05h returned 0x%08h, expected 0x%08h (commit %s, read %s)", what,
                           reads[k].addr, reads[k].rdata, want, edges_of(commit), edges_of(reads[k])));
        end
        if (reads[0].a_edge != commit.b_edge + 1 || reads[3].a_edge != stage.b_edge + 1)
          fail($sformatf("%s: read address not taken at the edge after the write response (commit %s, read %s)", what,
                         edges_of(commit), edges_of(reads[0])));
        wr = new();
        wr.is_cam = 1;
        wr.index = i;
        wr.key = key;
        wr.valid = valid;
        wr.clear = clear;
        wr.w_edge = commit.w_edge;
        wr.b_edge = commit.b_edge;
        model.writes.push_back(wr);

        // INST_ACT: BUY staged, SELL writes both, then both read from the edge after its response
        reads.delete();
        what = $sformatf("INST_ACT[%0d] write %0d", i, round);
        reg_write(REG_ACT_BUY, i, 32'(buy));
        commit = post_write(reg_addr(REG_ACT_SELL, i), 32'(sell));
        reads.push_back(post_read(reg_addr(round % 2 ? REG_ACT_SELL : REG_ACT_BUY, i)));
        reads.push_back(post_read(reg_addr(round % 2 ? REG_ACT_BUY : REG_ACT_SELL, i)));
        reads[0].after = commit;
        wait_done(reads[1]);
        expect_okay(commit, what);
        foreach (reads[k]) begin
          bit [31:0] want = (reads[k].addr == reg_addr(REG_ACT_BUY, i)) ? 32'(buy) : 32'(sell);
          expect_okay(reads[k], what);
          if (reads[k].rdata != want)
            fail($sformatf("%s: read of 0x%05h returned 0x%08h, expected 0x%08h (write %s, read %s)", what,
                           reads[k].addr, reads[k].rdata, want, edges_of(commit), edges_of(reads[k])));
        end
        if (reads[0].a_edge != commit.b_edge + 1)
          fail($sformatf("%s: read address not taken at the edge after the write response (write %s, read %s)", what,
                         edges_of(commit), edges_of(reads[0])));
        wr = new();
        wr.is_cam = 0;
        wr.index = i;
        wr.buy = buy;
        wr.sell = sell;
        wr.w_edge = commit.w_edge;
        wr.b_edge = commit.b_edge;
        model.writes.push_back(wr);
        live_reads += 6;
      end
    end
    $display("[tb] INST_CAM and INST_ACT of %0d entries read right after their commits and writes", indices.size());
  endtask

  task automatic test_config_ordering();
    kw_image img_a;
    kw_image img_b;
    kw_axil_req req;
    int unsigned arm_words[$];
    program_globals(feed.global_cfg);
    list_probes();
    $display("[tb] %0d shadow words probed", probe_at.size());

    // Copy 1 is the shadow after reset
    shadow_write_then_read("copy 1");

    // Load a model, read it back at full rate, then arm after single writes into every unit's part
    axil.max_writes = 4;
    img_a = new_ensemble("model_a");
    load_shadow(img_a);
    img_b = new_ensemble("model_b");
    axil.max_writes = 1;
    shadow_reads_back_to_back(img_a, "copy 1");
    arm_words = '{0, ImageTypeDescBase, ImageTypeUpdateBase,
                  ImageTypeStride * (Types - 1) + ImageTypeUpdateBase + StateWords - 1, ImageFeatureBase,
                  ImageBiasAddr - 1, ImageBiasAddr, ImagePoolBase, ImagePoolBase + Cfg.comparators - 1, ImageNodeBase,
                  ImageNodeBase + ImageNodeStride * (Cfg.trees - 1) + TreeNodes - 1, ImageLeafBase,
                  ImageLeafBase + ImageLeafStride * (Cfg.trees - 1) + Leaves - 1};
    foreach (arm_words[i]) begin
      bit held_first = i % 2;
      arm_after_last_write(arm_words[i], 1'b0, held_first, img_b);
      arm_after_last_write(arm_words[i], 1'b1, held_first, img_b);
      arm_after_last_write(arm_words[i], 1'b0, !held_first, img_b);
      arm_after_last_write(arm_words[i], 1'b1, !held_first, img_b);
    end
    if (arms_held == 0) fail("no ARM was held by the slave while the last shadow write was executed");

    // Copy 0 as the shadow: read back at full rate, then write and read
    if (active_copy == 0) arm(copy_img[1].crc(), 0, req);
    shadow_reads_back_to_back(copy_img[0], "copy 0");
    shadow_write_then_read("copy 0");

    // Live tables, then traffic on the active model with the tables of the feed
    live_write_then_read();
    program_tables();
    traffic_done = 0;
    fork
      begin
        feed_frames();
        traffic_done = 1;
      end
      run_actions();
    join
    drain();
    $display("[tb] config_ordering: %0d shadow reads after a write response, %0d with their write, %0d ARMs after the last write (%0d held), %0d live table reads",
             probe_reads, probe_together, arms_after_write, arms_held, live_reads);
    check_all("config_ordering");
  endtask
