// Feature and binner unit testbench

module tb_binner;
  import kw_pkg::*;

  // Class members read through handles and int loop indices look unused to the lint
  /* verilator lint_off UNUSEDSIGNAL */

  // The layout build's pool of 256 comparators keeps the build short, and its 8 comparator groups
  // and 8 trees still give every broadcast several copies. The top-level tests run the shipped pool
  // of 1,024. For the same reason every loop carries unroll_disable, because Verilator would
  // otherwise unroll the checks of 32 features at each of their call sites.
  localparam kw_cfg_t CFG = KW_CFG_PNR;
  `include "kw_types.svh"

  localparam int Features = CFG.features;
  localparam int Comparators = CFG.comparators;
  localparam int FieldLanes = SlotFieldLanes;
  localparam int FeatureLanes = SlotFeatureLanes;
  localparam int HalfFieldLanes = CFG.field_lanes;
  localparam int HalfFeatureLanes = CFG.feature_lanes;
  localparam int Words = CFG.state_words;
  localparam int MaxRun = CFG.thresholds;
  localparam int Groups = ComparatorCopies;
  localparam int Trees = CFG.trees;
  localparam int Depth = 4;
  localparam int ErrorLimit = 10;

  // Cycles from a shadow write to the first readback request that kw_ctx may issue. A write waits
  // until every readback request in flight has been answered.
  localparam int WriteToRead = 2;

  // Pool layouts
  localparam int LayoutRandom = 0;
  localparam int LayoutEnds = 1;
  localparam int LayoutFull = 2;
  localparam int LayoutEqual = 3;

  // Feature setups
  localparam int SetupPlain = 0;
  localparam int SetupRandom = 1;

  // ------------------------------------------------------------------
  // Slot transaction

  /* verilator lint_off DECLFILENAME */
  class slot_txn;
    int id;
    bit valid;
    bit first;
    bit parity;
    bit context_id;
    bit no_model;
    bit unknown_type;
    bit lane_valid[FieldLanes];
    int lane_desc[FieldLanes];
    bit lane_feeds[FieldLanes];
    bit lane_after_key[FieldLanes];
    logic signed [FieldWidth-1:0] lane_value[FieldLanes];
    logic [StateWidth-1:0] words[Words];

    // Expected results
    bit present[Features];
    int lane_of[Features];
    int value_of[Features];
    int overflow;

    function new();
      id = 0;
      valid = 0;
      first = 0;
      parity = 0;
      context_id = 0;
      no_model = 0;
      unknown_type = 0;
      overflow = 0;
      /*verilator unroll_disable*/
      for (int k = 0; k < FieldLanes; k++) begin
        lane_valid[k] = 0;
        lane_desc[k] = 0;
        lane_feeds[k] = 0;
        lane_after_key[k] = 0;
        lane_value[k] = '0;
      end
      for (int w = 0; w < Words; w++) words[w] = '0;
      /*verilator unroll_disable*/
      for (int f = 0; f < Features; f++) begin
        present[f]  = 0;
        lane_of[f]  = 0;
        value_of[f] = 0;
      end
    endfunction
  endclass

  // Shadow write or readback request, with the answer expected when the request is queued
  class access_txn;
    bit read;
    int copy;
    int unsigned address;
    int unsigned data;
    bit after_write;
    int unsigned expected_feature[4];
    int unsigned expected_binner[4];

    function new();
      read = 0;
      copy = 0;
      address = 0;
      data = 0;
      after_write = 0;
      for (int k = 0; k < 4; k++) begin
        expected_feature[k] = 0;
        expected_binner[k]  = 0;
      end
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  // ------------------------------------------------------------------
  // Clock, reset and units

  logic            clk;
  logic            rst_n;

  slot_t           slot_early;
  lsel_bus_t       select;
  field_bus_t      fields;
  slot_t           slot_state;
  words_t          words;
  shw_t            shadow;
  rbq_t            readback;
  rbq_t            readback_late;
  rbd_t            readback_feature;
  rbd_t            readback_binner;
  fmap_copies_t    feature_map;
  context_copies_t map_context;
  flane_copies_t   feature_lanes;
  context_copies_t lane_context;
  slot_t           slot_feature;
  cnt_feature_t    count_feature;
  slot_t           slot_binner;
  tslot_bus_t      tree_slot;
  fbin_copies_t    feature_bins;

  initial clk = 1'b0;
  always #5 clk = !clk;

  kw_feature #(
      .CFG             (CFG),
      .slot_t          (slot_t),
      .lsel_bus_t      (lsel_bus_t),
      .field_bus_t     (field_bus_t),
      .words_t         (words_t),
      .fmap_t          (fmap_t),
      .flane_bus_t     (flane_bus_t),
      .fmap_copies_t   (fmap_copies_t),
      .flane_copies_t  (flane_copies_t),
      .context_copies_t(context_copies_t),
      .shw_t           (shw_t),
      .rbq_t           (rbq_t),
      .rbd_t           (rbd_t),
      .cnt_feature_t   (cnt_feature_t)
  ) u_feature (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_early_i  (slot_early),
      .select_i      (select),
      .field_i       (fields),
      .slot_i        (slot_state),
      .words_i       (words),
      .shadow_i      (shadow),
      .readback_i    (readback_late),
      .readback_o    (readback_feature),
      .map_o         (feature_map),
      .map_context_o (map_context),
      .lane_o        (feature_lanes),
      .lane_context_o(lane_context),
      .slot_o        (slot_feature),
      .count_o       (count_feature)
  );

  kw_binner #(
      .CFG             (CFG),
      .slot_t          (slot_t),
      .fmap_t          (fmap_t),
      .flane_bus_t     (flane_bus_t),
      .fbin_bus_t      (fbin_bus_t),
      .fmap_copies_t   (fmap_copies_t),
      .flane_copies_t  (flane_copies_t),
      .context_copies_t(context_copies_t),
      .tslot_t         (tslot_t),
      .tslot_bus_t     (tslot_bus_t),
      .fbin_copies_t   (fbin_copies_t),
      .shw_t           (shw_t),
      .rbq_t           (rbq_t),
      .rbd_t           (rbd_t)
  ) u_binner (
      .clk           (clk),
      .rst_n         (rst_n),
      .map_i         (feature_map),
      .map_context_i (map_context),
      .slot_i        (slot_feature),
      .lane_i        (feature_lanes),
      .lane_context_i(lane_context),
      .shadow_i      (shadow),
      .readback_i    (readback),
      .readback_o    (readback_binner),
      .slot_o        (slot_binner),
      .tree_slot_o   (tree_slot),
      .bin_o         (feature_bins)
  );

  // ------------------------------------------------------------------
  // Model configuration

  bit feat_enable[2][Features];
  bit feat_state[2][Features];
  int feat_word[2][Features];
  int feat_desc[2][Features];
  int feat_shift[2][Features];
  int feat_offset[2][Features];

  bit pool_valid[2][Comparators];
  int pool_feature[2][Comparators];
  int pool_rank[2][Comparators];
  int pool_threshold[2][Comparators];

  // Runs as seen from the pool, rebuilt after every load
  int run_first[2][Features];
  int run_length[2][Features];

  // Shadow writes and readback requests waiting for the bus, in order, and the requests in flight
  access_txn accesses[$];
  access_txn requests[ReadbackLatency];
  int since_write;

  slot_txn pipe[Depth];
  int next_id;
  int errors;
  int slots_checked;
  int bins_checked;
  int words_read;
  int reads_after_write;

  // Coverage
  int cover_equal;
  int cover_below;
  int cover_equal_thresholds;
  int cover_empty_run;
  int cover_full_run;
  int cover_full_top;
  int cover_full_bottom;
  int cover_low_end;
  int cover_high_end;
  int cover_context[2];
  int cover_lane[FeatureLanes];
  int cover_overflow;
  int cover_saturate_high;
  int cover_saturate_low;
  int cover_state;

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int random_threshold();
    case ($urandom_range(
        0, 9
    ))
      0: return -32768;
      1: return 32767;
      2, 3: return random_range(-8, 8);
      default: return random_range(-32768, 32767);
    endcase
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= ErrorLimit) $fatal(1, "too many errors");
  endfunction

  // ------------------------------------------------------------------
  // Configuration generation

  function automatic int unsigned feature_cfg_word(int copy, int f);
    int unsigned word;
    word = $urandom & 32'h38F0_FFF0;
    word[31] = feat_enable[copy][f];
    word[30] = feat_state[copy][f];
    word[26:24] = 3'(feat_word[copy][f]);
    word[19:16] = 4'(feat_desc[copy][f]);
    word[3:0] = 4'(feat_shift[copy][f]);
    return word;
  endfunction

  function automatic int unsigned pool_word(int copy, int c);
    int unsigned word;
    word = $urandom & 32'h60E0_0000;
    word[31] = pool_valid[copy][c];
    word[28:24] = 5'(pool_feature[copy][c]);
    word[20:16] = 5'(pool_rank[copy][c]);
    word[15:0] = 16'(pool_threshold[copy][c]);
    return word;
  endfunction

  function automatic void build_features(int copy, int setup);
    /*verilator unroll_disable*/
    for (int f = 0; f < Features; f++) begin
      feat_enable[copy][f] = ($urandom_range(0, 9) != 0);
      feat_desc[copy][f]   = ($urandom_range(0, 3) == 0) ? random_range(0, 15) : random_range(0, 7);
      feat_word[copy][f]   = random_range(0, Words - 1);
      if (setup == SetupPlain) begin
        feat_state[copy][f]  = 0;
        feat_shift[copy][f]  = 0;
        feat_offset[copy][f] = 0;
      end else begin
        feat_state[copy][f] = ($urandom_range(0, 2) == 0);
        feat_shift[copy][f] = ($urandom_range(0, 1) == 0) ? 0 : random_range(0, 15);
        feat_offset[copy][f] = ($urandom_range(0, 1) == 0) ? random_range(-1000, 1000) :
            int'($urandom);
      end
    end
  endfunction

  function automatic void build_pool(int copy, int layout);
    int order[Features];
    int lengths[Features];
    int gaps[Features+1];
    int used;
    int spare;
    int position;
    int values[$];

    // Start from junk in every invalid entry
    /*verilator unroll_disable*/
    for (int c = 0; c < Comparators; c++) begin
      pool_valid[copy][c] = 0;
      pool_feature[copy][c] = random_range(0, Features - 1);
      pool_rank[copy][c] = random_range(0, 31);
      pool_threshold[copy][c] = random_threshold();
    end

    // Choose run lengths, in random order until the pool is used up
    for (int f = 0; f < Features; f++) order[f] = f;
    order.shuffle();
    used = 0;
    /*verilator unroll_disable*/
    for (int i = 0; i < Features; i++) begin
      int f;
      f = order[i];
      case (layout)
        LayoutFull:  lengths[f] = MaxRun;
        LayoutEqual: lengths[f] = random_range(0, MaxRun);
        default begin
          case ($urandom_range(
              0, 9
          ))
            0, 1: lengths[f] = 0;
            2: lengths[f] = 1;
            3, 4: lengths[f] = MaxRun;
            default: lengths[f] = random_range(2, MaxRun);
          endcase
        end
      endcase
      if (used + lengths[f] > Comparators) lengths[f] = 0;
      used += lengths[f];
    end

    // Spread the spare entries over the gaps
    spare = Comparators - used;
    for (int g = 0; g <= Features; g++) gaps[g] = 0;
    while (spare > 0) begin
      int g;
      g = random_range(0, Features);
      gaps[g]++;
      spare--;
    end
    if (layout == LayoutEnds || layout == LayoutFull) begin
      int first;
      int last;
      first = Features;
      last  = 0;
      /*verilator unroll_disable*/
      for (int i = 0; i < Features; i++) begin
        if (lengths[order[i]] > 0) begin
          if (first == Features) first = i;
          last = i;
        end
      end
      // Move the gaps before the first run and after the last one in front of the last run
      /*verilator unroll_disable*/
      for (int g = 0; g <= Features; g++) begin
        if (last > first && g != last && (g <= first || g > last)) begin
          gaps[last] += gaps[g];
          gaps[g] = 0;
        end
      end
    end

    // Place runs with ascending thresholds
    position = 0;
    /*verilator unroll_disable*/
    for (int i = 0; i < Features; i++) begin
      int f;
      f = order[i];
      position += gaps[i];
      run_first[copy][f]  = position;
      run_length[copy][f] = lengths[f];
      values.delete();
      /*verilator unroll_disable*/
      for (int r = 0; r < lengths[f]; r++) begin
        if (layout == LayoutEqual) begin
          values.push_back((r == 0 || $urandom_range(0, 3) != 0) ? random_range(-3, 3
                           ) * 100 : values[r-1]);
        end else if ($urandom_range(0, 4) == 0 && r > 0) begin
          values.push_back(values[r-1]);
        end else begin
          values.push_back(random_threshold());
        end
      end

      // Sort on the threshold plus 32768. Verilator 5.052 sorts an int queue as unsigned, which
      // puts negative thresholds after positive ones and breaks the pool rule.
      values.sort() with (item + 32768);

      // Check the run against the pool rule
      /*verilator unroll_disable*/
      for (int r = 1; r < lengths[f]; r++) begin
        if (values[r] < values[r-1]) begin
          $fatal(1, "feature %0d threshold %0d at rank %0d is below %0d", f, values[r], r,
                 values[r-1]);
        end
      end

      /*verilator unroll_disable*/
      for (int r = 0; r < lengths[f]; r++) begin
        pool_valid[copy][position+r] = 1;
        pool_feature[copy][position+r] = f;
        pool_rank[copy][position+r] = r;
        pool_threshold[copy][position+r] = values[r];
      end
      position += lengths[f];
    end
  endfunction

  function automatic void queue_write(int copy, int unsigned address, int unsigned data);
    access_txn a;
    a = new();
    a.copy = copy;
    a.address = address;
    a.data = data;
    accesses.push_back(a);
  endfunction

  // Queue the whole image of one copy
  function automatic void queue_copy(int copy);
    /*verilator unroll_disable*/
    for (int f = 0; f < Features; f++) begin
      queue_write(copy, ImageFeatureBase + 2 * f, feature_cfg_word(copy, f));
      queue_write(copy, ImageFeatureBase + 2 * f + 1, feat_offset[copy][f]);
    end
    /*verilator unroll_disable*/
    for (int c = 0; c < Comparators; c++) begin
      queue_write(copy, ImagePoolBase + c, pool_word(copy, c));
    end
  endfunction

  // Words of one image address as the units store them, zero outside their ranges
  function automatic int unsigned stored_feature_word(int copy, int unsigned address);
    int f;
    if (address < ImageFeatureBase || address >= ImageFeatureBase + 2 * Features) return 0;
    f = (address - ImageFeatureBase) / 2;
    return address[0] ? feat_offset[copy][f] : feature_cfg_word(copy, f) & 32'hC70F_000F;
  endfunction

  function automatic int unsigned stored_pool_word(int copy, int unsigned address);
    if (address < ImagePoolBase || address >= ImagePoolBase + Comparators) return 0;
    return pool_word(copy, address - ImagePoolBase) & 32'h9F1F_FFFF;
  endfunction

  // Queue a read of the four words around an address, expecting the image as queued so far
  function automatic void queue_read(int copy, int unsigned address, bit after_write);
    access_txn a;
    a = new();
    a.read = 1;
    a.copy = copy;
    a.address = address & ~32'd3;
    a.after_write = after_write;
    for (int k = 0; k < 4; k++) begin
      a.expected_feature[k] = stored_feature_word(copy, a.address + k);
      a.expected_binner[k]  = stored_pool_word(copy, a.address + k);
    end
    accesses.push_back(a);
  endfunction

  // Change one word of the model as a shadow write of it would
  function automatic void model_write(int copy, int unsigned address, int unsigned data);
    if (address >= ImagePoolBase && address < ImagePoolBase + Comparators) begin
      int c;
      c = address - ImagePoolBase;
      pool_valid[copy][c] = data[31];
      pool_feature[copy][c] = int'(data[24+:FeatureIndexWidth]);
      pool_rank[copy][c] = int'(data[20:16]);
      pool_threshold[copy][c] = int'($signed(data[15:0]));
    end else if (address >= ImageFeatureBase && address < ImageFeatureBase + 2 * Features) begin
      int f;
      f = (address - ImageFeatureBase) / 2;
      if (address[0]) begin
        feat_offset[copy][f] = int'(data);
      end else begin
        feat_enable[copy][f] = data[31];
        feat_state[copy][f]  = data[30];
        feat_word[copy][f]   = int'(data[26:24]);
        feat_desc[copy][f]   = int'(data[19:16]);
        feat_shift[copy][f]  = int'(data[3:0]);
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Reference model

  // Count the thresholds of a feature at or below a value, straight from the pool
  function automatic int expected_bin(int copy, int f, int value);
    int count;
    count = 0;
    /*verilator unroll_disable*/
    for (int c = 0; c < Comparators; c++) begin
      if (pool_valid[copy][c] && pool_feature[copy][c] == f &&
          pool_threshold[copy][c] <= value) begin
        count++;
      end
    end
    return count;
  endfunction

  // sat16(((x - s) - OFFSET) >>> SHIFT) in wide signed arithmetic
  function automatic int expected_value(int copy, int f, logic signed [FieldWidth-1:0] x,
                                        logic [StateWidth-1:0] word);
    logic signed [127:0] wide;
    wide = 128'(x);
    if (feat_state[copy][f]) wide = wide - 128'($signed(word));
    wide = wide - 128'(feat_offset[copy][f]);
    wide = wide >>> feat_shift[copy][f];
    if (wide > 32767) return 32767;
    if (wide < -32768) return -32768;
    return int'(wide);
  endfunction

  function automatic bit lane_feeds_feature(slot_txn t, int lane, int f);
    int copy;
    copy = int'(t.context_id);
    return feat_enable[copy][f] && t.lane_valid[lane] && t.lane_feeds[lane] &&
        t.lane_desc[lane] == feat_desc[copy][f] && (!feat_state[copy][f] || t.lane_after_key[lane]);
  endfunction

  function automatic void predict(slot_txn t);
    int copy;
    int granted;
    copy = int'(t.context_id);
    t.overflow = 0;
    if (!t.valid || t.no_model) return;
    /*verilator unroll_disable*/
    for (int h = 0; h < 2; h++) begin
      granted = 0;
      /*verilator unroll_disable*/
      for (int f = 0; f < Features; f++) begin
        /*verilator unroll_disable*/
        for (int k = 0; k < HalfFieldLanes; k++) begin
          int lane;
          lane = h * HalfFieldLanes + k;
          if (lane_feeds_feature(t, lane, f)) begin
            if (granted < HalfFeatureLanes) begin
              t.present[f] = 1;
              t.lane_of[f] = h * HalfFeatureLanes + granted;
              t.value_of[f] =
                  expected_value(copy, f, t.lane_value[lane], t.words[feat_word[copy][f]]);
            end else if (!t.unknown_type) begin
              t.overflow++;
            end
            granted++;
          end
        end
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Stimulus

  function automatic logic signed [FieldWidth-1:0] field_for(slot_txn t, int lane);
    int copy;
    int target;
    int value;
    int thresholds[$];
    logic signed [127:0] wide;

    copy   = int'(t.context_id);
    target = -1;
    /*verilator unroll_disable*/
    for (int f = Features - 1; f >= 0; f--) begin
      if (lane_feeds_feature(t, lane, f)) target = f;
    end

    // Saturating and untargeted fields
    if (target < 0 || $urandom_range(0, 6) == 0) begin
      case ($urandom_range(
          0, 3
      ))
        0: return FieldWidth'($signed({$urandom, $urandom}));
        1: return FieldWidth'({$urandom, $urandom});
        2: return FieldWidth'(random_range(-40000, 40000));
        default: return FieldWidth'(random_range(-100, 100));
      endcase
    end

    // Aim the first feature of the lane at one of its thresholds
    /*verilator unroll_disable*/
    for (int r = 0; r < run_length[copy][target]; r++) begin
      thresholds.push_back(pool_threshold[copy][run_first[copy][target]+r]);
    end
    if (thresholds.size() > 0 && $urandom_range(0, 4) != 0) begin
      value = thresholds[$urandom_range(0, thresholds.size()-1)] + random_range(-1, 1);
    end else if ($urandom_range(0, 3) == 0) begin
      value = ($urandom_range(0, 1) == 0) ? -32768 : 32767;
    end else begin
      value = random_range(-32768, 32767);
    end
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;

    // Undo shift, offset and state word
    wide = 128'(value) <<< feat_shift[copy][target];
    wide = wide + 128'($urandom_range(0, (1 << feat_shift[copy][target]) - 1));
    wide = wide + 128'(feat_offset[copy][target]);
    if (feat_state[copy][target]) wide = wide + 128'($signed(t.words[feat_word[copy][target]]));
    return FieldWidth'(wide);
  endfunction

  function automatic slot_txn make_slot(int context_mask);
    slot_txn t;
    int descs[16];
    t = new();
    t.id = next_id++;
    t.valid = ($urandom_range(0, 15) != 0);
    t.first = 1'($urandom_range(0, 1));
    t.parity = 1'($urandom_range(0, 1));
    case (context_mask)
      1: t.context_id = 0;
      2: t.context_id = 1;
      default: t.context_id = 1'($urandom_range(0, 1));
    endcase
    t.no_model = t.valid && ($urandom_range(0, 31) == 0);
    t.unknown_type = t.valid && !t.no_model && ($urandom_range(0, 31) == 0);
    /*verilator unroll_disable*/
    for (int w = 0; w < Words; w++) begin
      t.words[w] = ($urandom_range(0, 2) == 0) ?
          64'($signed(random_range(-50000, 50000))) : {$urandom, $urandom};
    end

    // Distinct descriptors over the slot, garbage in empty lanes
    for (int d = 0; d < 16; d++) descs[d] = d;
    descs.shuffle();
    /*verilator unroll_disable*/
    for (int k = 0; k < FieldLanes; k++) begin
      t.lane_desc[k] = descs[k];
      t.lane_valid[k] = t.valid && !t.unknown_type && ($urandom_range(0, 4) != 0);
      t.lane_feeds[k] = ($urandom_range(0, 7) != 0);
      t.lane_after_key[k] = ($urandom_range(0, 3) != 0);
    end
    /*verilator unroll_disable*/
    for (int k = 0; k < FieldLanes; k++) begin
      t.lane_value[k] = field_for(t, k);
    end
    predict(t);
    return t;
  endfunction

  // ------------------------------------------------------------------
  // Drive and check

  task automatic drive(slot_txn early, slot_txn field_txn, slot_txn state_txn);
    slot_early = '0;
    select = '0;
    fields = '0;
    slot_state = '0;
    words = '0;

    if (early != null) begin
      slot_early.valid = early.valid;
      slot_early.context_id = early.context_id;
      slot_early.no_model = early.no_model;
      slot_early.unknown_type = early.unknown_type;
      slot_early.message_sequence = SequenceWidth'(early.id);
      /*verilator unroll_disable*/
      for (int k = 0; k < FieldLanes; k++) begin
        select[k].valid = early.lane_valid[k];
        select[k].desc = DescIndexWidth'(early.lane_desc[k]);
        select[k].feeds = early.lane_feeds[k];
        select[k].after_key = early.lane_after_key[k];
      end
    end

    if (field_txn != null) begin
      /*verilator unroll_disable*/
      for (int k = 0; k < FieldLanes; k++) begin
        fields[k].select.valid = field_txn.lane_valid[k];
        fields[k].select.desc = DescIndexWidth'(field_txn.lane_desc[k]);
        fields[k].select.feeds = field_txn.lane_feeds[k];
        fields[k].select.after_key = field_txn.lane_after_key[k];
        fields[k].value = field_txn.lane_value[k];
      end
    end

    if (state_txn != null) begin
      slot_state.valid = state_txn.valid;
      slot_state.first = state_txn.first;
      slot_state.parity = state_txn.parity;
      slot_state.context_id = state_txn.context_id;
      slot_state.no_model = state_txn.no_model;
      slot_state.unknown_type = state_txn.unknown_type;
      slot_state.message_sequence = SequenceWidth'(state_txn.id);
      slot_state.hit = 1'b1;
      for (int w = 0; w < Words; w++) words[w] = state_txn.words[w];
    end
  endtask

  function automatic bit reads_in_flight();
    for (int k = 0; k < ReadbackLatency; k++) begin
      if (requests[k] != null) return 1;
    end
    return 0;
  endfunction

  // Drive the next shadow write or readback request with the spacing that kw_ctx keeps, and the
  // request of two cycles before to kw_feature
  task automatic drive_access();
    access_txn a;
    shadow = '0;
    readback = '0;
    readback_late = '0;
    for (int k = ReadbackLatency - 1; k > 0; k--) requests[k] = requests[k-1];
    requests[0] = null;
    since_write++;

    if (accesses.size() > 0) begin
      a = accesses[0];
      if (a.read && since_write >= WriteToRead) begin
        void'(accesses.pop_front());
        readback.valid = 1'b1;
        readback.copy = 1'(a.copy);
        readback.address = ImageAddrWidth'(a.address);
        requests[0] = a;
      end else if (!a.read && !reads_in_flight()) begin
        void'(accesses.pop_front());
        shadow.valid = 1'b1;
        shadow.copy = 1'(a.copy);
        shadow.address = ImageAddrWidth'(a.address);
        shadow.data = a.data;
        since_write = 0;
      end
    end

    a = requests[ReadbackLatency-1];
    if (a != null) begin
      readback_late.valid = 1'b1;
      readback_late.copy = 1'(a.copy);
      readback_late.address = ImageAddrWidth'(a.address);
    end
  endtask

  // Check both answers to a request, or that both units stay silent
  task automatic check_answer(access_txn a);
    /*verilator unroll_disable*/
    for (int k = 0; k < 4; k++) begin
      int unsigned expected_feature;
      int unsigned expected_binner;
      expected_feature = (a == null) ? 0 : a.expected_feature[k];
      expected_binner  = (a == null) ? 0 : a.expected_binner[k];
      if (readback_feature[32*k+:32] != expected_feature) begin
        fail($sformatf(
             "feature readback copy %0d word %h: %h, expected %h",
             (a == null) ? -1 : a.copy,
             (a == null) ? 0 : a.address + k,
             readback_feature[32*k+:32],
             expected_feature
             ));
      end
      if (readback_binner[32*k+:32] != expected_binner) begin
        fail($sformatf(
             "binner readback copy %0d word %h: %h, expected %h",
             (a == null) ? -1 : a.copy,
             (a == null) ? 0 : a.address + k,
             readback_binner[32*k+:32],
             expected_binner
             ));
      end
    end
    if (a != null) begin
      words_read += 4;
      if (a.after_write) reads_after_write++;
    end
  endtask

  task automatic check_count(slot_txn t);
    int expected;
    expected = (t == null) ? 0 : t.overflow;
    if (int'(count_feature.feature_overflow) != expected) begin
      fail($sformatf("overflow count %0d, expected %0d", count_feature.feature_overflow, expected));
    end
    if (expected > 0) cover_overflow++;
  endtask

  task automatic check_map(slot_txn t);
    bit context_id;
    context_id = (t != null) && t.context_id;
    /*verilator unroll_disable*/
    for (int g = 0; g < Groups; g++) begin
      if (map_context[g] != context_id) begin
        fail($sformatf("map context copy %0d is %0b, expected %0b", g, map_context[g], context_id));
      end
      /*verilator unroll_disable*/
      for (int f = 0; f < Features; f++) begin
        bit present;
        present = (t != null) && t.present[f];
        if (feature_map[g][f].present != present) begin
          fail($sformatf(
               "slot %0d feature %0d map copy %0d present %0b, expected %0b",
               (t == null) ? -1 : t.id,
               f,
               g,
               feature_map[g][f].present,
               present
               ));
        end else if (present && int'(feature_map[g][f].lane) != t.lane_of[f]) begin
          fail($sformatf(
               "slot %0d feature %0d map copy %0d in lane %0d, expected %0d",
               t.id,
               f,
               g,
               feature_map[g][f].lane,
               t.lane_of[f]
               ));
        end
      end
    end
  endtask

  task automatic check_lanes(slot_txn t);
    bit valid  [FeatureLanes];
    int feature[FeatureLanes];

    /*verilator unroll_disable*/
    for (int l = 0; l < FeatureLanes; l++) begin
      valid[l]   = 0;
      feature[l] = 0;
    end
    if (t != null) begin
      /*verilator unroll_disable*/
      for (int f = 0; f < Features; f++) begin
        if (t.present[f]) begin
          valid[t.lane_of[f]]   = 1;
          feature[t.lane_of[f]] = f;
        end
      end
    end

    if (slot_feature.valid != ((t != null) && t.valid)) begin
      fail($sformatf("feature slot valid %0b", slot_feature.valid));
    end else if (t != null && t.valid && int'(slot_feature.message_sequence) != t.id) begin
      fail($sformatf("feature slot %0d, expected %0d", slot_feature.message_sequence, t.id));
    end

    /*verilator unroll_disable*/
    for (int g = 0; g < Groups; g++) begin
      bit context_id;
      context_id = (t != null) && t.context_id;
      if (lane_context[g] != context_id) begin
        fail($sformatf("lane context copy %0d is %0b, expected %0b", g, lane_context[g], context_id
             ));
      end
      /*verilator unroll_disable*/
      for (int l = 0; l < FeatureLanes; l++) begin
        if (feature_lanes[g][l].valid != valid[l]) begin
          fail(
              $sformatf(
              "lane %0d copy %0d valid %0b, expected %0b", l, g, feature_lanes[g][l].valid, valid[l]
              ));
        end else if (valid[l]) begin
          int f;
          logic signed [FeatureWidth-1:0] value;
          f = feature[l];
          value = feature_lanes[g][l].value;
          if (int'(feature_lanes[g][l].feature) != f) begin
            fail($sformatf(
                 "lane %0d copy %0d feature %0d, expected %0d", l, g, feature_lanes[g][l].feature, f
                 ));
          end else if (value != FeatureWidth'(t.value_of[f])) begin
            fail($sformatf(
                 "slot %0d feature %0d copy %0d value %0d, expected %0d",
                 t.id,
                 f,
                 g,
                 value,
                 t.value_of[f]
                 ));
          end
          if (g == 0 && t.value_of[f] == 32767) cover_saturate_high++;
          if (g == 0 && t.value_of[f] == -32768) cover_saturate_low++;
          if (g == 0 && feat_state[t.context_id][f]) cover_state++;
        end
      end
    end
  endtask

  task automatic check_bins(slot_txn t);
    tslot_t expected_slot;
    if (slot_binner.valid != ((t != null) && t.valid)) begin
      fail($sformatf("binner slot valid %0b", slot_binner.valid));
    end else if (t != null && t.valid && int'(slot_binner.message_sequence) != t.id) begin
      fail($sformatf("binner slot %0d, expected %0d", slot_binner.message_sequence, t.id));
    end

    // Every tree gets the valid, first, parity and context of the slot
    expected_slot = '0;
    if (t != null) begin
      expected_slot.valid = t.valid;
      expected_slot.first = t.first;
      expected_slot.parity = t.parity;
      expected_slot.context_id = t.context_id;
    end
    /*verilator unroll_disable*/
    for (int tree = 0; tree < Trees; tree++) begin
      if (tree_slot[tree] != expected_slot) begin
        fail($sformatf(
             "slot %0d tree %0d slot copy %b, expected %b",
             (t == null) ? -1 : t.id,
             tree,
             tree_slot[tree],
             expected_slot
             ));
      end
    end

    /*verilator unroll_disable*/
    for (int f = 0; f < Features; f++) begin
      bit present;
      int expected;
      present  = (t != null) && t.present[f];
      expected = present ? expected_bin(int'(t.context_id), f, t.value_of[f]) : 0;

      // Compare the bin of every tree
      /*verilator unroll_disable*/
      for (int tree = 0; tree < Trees; tree++) begin
        if (feature_bins[tree][f].present != present) begin
          fail($sformatf(
               "feature %0d tree %0d bin present %0b, expected %0b",
               f,
               tree,
               feature_bins[tree][f].present,
               present
               ));
        end else if (int'(feature_bins[tree][f].bin) != expected) begin
          fail($sformatf(
               "slot %0d feature %0d tree %0d value %0d bin %0d, expected %0d",
               (t == null) ? -1 : t.id,
               f,
               tree,
               present ? t.value_of[f] : 0,
               feature_bins[tree][f].bin,
               expected
               ));
        end
      end

      if (present) begin
        int copy;
        int value;
        int first;
        int length;
        copy  = int'(t.context_id);
        value = t.value_of[f];
        bins_checked++;

        // Coverage of the cases that matter at a run boundary
        first  = run_first[copy][f];
        length = run_length[copy][f];
        cover_context[copy]++;
        cover_lane[t.lane_of[f]]++;
        if (length == 0) cover_empty_run++;
        if (length == MaxRun) begin
          cover_full_run++;
          if (expected == MaxRun) cover_full_top++;
          if (expected == 0) cover_full_bottom++;
        end
        if (length > 0 && first == 0) cover_low_end++;
        if (length > 0 && first + length == Comparators) cover_high_end++;
        /*verilator unroll_disable*/
        for (int r = 0; r < length; r++) begin
          if (pool_threshold[copy][first+r] == value) begin
            cover_equal++;
            if (r > 0 && pool_threshold[copy][first+r-1] == value) cover_equal_thresholds++;
          end
          if (pool_threshold[copy][first+r] == value + 1) cover_below++;
        end
      end
    end
  endtask

  // One clock: check what the last edge registered, then drive the next slot
  task automatic step(slot_txn next);
    @(negedge clk);
    if (rst_n) begin
      check_count(pipe[0]);
      check_map(pipe[1]);
      check_lanes(pipe[2]);
      check_bins(pipe[3]);
      check_answer(requests[ReadbackLatency-1]);
      if (pipe[3] != null) slots_checked++;
    end
    for (int s = Depth - 1; s > 0; s--) pipe[s] = pipe[s-1];
    pipe[0] = next;
    drive(pipe[0], pipe[1], pipe[2]);
    drive_access();
  endtask

  // Step with fresh slots (or empty ones for a negative mask) count times, or until the shadow
  // writes and readback requests are out and answered for a negative count, then drain the
  // pipeline if asked to
  task automatic advance(int count, int context_mask, bit drain);
    int done;
    int empty;
    done  = 0;
    empty = drain ? Depth + 1 : 0;
    while ((count < 0) ? accesses.size() > 0 || reads_in_flight() : done < count) begin
      // Idle gaps now and then
      if (context_mask >= 0 && $urandom_range(0, 9) != 0) step(make_slot(context_mask));
      else step(null);
      done++;
    end
    while (empty > 0) begin
      step(null);
      empty--;
    end
  endtask

  // Read back both copies, every owned word and a few foreign ones, one request per cycle
  function automatic void queue_readback();
    int unsigned addresses[$];

    for (int a = ImageFeatureBase; a < ImageFeatureBase + 2 * Features; a += 4)
    addresses.push_back(a);
    for (int a = ImagePoolBase; a < ImagePoolBase + Comparators; a += 4) addresses.push_back(a);
    addresses.push_back(ImageBiasAddr);
    addresses.push_back(0);
    addresses.push_back(ImageNodeBase);
    addresses.push_back(ImageLeafBase);
    addresses.push_back(ImageWords - 4);

    /*verilator unroll_disable*/
    for (int copy = 0; copy < 2; copy++) begin
      /*verilator unroll_disable*/
      foreach (addresses[i]) queue_read(copy, addresses[i], 1'b0);
    end
  endfunction

  // Write random words of one copy, each read back as early as kw_ctx allows
  function automatic void queue_rewrites(int copy, int count);
    /*verilator unroll_disable*/
    for (int i = 0; i < count; i++) begin
      int unsigned address;
      int unsigned data;
      address = ($urandom_range(0, 3) == 0) ? ImageFeatureBase +
          $urandom_range(0, 2 * Features - 1) : ImagePoolBase + $urandom_range(0, Comparators - 1);
      data = $urandom;
      model_write(copy, address, data);
      queue_write(copy, address, data);
      queue_read(copy, address, 1'b1);
    end
  endfunction

  task automatic load(int copy, int setup, int layout);
    build_features(copy, setup);
    build_pool(copy, layout);
    queue_copy(copy);
  endtask

  task automatic report(int number);
    $display("phase %0d: %0d slots, %0d feature_bins checked, %0d errors", number, slots_checked,
             bins_checked, errors);
  endtask

  // ------------------------------------------------------------------
  // Reset in mid-traffic

  // Runs after traffic that was not drained
  task automatic reset_in_traffic();
    slot_txn t;
    @(negedge clk);
    if (accesses.size() > 0) $fatal(1, "reset with shadow writes or readback requests queued");
    rst_n = 1'b0;
    for (int s = 0; s < Depth; s++) pipe[s] = null;
    for (int k = 0; k < ReadbackLatency; k++) requests[k] = null;
    drive(null, null, null);
    drive_access();
    #1;
    if (slot_feature.valid || slot_binner.valid || count_feature.feature_overflow != '0 ||
        readback_feature != '0 || readback_binner != '0 || tree_slot != '0) begin
      fail("outputs not cleared by reset");
    end
    /*verilator unroll_disable*/
    for (int g = 0; g < Groups; g++) begin
      if (map_context[g] || lane_context[g]) fail("context copy set during reset");
      /*verilator unroll_disable*/
      for (int f = 0; f < Features; f++) begin
        if (feature_map[g][f].present) fail("feature present during reset");
      end
      /*verilator unroll_disable*/
      for (int l = 0; l < FeatureLanes; l++) begin
        if (feature_lanes[g][l].valid) fail("lane valid during reset");
      end
    end
    /*verilator unroll_disable*/
    for (int tree = 0; tree < Trees; tree++) begin
      /*verilator unroll_disable*/
      for (int f = 0; f < Features; f++) begin
        if (feature_bins[tree][f] != '0) fail("bin set during reset");
      end
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Drive a slot and a readback request in the first cycle after reset
    t = make_slot(0);
    pipe[0] = t;
    drive(pipe[0], null, null);
    queue_read(0, ImagePoolBase, 1'b0);
    drive_access();
  endtask

  // ------------------------------------------------------------------
  // Test sequence

  localparam int ActionPhase = 0;
  localparam int ActionLoad = 1;
  localparam int ActionFlush = 2;
  localparam int ActionReadback = 3;
  localparam int ActionRun = 4;
  localparam int ActionTraffic = 5;
  localparam int ActionReset = 6;
  localparam int ActionReport = 7;
  localparam int ActionRewrite = 8;

  typedef struct {
    int    action;
    int    first;
    int    second;
    int    third;
    string text;
  } command_t;

  command_t script[$];

  function automatic void command(int action, int first = 0, int second = 0, int third = 0);
    command_t entry;
    entry.action = action;
    entry.first  = first;
    entry.second = second;
    entry.third  = third;
    entry.text   = "";
    script.push_back(entry);
  endfunction

  function automatic void phase(int number, string text);
    command_t entry;
    entry.action = ActionPhase;
    entry.first  = number;
    entry.second = 0;
    entry.third  = 0;
    entry.text   = text;
    script.push_back(entry);
  endfunction

  function automatic void load_both(int setup_0, int layout_0, int setup_1, int layout_1);
    command(ActionLoad, 0, setup_0, layout_0);
    command(ActionLoad, 1, setup_1, layout_1);
  endfunction

  initial begin
    next_id = 0;
    errors = 0;
    slots_checked = 0;
    bins_checked = 0;
    words_read = 0;
    reads_after_write = 0;
    since_write = WriteToRead;
    for (int s = 0; s < Depth; s++) pipe[s] = null;
    for (int k = 0; k < ReadbackLatency; k++) requests[k] = null;
    rst_n = 1'b0;
    drive(null, null, null);
    drive_access();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Write the sequence as a script, so that each task has one call site and the build stays small
    phase(1, "plain features, random pools");
    load_both(SetupPlain, LayoutRandom, SetupPlain, LayoutRandom);
    command(ActionFlush);
    command(ActionReadback);
    command(ActionRun, 3000, 0);
    phase(2, "pools at both ends of the comparators");
    load_both(SetupPlain, LayoutEnds, SetupPlain, LayoutEnds);
    command(ActionFlush);
    command(ActionReadback);
    command(ActionRun, 3000, 0);
    phase(3, "full runs, random features");
    load_both(SetupRandom, LayoutFull, SetupPlain, LayoutFull);
    command(ActionFlush);
    command(ActionReadback);
    command(ActionRun, 3000, 0);
    phase(4, "equal thresholds");
    load_both(SetupPlain, LayoutEqual, SetupRandom, LayoutEqual);
    command(ActionFlush);
    command(ActionReadback);
    command(ActionRun, 3000, 0);
    phase(5, "copy 1 rewritten under traffic on copy 0");
    command(ActionLoad, 1, SetupRandom, LayoutRandom);
    command(ActionRun, 2500, 1);
    command(ActionFlush);
    command(ActionReadback);
    command(ActionRun, 2000, 0);
    phase(6, "random features and pools");
    /*verilator unroll_disable*/
    for (int round = 0; round < 4; round++) begin
      load_both(SetupRandom, (round % 2 == 0) ? LayoutRandom : LayoutEnds, SetupRandom,
                LayoutRandom);
      command(ActionFlush);
      command(ActionRun, 2000, 0);
    end
    command(ActionReadback);
    phase(7, "reset in mid-traffic");
    command(ActionTraffic, 20, 0);
    command(ActionReset);
    command(ActionRun, 200, 0);
    command(ActionReadback);
    phase(8, "words read back as soon as written, under traffic on the other copy");
    command(ActionRewrite, 1, 300, 1);
    command(ActionLoad, 1, SetupRandom, LayoutEnds);
    command(ActionFlush);
    command(ActionRewrite, 0, 300, 2);
    command(ActionLoad, 0, SetupRandom, LayoutRandom);
    command(ActionFlush);
    command(ActionReadback);
    command(ActionRun, 2000, 0);
    command(ActionReport, 8);

    /*verilator unroll_disable*/
    foreach (script[i]) begin
      case (script[i].action)
        ActionPhase: begin
          if (script[i].first > 1) report(script[i].first - 1);
          $display("phase %0d: %s", script[i].first, script[i].text);
        end
        ActionLoad: load(script[i].first, script[i].second, script[i].third);
        ActionFlush: advance(-1, -1, 1'b1);
        ActionReadback: begin
          queue_readback();
          advance(-1, 0, 1'b1);
        end
        ActionRewrite: begin
          queue_rewrites(script[i].first, script[i].second);
          advance(-1, script[i].third, 1'b1);
        end
        ActionRun: advance(script[i].first, script[i].second, 1'b1);
        ActionTraffic: advance(script[i].first, script[i].second, 1'b0);
        ActionReset: reset_in_traffic();
        ActionReport: report(script[i].first);
        default: $fatal(1, "unknown script action %0d", script[i].action);
      endcase
    end

    // Every case of interest must have been seen
    $display("coverage: equal %0d, one below %0d, equal thresholds %0d, empty run %0d",
             cover_equal, cover_below, cover_equal_thresholds, cover_empty_run);
    $display("coverage: full run %0d (bin 31: %0d, bin 0: %0d), low end %0d, high end %0d",
             cover_full_run, cover_full_top, cover_full_bottom, cover_low_end, cover_high_end);
    $display("coverage: contexts %0d %0d, overflow %0d, saturation %0d %0d, state %0d",
             cover_context[0], cover_context[1], cover_overflow, cover_saturate_high,
             cover_saturate_low, cover_state);
    if (cover_equal == 0 || cover_below == 0 || cover_equal_thresholds == 0 ||
        cover_empty_run == 0 || cover_full_run == 0 || cover_full_top == 0 ||
        cover_full_bottom == 0 || cover_low_end == 0 || cover_high_end == 0 ||
        cover_context[0] == 0 || cover_context[1] == 0 || cover_overflow == 0 ||
        cover_saturate_high == 0 || cover_saturate_low == 0 || cover_state == 0) begin
      $fatal(1, "coverage incomplete");
    end
    /*verilator unroll_disable*/
    for (int l = 0; l < FeatureLanes; l++) begin
      if (cover_lane[l] == 0) $fatal(1, "feature lane %0d never carried a bin", l);
    end
    $display("readback: %0d words checked, %0d reads right after their write", words_read,
             reads_after_write);
    if (words_read == 0 || reads_after_write == 0) $fatal(1, "readback not exercised");
    if (errors > 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
