// Tree paths, leaves and score

module kw_tree
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type slot_t = logic,
    parameter type tslot_bus_t = logic,
    parameter type dirs_t = logic,
    parameter type score_t = logic,
    parameter type shw_t = logic,
    parameter type rbq_t = logic,
    parameter type rbd_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Slot at E6, and the fields that reach every tree, one copy per tree
    input slot_t      slot_i,
    input tslot_bus_t tree_slot_i,
    input dirs_t      dirs_i,

    input  shw_t shadow_i,
    input  rbq_t readback_i,
    output rbd_t readback_o,

    output slot_t  slot_o,
    output score_t score_o
);

  localparam int unsigned NodesPerTree = kw_nodes(CFG.depth);
  localparam int unsigned LeavesPerTree = 1 << CFG.depth;
  localparam int unsigned LeafSlots = ImageLeafStride;
  localparam int unsigned LeafIndexWidth = $clog2(ImageLeafStride);
  localparam int unsigned TreeSlots = (ImageWords - ImageLeafBase) / ImageLeafStride;
  localparam int unsigned TreeSlotWidth = $clog2(TreeSlots);
  localparam int unsigned WordsPerRead = 4;
  localparam int unsigned LeafGroups = LeafSlots / WordsPerRead;
  localparam int unsigned LeafGroupWidth = $clog2(LeafGroups);

  // Two guard bits hold the exact sum of 32 leaves and the bias
  localparam int unsigned SumWidth = ScoreWidth + 2;
  localparam int unsigned Operands = CFG.trees + 1;

  typedef logic signed [LeafWidth-1:0] leaf_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef leaf_t [CFG.trees-1:0][LeafSlots-1:0] leaf_image_t;

  // Operand count after a number of carry-save levels
  function automatic int unsigned csa_count(int unsigned level);
    int unsigned count;
    count = Operands;
    for (int unsigned k = 0; k < level; k++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned csa_levels();
    int unsigned level;
    level = 0;
    while (csa_count(
        level
    ) > 2) begin
      level++;
    end
    return level;
  endfunction

  localparam int unsigned CsaLevels = csa_levels();

  // Decode the shadow write once, for the tree copies
  logic                                     write_leaf_region;
  logic                                     write_bias;
  logic [ TreeSlotWidth-1:0]                write_tree;
  logic [LeafIndexWidth-1:0]                write_leaf;
  logic [               1:0][CFG.trees-1:0] write_tree_hit;

  assign write_leaf_region = shadow_i.valid && (shadow_i.address >> $clog2(
      ImageLeafBase
  )) == 1 && shadow_i.address < ImageAddrWidth'(ImageWords);
  assign write_bias = shadow_i.valid && shadow_i.address == ImageAddrWidth'(ImageBiasAddr);
  assign write_tree = shadow_i.address[LeafIndexWidth+:TreeSlotWidth];
  assign write_leaf = shadow_i.address[LeafIndexWidth-1:0];

  for (genvar c = 0; c < 2; c++) begin : g_write_copy
    for (genvar t = 0; t < CFG.trees; t++) begin : g_write_tree
      assign write_tree_hit[c][t] = write_leaf_region && shadow_i.copy == 1'(c) &&
          write_tree == TreeSlotWidth'(t);
    end
  end

  // Read groups of four leaves
  typedef leaf_t [WordsPerRead-1:0] leaf_group_t;
  typedef leaf_group_t [LeafGroups-1:0] tree_groups_t;

  // Decode the readback request once, for the tree copies
  logic                      read_leaf_region;
  logic                      read_bias;
  logic [ TreeSlotWidth-1:0] read_tree;
  logic [LeafGroupWidth-1:0] read_group;
  logic [     CFG.trees-1:0] read_tree_hit;

  assign read_leaf_region = readback_i.valid && (readback_i.address >> $clog2(
      ImageLeafBase
  )) == 1 && readback_i.address < ImageAddrWidth'(ImageWords);
  assign read_bias = readback_i.valid &&
      readback_i.address[ImageAddrWidth-1:2] == (ImageAddrWidth - 2)'(ImageBiasAddr >> 2);
  assign read_tree = readback_i.address[LeafIndexWidth+:TreeSlotWidth];
  assign read_group = readback_i.address[LeafIndexWidth-1:2];

  for (genvar t = 0; t < CFG.trees; t++) begin : g_read_tree
    assign read_tree_hit[t] = read_leaf_region && read_tree == TreeSlotWidth'(t);
  end

  // Leaf registers of each tree, two copies, behind the tree's own copies of the shadow write and
  // the readback request
  leaf_image_t [          1:0] leaf_image;
  leaf_group_t [CFG.trees-1:0] tree_answer;

  for (genvar t = 0; t < CFG.trees; t++) begin : g_tree
    // The keep attribute stops synthesis from merging the copies of the trees, which share inputs
    logic        [               1:0] write_q;
    (* keep *)
    logic        [LeafIndexWidth-1:0] write_leaf_q;
    (* keep *)
    leaf_t                            write_value_q;
    logic        [ LeavesPerTree-1:0] write_leaf_hit;
    logic                             read_q;
    (* keep *)
    logic                             read_copy_q;
    (* keep *)
    logic        [LeafGroupWidth-1:0] read_group_q;
    leaf_group_t [               1:0] read_entries;
    leaf_group_t                      answer_q;

    // Register the tree's copies and its answer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q  <= '0;
        read_q   <= 1'b0;
        answer_q <= '0;
      end else begin
        write_q  <= {write_tree_hit[1][t], write_tree_hit[0][t]};
        read_q   <= read_tree_hit[t];
        answer_q <= read_q ? read_entries[read_copy_q] : '0;
      end
    end

    always_ff @(posedge clk) begin
      write_leaf_q  <= write_leaf;
      write_value_q <= shadow_i.data[LeafWidth-1:0];
      read_copy_q   <= readback_i.copy;
      read_group_q  <= read_group;
    end

    // Decode the leaf
    for (genvar l = 0; l < LeavesPerTree; l++) begin : g_write_leaf
      assign write_leaf_hit[l] = write_leaf_q == LeafIndexWidth'(l);
    end

    for (genvar c = 0; c < 2; c++) begin : g_copy
      tree_groups_t groups;

      for (genvar l = 0; l < LeafSlots; l++) begin : g_leaf
        if (l < LeavesPerTree) begin : g_slot
          leaf_t entry_q;

          always_ff @(posedge clk) begin
            if (write_q[c] && write_leaf_hit[l]) begin
              entry_q <= write_value_q;
            end
          end

          assign leaf_image[c][t][l] = entry_q;
        end else begin : g_absent
          assign leaf_image[c][t][l] = '0;
        end
      end

      // Select the read group
      assign groups = leaf_image[c][t];
      assign read_entries[c] = groups[read_group_q];
    end

    assign tree_answer[t] = answer_q;
  end

  // Bias registers, two copies, behind their own copies of the shadow write and readback request
  logic        [           1:0]                 bias_write_q;
  logic signed [ScoreWidth-1:0]                 bias_value_q;
  logic                                         bias_read_q;
  logic                                         bias_read_copy_q;
  logic        [ScoreWidth-1:0]                 bias_answer_q;
  logic        [           1:0][ScoreWidth-1:0] bias;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bias_write_q  <= '0;
      bias_read_q   <= 1'b0;
      bias_answer_q <= '0;
    end else begin
      bias_write_q  <= {write_bias && shadow_i.copy, write_bias && !shadow_i.copy};
      bias_read_q   <= read_bias;
      bias_answer_q <= bias_read_q ? bias[bias_read_copy_q] : '0;
    end
  end

  always_ff @(posedge clk) begin
    bias_value_q     <= shadow_i.data[ScoreWidth-1:0];
    bias_read_copy_q <= readback_i.copy;
  end

  for (genvar c = 0; c < 2; c++) begin : g_bias
    logic signed [ScoreWidth-1:0] bias_q;

    always_ff @(posedge clk) begin
      if (bias_write_q[c]) begin
        bias_q <= bias_value_q;
      end
    end

    assign bias[c] = bias_q;
  end

  // Walk each tree as a mux tree, leaves of the slot's context at the bottom
  // Position p < NodesPerTree is node p and picks between positions 2p+1 and 2p+2, and position
  // NodesPerTree + l holds leaf l, so the path bits reach the leaf through six 2:1 muxes.
  localparam int unsigned WalkPositions = NodesPerTree + LeavesPerTree;

  leaf_t [CFG.trees-1:0] leaf_pick;

  for (genvar t = 0; t < CFG.trees; t++) begin : g_path
    leaf_t [WalkPositions-1:0] walk;

    for (genvar l = 0; l < LeavesPerTree; l++) begin : g_leaf
      assign walk[NodesPerTree+l] = tree_slot_i[t].context_id ? leaf_image[1][t][l] :
          leaf_image[0][t][l];
    end

    for (genvar p = 0; p < NodesPerTree; p++) begin : g_node
      assign walk[p] = dirs_i[t][p] ? walk[2*p+2] : walk[2*p+1];
    end

    assign leaf_pick[t] = walk[0];
  end

  // Register the leaves at E7
  slot_t                 slot_leaf_q;
  leaf_t [CFG.trees-1:0] leaf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_leaf_q <= '0;
    end else begin
      slot_leaf_q <= slot_i;
    end
  end

  always_ff @(posedge clk) begin
    leaf_q <= leaf_pick;
  end

  // Reduce the leaves and the bias to two rows
  sum_t [CsaLevels:0][Operands-1:0] csa_row;

  for (genvar i = 0; i < Operands; i++) begin : g_operand
    if (i < CFG.trees) begin : g_leaf
      assign csa_row[0][i] = SumWidth'($signed(leaf_q[i]));
    end else begin : g_bias
      assign csa_row[0][i] = SumWidth'($signed(slot_leaf_q.context_id ? bias[1] : bias[0]));
    end
  end

  for (genvar v = 0; v < CsaLevels; v++) begin : g_level
    localparam int unsigned Count = csa_count(v);
    localparam int unsigned Groups = Count / 3;
    localparam int unsigned Passed = Count % 3;

    for (genvar g = 0; g < Groups; g++) begin : g_adder
      sum_t a;
      sum_t b;
      sum_t c;

      assign a = csa_row[v][3*g];
      assign b = csa_row[v][3*g+1];
      assign c = csa_row[v][3*g+2];
      assign csa_row[v+1][2*g] = a ^ b ^ c;
      assign csa_row[v+1][2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
    end

    for (genvar p = 0; p < Passed; p++) begin : g_pass
      assign csa_row[v+1][2*Groups+p] = csa_row[v][3*Groups+p];
    end

    for (genvar z = 2 * Groups + Passed; z < Operands; z++) begin : g_zero
      assign csa_row[v+1][z] = '0;
    end
  end

  // Fold each action threshold into the carry-save sum
  // The compare with a threshold becomes the sign of a second carry-save pair, added at E9 next to
  // the score, so no compare waits for the score add. Saturation is monotonic, so the saturated
  // score is at least buy exactly when the exact sum is at least buy or buy is the minimum score,
  // and at most sell exactly when the exact sum is at most sell or sell is the maximum score.
  localparam logic signed [ScoreWidth-1:0] ScoreMax = {1'b0, {(ScoreWidth - 1) {1'b1}}};
  localparam logic signed [ScoreWidth-1:0] ScoreMin = {1'b1, {(ScoreWidth - 1) {1'b0}}};

  sum_t total_sum;
  sum_t total_carry;
  sum_t buy_bound;
  sum_t sell_bound;
  sum_t buy_sum;
  sum_t buy_carry;
  sum_t sell_sum;
  sum_t sell_carry;

  assign total_sum = csa_row[CsaLevels][0];
  assign total_carry = csa_row[CsaLevels][1];

  // Add the ones complement of each threshold, and one more for buy to make it a negation
  assign buy_bound = ~SumWidth'($signed(slot_leaf_q.buy_threshold));
  assign sell_bound = ~SumWidth'($signed(slot_leaf_q.sell_threshold));

  assign buy_sum = total_sum ^ total_carry ^ buy_bound;
  assign buy_carry = ((total_sum & total_carry) | (total_sum & buy_bound) |
      (total_carry & buy_bound)) << 1 | SumWidth'(1);
  assign sell_sum = total_sum ^ total_carry ^ sell_bound;
  assign sell_carry = ((total_sum & total_carry) | (total_sum & sell_bound) |
      (total_carry & sell_bound)) << 1;

  // Register the carry-save sums at E8
  sum_t sum_q;
  sum_t carry_q;
  sum_t buy_sum_q;
  sum_t buy_carry_q;
  sum_t sell_sum_q;
  sum_t sell_carry_q;
  logic buy_floor_q;
  logic sell_ceiling_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_o <= '0;
    end else begin
      slot_o <= slot_leaf_q;
    end
  end

  always_ff @(posedge clk) begin
    sum_q          <= total_sum;
    carry_q        <= total_carry;
    buy_sum_q      <= buy_sum;
    buy_carry_q    <= buy_carry;
    sell_sum_q     <= sell_sum;
    sell_carry_q   <= sell_carry;
    buy_floor_q    <= slot_leaf_q.buy_threshold == ScoreMin;
    sell_ceiling_q <= slot_leaf_q.sell_threshold == ScoreMax;
  end

  // Add, saturate and compare for kw_align
  sum_t                         total;
  sum_t                         buy_margin;
  sum_t                         sell_margin;
  logic signed [ScoreWidth-1:0] score;
  logic                         in_range;

  assign total = sum_q + carry_q;
  assign in_range = total[SumWidth-1:ScoreWidth-1] == '0 || total[SumWidth-1:ScoreWidth-1] == '1;
  assign score = in_range ? total[ScoreWidth-1:0] : total[SumWidth-1] ? ScoreMin : ScoreMax;

  // Take the signs of total - buy and total - sell - 1
  assign buy_margin = buy_sum_q + buy_carry_q;
  assign sell_margin = sell_sum_q + sell_carry_q;

  assign score_o.score = score;
  assign score_o.buy = !buy_margin[SumWidth-1] || buy_floor_q;
  assign score_o.sell = sell_margin[SumWidth-1] || sell_ceiling_q;

  // Merge the tree answers, of which at most one is not zero
  leaf_group_t read_leaves;
  rbd_t        read_words;

  always_comb begin
    read_leaves = '0;
    for (int t = 0; t < CFG.trees; t++) begin
      read_leaves = read_leaves | tree_answer[t];
    end
  end

  // Place the leaves in the low half of each word and the bias in its own word
  localparam int unsigned BiasWord = ImageBiasAddr % WordsPerRead;

  for (genvar k = 0; k < WordsPerRead; k++) begin : g_read_word
    logic [31:0] leaf_word;

    assign leaf_word = 32'($unsigned(read_leaves[k]));

    if (k == BiasWord) begin : g_bias
      assign read_words[32*k+:32] = leaf_word | 32'(bias_answer_q);
    end else begin : g_leaf
      assign read_words[32*k+:32] = leaf_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_o <= '0;
    end else begin
      readback_o <= read_words;
    end
  end

  // Collect the fields this unit leaves unread
  logic unused_inputs;

  assign unused_inputs = ^{tree_slot_i, shadow_i, readback_i};

  // Assertions
  // Follow each path from the root and check the leaf that the mux tree picked
  for (genvar t = 0; t < CFG.trees; t++) begin : g_check
    logic  [LeafIndexWidth-1:0] path_leaf;
    leaf_t                      path_value;

    always_comb begin
      int unsigned node;

      node = 0;
      path_leaf = '0;
      for (int k = 0; k < CFG.depth; k++) begin
        path_leaf = {path_leaf[LeafIndexWidth-2:0], dirs_i[t][node]};
        node = 2 * node + 1 + int'(dirs_i[t][node]);
      end
    end

    assign path_value = tree_slot_i[t].context_id ? leaf_image[1][t][path_leaf] :
        leaf_image[0][t][path_leaf];

    a_path_leaf :
    assert property (@(posedge clk) disable iff (!rst_n) slot_i.valid && slot_i.outcome |->
        leaf_pick[t] == path_value)
    else $error("kw_tree: tree %0d picked a leaf off its path", t);

    // Check the tree's copies against their sources
    a_tree_slot_copy :
    assert property (@(posedge clk) disable iff (!rst_n) tree_slot_i[t].valid == slot_i.valid &&
        tree_slot_i[t].first == slot_i.first && tree_slot_i[t].parity == slot_i.parity &&
        tree_slot_i[t].context_id == slot_i.context_id)
    else $error("kw_tree: the slot copy of tree %0d differs from the slot", t);

    a_write_copy :
    assert property (@(posedge clk) disable iff (!rst_n) g_tree[t].write_q == $past(
        {write_tree_hit[1][t], write_tree_hit[0][t]}
    ) && (g_tree[t].write_q == '0 || g_tree[t].write_leaf_q == $past(
        write_leaf
    ) && g_tree[t].write_value_q == $past(
        shadow_i.data[LeafWidth-1:0]
    )))
    else $error("kw_tree: the shadow write copy of tree %0d differs from its source", t);

    a_read_copy :
    assert property (@(posedge clk) disable iff (!rst_n) g_tree[t].read_q == $past(
        read_tree_hit[t]
    ) && (!g_tree[t].read_q || g_tree[t].read_copy_q == $past(
        readback_i.copy
    ) && g_tree[t].read_group_q == $past(
        read_group
    )))
    else $error("kw_tree: the readback copy of tree %0d differs from its source", t);

    a_answer_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !g_tree[t].read_q |=> tree_answer[t] == '0)
    else $error("kw_tree: tree %0d answered without a readback request", t);
  end

  a_write_one_tree :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_tree_hit))
  else $error("kw_tree: a shadow write selects more than one tree");

  a_read_one_tree :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({read_bias, read_tree_hit}))
  else $error("kw_tree: a readback request selects more than one tree or the bias");

  a_bias_write_copy :
  assert property (@(posedge clk) disable iff (!rst_n) bias_write_q == $past(
      {write_bias && shadow_i.copy, write_bias && !shadow_i.copy}
  ) && (bias_write_q == '0 || bias_value_q == $past(
      shadow_i.data[ScoreWidth-1:0]
  )))
  else $error("kw_tree: the shadow write copy of the bias differs from its source");

  a_bias_read_copy :
  assert property (@(posedge clk) disable iff (!rst_n) bias_read_q == $past(
      read_bias
  ) && (!bias_read_q || bias_read_copy_q == $past(
      readback_i.copy
  )))
  else $error("kw_tree: the readback copy of the bias differs from its source");

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) slot_o.valid && slot_o.outcome |-> $past(
      slot_i.valid && slot_i.outcome, 2
  ))
  else $error("kw_tree: an outcome slot left without passing E7");

  a_score_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) slot_o.valid && slot_o.outcome |->
      (in_range ? total == SumWidth'(score) : score == ScoreMin || score == ScoreMax))
  else $error("kw_tree: score is not the saturated sum");

  a_action_compare :
  assert property (@(posedge clk) disable iff (!rst_n) slot_o.valid && slot_o.outcome |->
      score_o.buy == (score >= slot_o.buy_threshold) &&
      score_o.sell == (score <= slot_o.sell_threshold))
  else $error("kw_tree: an action flag disagrees with the threshold compare");

  if (CFG.trees > (1 << (ScoreWidth - LeafWidth))) begin : g_width_check
    $fatal(1, "kw_tree: %0d trees can overflow the two guard bits of the sum", CFG.trees);
  end

endmodule
