// Kawau-GBDT constrained-random stimulus

  // Seeded random source, xorshift64*
  class kw_rng;
    bit [63:0] s;

    function new(bit [63:0] seed);
      s = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (s == 0) s = 1;
      void'(next());
    endfunction

    function bit [63:0] next();
      s ^= s >> 12;
      s ^= s << 25;
      s ^= s >> 27;
      return s * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned n);
      bit [63:0] r;
      if (n == 0) return 0;
      r = next();
      return int'(r[62:0] % 63'(n));
    endfunction

    function int range(int lo, int hi);
      return lo + int'(below(int'(hi - lo + 1)));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    // Seed for the random state of one object
    function int seed();
      bit [63:0] r = next();
      return int'(r[31:0]);
    endfunction
  endclass

  // Stop on a failed randomize(), which also means no solver was found
  function automatic void rand_check(int ok, string what);
    if (ok == 0) $fatal(1, "randomize() of %s failed: constraints unsatisfiable or no SMT solver (z3) on PATH", what);
  endfunction

  // Live table write: when the frame issues it, and what the model sees
  class kw_live_write;
    bit is_cam;
    int unsigned index;
    bit [63:0] key;
    bit valid;
    bit clear;
    int buy;
    int sell;
    longint w_edge;
    longint b_edge;

    // Issue window from the frames file, and the beat of the write before
    int unsigned beat_first;
    int unsigned beat_last;
    int unsigned beat_after;
    rand int unsigned beat;

    constraint c_window {
      beat inside {[beat_first : beat_last]};
      beat >= beat_after;
    }

    function void time_in(int unsigned first, int unsigned last, int unsigned after, kw_rng rng);
      beat_first = first;
      beat_last = last;
      beat_after = after;
      this.srandom(rng.seed());
      rand_check(this.randomize(), "kw_live_write");
    endfunction
  endclass

  // Context in use from a sequence number on, and the idle time before its ARM
  class kw_swap_point;
    int unsigned seq;
    int unsigned ctx;
    kw_image image;

    int unsigned longest_delay = 100;
    rand int unsigned delay;
    rand bit prompt;

    constraint c_delay {
      delay <= longest_delay;
      prompt -> delay <= 3;
    }

    function void time_in(kw_rng rng);
      this.srandom(rng.seed());
      rand_check(this.randomize(), "kw_swap_point");
    endfunction
  endclass

  // Idle gaps and back-to-back bursts of frames, drawn afresh every epoch
  class kw_traffic_shape;
    kw_rng rng;
    int unsigned idle_limit;
    int unsigned frames_left;
    int unsigned burst_left;

    rand int unsigned epoch;
    rand int unsigned burst_longest;
    rand int unsigned short_longest;
    rand int unsigned long_longest;
    rand int unsigned long_pct;

    constraint c_epoch {epoch inside {[64 : 512]};}

    constraint c_burst {burst_longest inside {[1 : 12]};}

    constraint c_idle {
      if (idle_limit == 0) {
        short_longest == 0;
        long_longest == 0;
        long_pct == 0;
      } else {
        short_longest inside {[1 : 4]};
        short_longest <= idle_limit;
        long_longest inside {[short_longest : idle_limit]};
        long_longest >= (idle_limit + 1) / 2;
        long_pct inside {[5 : 40]};
      }
    }

    function new(int unsigned idle_limit, kw_rng rng);
      this.idle_limit = idle_limit;
      this.rng = rng;
    endfunction

    // Idle cycles before the next frame, at least the frame's own minimum
    function int unsigned gap(int unsigned least);
      int unsigned idle = 0;
      if (idle_limit == 0) return least;
      if (frames_left == 0) begin
        this.srandom(rng.seed());
        rand_check(this.randomize(), "kw_traffic_shape");
        frames_left = epoch;
        burst_left = 0;
      end
      frames_left--;

      // Per-frame choices stay on kw_rng, because randomize() per frame would slow the long runs
      if (burst_left > 0) burst_left--;
      else begin
        burst_left = rng.range(1, int'(burst_longest)) - 1;
        idle = (long_longest > short_longest && rng.chance(long_pct)) ?
            rng.range(int'(short_longest) + 1, int'(long_longest)) : rng.range(1, int'(short_longest));
      end
      return idle > least ? idle : least;
    endfunction
  endclass

  // One feature: its configuration and its run in the comparator pool
  class kw_feature_draw;
    kw_rng rng;
    bit [15:0] usable;
    bit any_allowed;
    int unsigned en_pct;
    int unsigned state_pct;
    bit saturate;
    bit paired;
    bit pair_en;
    bit [3:0] pair_desc;
    int unsigned room;
    int unsigned longest;
    int thresholds[$];

    // Modes, drawn before the solver runs
    bit want_en;
    bit want_state;
    bit any_desc;
    bit wide_shift;
    bit wide_offset;
    bit empty;
    bit spaced;

    rand bit en;
    rand bit use_state;
    rand bit [2:0] word;
    rand bit [3:0] desc;
    rand bit [15:0] desc_bit;
    rand bit [3:0] shift;
    rand int offset;
    rand int unsigned len;
    rand int unsigned skip;

    constraint c_enable {
      if (paired) {
        en == pair_en;
        use_state == (state_pct >= 100);
      } else {
        en == want_en;
        use_state == want_state;
      }
    }

    constraint c_desc {
      desc_bit == 16'(1) << desc;
      (paired && pair_en) -> desc == pair_desc;
      (!(paired && pair_en) && !any_desc) -> (desc_bit & usable) != 0;
    }

    constraint c_shift {
      (saturate && !wide_shift) -> shift == 0;
      (saturate && wide_shift) -> shift <= 3;
      (!saturate && !wide_shift) -> shift <= 2;
    }

    // Write signed ranges under if, because the simulator's solver never meets an implication
    // with a negative range
    constraint c_offset {
      if (!saturate && !wide_offset) offset inside {[-600 : 600]};
      if (saturate && !wide_offset) offset inside {[-2000000 : 2000000]};
    }

    // Run of at most 31 comparators inside the pool, after an optional unused stretch
    constraint c_len {
      len <= longest;
      len <= room;
      empty -> len == 0;
      (!empty && room > 0) -> len >= 1;
    }

    constraint c_skip {
      !spaced -> skip == 0;
      spaced -> skip <= (room - len) / 8;
    }

    // Draw branch percentages from kw_rng, because the simulator's solver finds dist constraints
    // unsatisfiable
    function void draw();
      want_en = rng.chance(en_pct);
      want_state = rng.chance(state_pct);
      any_desc = usable == 0 || (any_allowed && rng.chance(5));
      wide_shift = rng.chance(saturate ? 50 : 30);
      wide_offset = rng.chance(saturate ? 50 : 20);
      empty = rng.chance(10);
      spaced = rng.chance(40);
      thresholds.delete();
      this.srandom(rng.seed());
      rand_check(this.randomize(), "kw_feature_draw");
      if (thresholds.size() != len) $fatal(1, "kw_feature_draw: post_randomize() did not run");
    endfunction

    // Sort offset values, which are never negative. Per-threshold choices stay on kw_rng for speed.
    function void post_randomize();
      int vals[$];
      for (int k = 0; k < len; k++)
        vals.push_back(rng.chance(8) && k > 0 ? vals[k-1] :
                       32768 + (saturate ? rng.range(-32768, 32767) : rng.range(-5000, 5000)));
      vals.sort();
      if (rng.chance(10) && len > 0) vals[len-1] = 65535;
      if (rng.chance(10) && len > 0) vals[0] = 0;
      foreach (vals[k]) thresholds.push_back(vals[k] - 32768);
    endfunction
  endclass

  // Nodes and leaves of one tree. Per-node and per-leaf choices stay on kw_rng within the limits
  // that kw_ensemble drew, because a randomize() per node would take seconds per model.
  class kw_tree_draw;
    bit [4:0] node_feature[TreeNodes];
    bit [4:0] node_rank[TreeNodes];
    bit node_right[TreeNodes];
    int leaf[Leaves];

    function void fill(kw_rng rng, int unsigned run_len[Features], int unsigned right_pct,
                       int unsigned in_run_pct, int leaf_low, int leaf_high, bit [Features-1:0] node_mask,
                       int unsigned presence_pct);
      int unsigned allowed[$];
      for (int f = 0; f < Features; f++) if (node_mask[f]) allowed.push_back(f);
      if (allowed.size() == 0) $fatal(1, "kw_tree_draw: the node feature mask is empty");
      for (int n = 0; n < TreeNodes; n++) begin
        int unsigned f = allowed.size() == Features ? rng.below(Features) : allowed[rng.below(allowed.size())];
        node_feature[n] = 5'(f);
        node_rank[n] = 5'(rng.chance(in_run_pct) ? rng.below(run_len[f] + 1) : rng.below(32));
        node_right[n] = rng.chance(right_pct);

        // Make a share of the nodes see presence alone: no bin is above rank 31, so such a node goes
        // left when its feature is present and right when it is missing
        if (presence_pct > 0 && rng.chance(presence_pct)) begin
          node_rank[n] = 5'd31;
          node_right[n] = 1'b1;
        end
      end
      for (int l = 0; l < Leaves; l++) leaf[l] = rng.range(leaf_low, leaf_high);
    endfunction
  endclass

  // Update rules of one type
  class kw_type_rules;
    rand bit [2:0] op[StateWords];
    rand bit [3:0] desc[StateWords];
  endclass

  // Per-instrument action thresholds
  class kw_act_table;
    kw_rng rng;
    bit filled;
    int buy[Instruments];
    int sell[Instruments];

    rand int buy_low;
    rand int buy_high;
    rand int sell_low;
    rand int sell_high;
    rand int unsigned crossed_pct;

    constraint c_buy {
      buy_low inside {[-4000 : -1000]};
      buy_high inside {[30000 : 45000]};
    }

    constraint c_sell {
      sell_low inside {[-45000 : -30000]};
      sell_high inside {[1000 : 4000]};
    }

    constraint c_crossed {crossed_pct inside {[5 : 15]};}

    function new(kw_rng rng);
      this.rng = rng;
    endfunction

    function void draw();
      filled = 0;
      this.srandom(rng.seed());
      rand_check(this.randomize(), "kw_act_table");
      if (!filled) $fatal(1, "kw_act_table: post_randomize() did not run");
    endfunction

    // Per-instrument choices stay on kw_rng for speed; a crossed pair has sell at or above buy
    function void post_randomize();
      filled = 1;
      foreach (buy[i]) begin
        buy[i] = rng.range(buy_low, buy_high);
        sell[i] = rng.chance(crossed_pct) ? buy[i] + rng.range(0, 1000) : rng.range(sell_low, sell_high);
      end
    endfunction
  endclass

  // Random model that passes the ARM checks
  class kw_ensemble;
    kw_feed feed;
    kw_rng rng;
    bit saturate;
    bit missing;
    bit pinned_bias;
    int unsigned run_len[Features];

    // Edge feature of fcs_state_cam
    bit edge_mode;
    int unsigned edge_feature;

    rand int bias;
    rand int unsigned right_pct;
    rand int unsigned in_run_pct;
    rand int unsigned leaf_limit;

    // Keep a saturating bias within reach of the leaf sum of the build's tree count
    localparam int SaturatingHigh = (1 << 21) - 1 - 2048 * Cfg.trees;
    localparam int SaturatingLow = -(1 << 21) + 2048 * Cfg.trees;

    constraint c_bias {
      if (saturate && pinned_bias) bias inside {SaturatingHigh, SaturatingLow};
      else bias inside {[-20000 : 20000]};
    }

    // Share of right default directions, share of node ranks inside the feature's run, leaf range
    constraint c_trees {
      right_pct inside {[25 : 75]};
      in_run_pct inside {[75 : 95]};
      if (saturate) leaf_limit == 32767;
      else leaf_limit inside {[1000 : 3000]};
    }

    function new(kw_feed feed, kw_rng rng);
      this.feed = feed;
      this.rng = rng;
      saturate = feed.option("saturate", 0) != 0;
      missing = feed.option("missing", 0) != 0;
      edge_mode = feed.option("edge_word", -1) >= 0;
    endfunction

    // Draw every part and write it into img
    function void draw(kw_image img);
      for (int w = 0; w < ImageWords; w++) img.set(w, 0);
      pinned_bias = rng.chance(50);
      this.srandom(rng.seed());
      rand_check(this.randomize(), "kw_ensemble");
      draw_types(img);
      draw_features(img);
      img.set(ImageBiasAddr, 32'(bias));
      draw_trees(img);
      check_pool(img);
    endfunction

    // Types from the feed, update rules drawn
    function void draw_types(kw_image img);
      for (int t = 0; t < Types; t++) begin
        kw_layout lay = feed.layouts[t];
        kw_type_rules rules;
        if (!lay.used) continue;
        img.set(ImageTypeStride * t, {1'b1, 15'd0, 4'(lay.trigger), 4'(lay.key), 8'(lay.code)});
        for (int d = 0; d < Descs; d++)
          if (lay.desc_en[d])
            img.set(ImageTypeStride * t + ImageTypeDescBase + d,
                    {1'b1, lay.desc_signed[d], lay.desc_be[d], 2'd0, 3'(lay.desc_len[d] - 1), 16'd0,
                     8'(lay.desc_off[d])});
        rules = new();
        rules.srandom(rng.seed());
        rand_check(rules.randomize(), "kw_type_rules");
        restrict_rules(rules);
        if (edge_mode) edge_rules(t, rules);
        for (int w = 0; w < StateWords; w++)
          img.set(ImageTypeStride * t + ImageTypeUpdateBase + w, {13'd0, rules.op[w], 12'd0, rules.desc[w]});
      end
    endfunction

    // Redraw the update rules from the ops and descriptors that the feed allows, if it names them
    function void restrict_rules(kw_type_rules rules);
      bit [7:0] op_mask = 8'(feed.option("update_ops", 0));
      bit [15:0] desc_mask = 16'(feed.option("update_descs", 0));
      int unsigned ops[$];
      int unsigned descs[$];
      for (int op = 0; op < 8; op++) if (op_mask[op]) ops.push_back(op);
      for (int d = 0; d < Descs; d++) if (desc_mask[d]) descs.push_back(d);
      for (int w = 0; w < StateWords; w++) begin
        if (ops.size() > 0) rules.op[w] = 3'(ops[rng.below(ops.size())]);
        if (descs.size() > 0) rules.desc[w] = 4'(descs[rng.below(descs.size())]);
      end
    endfunction

    // Keep the edge word in every type but the edge writer, which increments it and keeps the
    // other words, so that the word is zero outside a frame whose writer update is held
    function void edge_rules(int unsigned t, kw_type_rules rules);
      int unsigned word = feed.option("edge_word");
      bit writer = t == feed.option("edge_writer", -1);
      if (writer || t == feed.option("edge_reader", -1)) foreach (rules.op[w]) rules.op[w] = 3'd0;
      rules.op[word] = writer ? 3'd4 : 3'd0;
    endfunction

    // Features on descriptors that some type enables, or on fixed pairs, with their runs placed in
    // a shuffled feature order
    function void draw_features(kw_image img);
      bit [15:0] mask = 16'(feed.option("feat_desc_mask", 'hFFFF));
      bit [15:0] pairs = 16'(feed.option("feat_pairs", 0));
      int unsigned per_desc = feed.option("feat_per_desc", 2);
      bit spread = feed.option("spread_pool", 0) != 0;
      bit pairs_only = pairs != 0 && feed.option("pool_pairs_only", 0) != 0;
      bit [15:0] usable = 0;
      bit [15:0] reserved = 0;
      int unsigned pair_of[Features];
      bit pair_en[Features];
      int unsigned order[Features];
      int unsigned cursor = 0;
      int unsigned k = 0;
      for (int d = 0; d < Descs; d++)
        for (int t = 0; t < Types; t++) if (mask[d] && feed.layouts[t].used && feed.layouts[t].desc_en[d]) usable[d] = 1;

      // Leave the descriptors of the edge types to the edge feature, so that it is the only feature
      // of an edge message
      if (edge_mode) begin
        kw_layout writer = feed.layouts[feed.option("edge_writer")];
        kw_layout reader = feed.layouts[feed.option("edge_reader")];
        for (int d = 0; d < Descs; d++) reserved[d] = writer.desc_en[d] || reader.desc_en[d];
        usable &= ~reserved;
        edge_feature = rng.below(Features);
      end
      for (int b = 0; b < Descs; b++) begin
        if (!pairs[b]) continue;
        for (int f = per_desc * k; f < per_desc * (k + 1) && f < Features; f++) begin
          pair_of[f] = b;
          pair_en[f] = 1;
        end
        k++;
      end

      // Shuffle the order in which runs are placed
      foreach (order[i]) order[i] = i;
      for (int i = Features - 1; i > 0; i--) begin
        int unsigned j = rng.below(i + 1);
        int unsigned held = order[i];
        order[i] = order[j];
        order[j] = held;
      end

      foreach (order[i]) begin
        int unsigned f = order[i];
        // Keep one comparator for each feature placed after this one, so that every run can have one
        int unsigned later = spread ? Features - 1 - i : 0;
        kw_feature_draw fd = new();

        // Leave the small pools of the reduced builds to the paired features, which alone are enabled
        if (pairs_only) begin
          later = 0;
          for (int j = i + 1; j < Features; j++) later += int'(pair_en[order[j]]);
        end
        fd.rng = rng;
        fd.usable = usable;
        fd.any_allowed = mask == 16'hFFFF && !edge_mode;
        fd.en_pct = missing ? 60 : 92;
        fd.state_pct = feed.option("state_features", 25);
        fd.saturate = saturate;
        fd.paired = pairs != 0;
        fd.pair_en = pair_en[f];
        fd.pair_desc = 4'(pair_of[f]);
        fd.room = Cfg.comparators - cursor > later ? Cfg.comparators - cursor - later : 0;
        if (pairs_only && !pair_en[f]) fd.room = 0;
        fd.longest = Cfg.thresholds;
        if (edge_mode && f == edge_feature) edge_draw(fd);
        else fd.draw();
        img.set(ImageFeatureBase + 2 * f, {fd.en, fd.use_state, 3'd0, fd.word, 4'd0, fd.desc, 12'd0, fd.shift});
        img.set(ImageFeatureBase + 2 * f + 1, 32'(fd.offset));
        cursor += fd.skip;
        foreach (fd.thresholds[r])
          img.set(ImagePoolBase + cursor + r, {1'b1, 2'd0, 5'(f), 3'd0, 5'(r), 16'(fd.thresholds[r])});
        cursor += fd.len;
        run_len[f] = fd.len;
      end
    endfunction

    // Edge feature with a single threshold at the edge value, so that the reader's field falls in
    // bin 1 with the edge word at zero and in bin 0 with it at one
    function void edge_draw(kw_feature_draw fd);
      if (fd.room == 0) $fatal(1, "kw_ensemble: no comparator left for the edge feature");
      fd.en = 1;
      fd.use_state = 1;
      fd.word = 3'(feed.option("edge_word"));
      fd.desc = 4'(feed.option("edge_desc"));
      fd.shift = 0;
      fd.offset = 0;
      fd.len = 1;
      fd.skip = 0;
      fd.thresholds.delete();
      fd.thresholds.push_back(feed.option("edge_value"));
    endfunction

    function void draw_trees(kw_image img);
      bit [Features-1:0] node_mask = Features'(feed.option("node_features", -1));
      int unsigned presence_pct = feed.option("presence_nodes", 0);
      if (edge_mode) node_mask[edge_feature] = 1'b0;
      for (int t = 0; t < Cfg.trees; t++) begin
        kw_tree_draw tree = new();
        tree.fill(rng, run_len, right_pct, in_run_pct, -int'(leaf_limit) - int'(saturate), int'(leaf_limit),
                  node_mask, presence_pct);

        // Put the root of tree 0 on the edge feature at rank 0, with every leaf on its left below
        // every leaf on its right. An edge message has no other feature, so its two bins give
        // different scores.
        if (edge_mode && t == 0) begin
          tree.node_feature[0] = 5'(edge_feature);
          tree.node_rank[0] = 5'd0;
          for (int l = 0; l < Leaves; l++)
            tree.leaf[l] = l < Leaves / 2 ? rng.range(-int'(leaf_limit), -1) : rng.range(0, int'(leaf_limit));
        end
        for (int n = 0; n < TreeNodes; n++)
          img.set(ImageNodeBase + ImageNodeStride * t + n,
                  {15'd0, tree.node_right[n], 3'd0, tree.node_rank[n], 3'd0, tree.node_feature[n]});
        for (int l = 0; l < Leaves; l++) img.set(ImageLeafBase + ImageLeafStride * t + l, 32'(tree.leaf[l]));
      end
    endfunction

    // Check the pool rule of the ARM checks on what was drawn
    function void check_pool(kw_image img);
      int last_index[Features];
      int last_value[Features];
      int unsigned count[Features];
      foreach (last_index[f]) last_index[f] = -1;
      for (int c = 0; c < PoolSize; c++) begin
        bit [31:0] v = img.word[ImagePoolBase+c];
        int unsigned f = v[28:24];
        if (!v[31]) continue;
        if (count[f] != v[20:16] || v[20:16] == 31 || (count[f] > 0 && (last_index[f] != c - 1 ||
            int'(signed'(v[15:0])) < last_value[f])))
          $fatal(1, "kw_ensemble: pool entry %0d of feature %0d breaks the pool rule", c, f);
        last_index[f] = c;
        last_value[f] = int'(signed'(v[15:0]));
        count[f]++;
      end
    endfunction
  endclass

  // Model whose score follows the bin of one feature, so that a field value picks the score. Its
  // rungs step across one end of the score range (side -1 the lowest score, +1 the highest), from
  // the deepest saturation that the leaves can reach to scores well inside the range.
  class kw_score_ladder;
    kw_feed feed;
    kw_rng rng;
    int side;
    bit pinned;
    int unsigned feature;
    int unsigned pool_start;
    int raw[Leaves];
    int raw_lowest;
    int raw_highest;

    // Distance of the bias from the limit, 0 when pinned
    rand int unsigned inset;

    constraint c_inset {
      inset <= 32767;
      pinned -> inset == 0;
    }

    localparam int ScoreLowest = -(1 << 21);
    localparam int ScoreHighest = (1 << 21) - 1;
    localparam int LeafLowest = -32768;
    localparam int LeafHighest = 32767;
    localparam int unsigned Rungs = Cfg.thresholds + 1;
    localparam int ReachLowest = LeafLowest * int'(Cfg.trees);
    localparam int ReachHighest = LeafHighest * int'(Cfg.trees);

    function new(kw_feed feed, kw_rng rng);
      this.feed = feed;
      this.rng = rng;
    endfunction

    function int bias();
      return side < 0 ? ScoreLowest + int'(inset) : ScoreHighest - int'(inset);
    endfunction

    // Leaf sum that puts the raw score past the limit by beyond (negative: inside), clamped to reach
    function int leaf_sum(int beyond);
      int sum = side < 0 ? -beyond - int'(inset) : beyond + int'(inset);
      if (sum < ReachLowest) sum = ReachLowest;
      if (sum > ReachHighest) sum = ReachHighest;
      return sum;
    endfunction

    function void draw(kw_image img);
      kw_ensemble types = new(feed, rng);
      int unsigned desc = feed.option("ladder_desc", 0);
      int sums[$];
      for (int w = 0; w < ImageWords; w++) img.set(w, 0);
      this.srandom(rng.seed());
      rand_check(this.randomize(), "kw_score_ladder");
      types.draw_types(img);

      // Place one feature on the ladder descriptor, thresholds 1 to Rungs - 1, so bin = clamp(v)
      feature = rng.below(Features);
      pool_start = rng.below(Cfg.comparators - Rungs + 2);
      img.set(ImageFeatureBase + 2 * feature, {1'b1, 1'b0, 3'd0, 3'd0, 4'd0, 4'(desc), 12'd0, 4'd0});
      img.set(ImageFeatureBase + 2 * feature + 1, 32'd0);
      for (int r = 0; r + 1 < Rungs; r++)
        img.set(ImagePoolBase + pool_start + r, {1'b1, 2'd0, 5'(feature), 3'd0, 5'(r), 16'(r + 1)});
      img.set(ImageBiasAddr, 32'(bias()));

      // Choose the rungs and shuffle them over the bins
      sums.push_back(side < 0 ? ReachLowest : ReachHighest);
      sums.push_back(side < 0 ? ReachHighest : ReachLowest);
      for (int beyond = 4; beyond >= -4; beyond--) sums.push_back(leaf_sum(beyond));
      sums.push_back(leaf_sum(32768));
      sums.push_back(leaf_sum(-32768));
      while (sums.size() < Rungs) sums.push_back(rng.range(ReachLowest, ReachHighest));
      for (int i = Rungs - 1; i > 0; i--) begin
        int unsigned j = rng.below(i + 1);
        int held = sums[i];
        sums[i] = sums[j];
        sums[j] = held;
      end

      // Walk every tree to leaf = bin, and split each rung's sum over the trees
      for (int t = 0; t < Cfg.trees; t++) begin
        for (int n = 0; n < TreeNodes; n++) begin
          int unsigned depth = $clog2(n + 2) - 1;
          int unsigned position = n + 1 - (1 << depth);
          int unsigned split = (position << (Cfg.depth - depth)) + (1 << (Cfg.depth - depth - 1));
          int unsigned rank = split - 1 > 31 ? 31 : split - 1;
          img.set(ImageNodeBase + ImageNodeStride * t + n, {15'd0, 1'b0, 3'd0, 5'(rank), 3'd0, 5'(feature)});
        end
      end
      for (int l = 0; l < Leaves; l++) begin
        int rest = l < Rungs ? sums[l] : 0;
        for (int t = 0; t < Cfg.trees; t++) begin
          int after = int'(Cfg.trees) - 1 - t;
          int low = rest - LeafHighest * after;
          int high = rest + (-LeafLowest) * after;
          int leaf;
          if (low < LeafLowest) low = LeafLowest;
          if (high > LeafHighest) high = LeafHighest;
          leaf = l < Rungs ? rng.range(low, high) : rng.range(LeafLowest, LeafHighest);
          rest -= leaf;
          img.set(ImageLeafBase + ImageLeafStride * t + l, 32'(leaf));
        end
        raw[l] = l < Rungs ? bias() + sums[l] : 0;
      end
      raw_lowest = raw[0];
      raw_highest = raw[0];
      for (int l = 1; l < Rungs; l++) begin
        if (raw[l] < raw_lowest) raw_lowest = raw[l];
        if (raw[l] > raw_highest) raw_highest = raw[l];
      end
      types.check_pool(img);
    endfunction
  endclass
