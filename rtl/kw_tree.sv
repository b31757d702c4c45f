// Tree paths, leaves and score

module kw_tree
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type slot_t = logic,
    parameter type dirs_t = logic,
    parameter type score_t = logic,
    parameter type shw_t = logic,
    parameter type rbq_t = logic,
    parameter type rbd_t = logic
) (
    input logic clk,
    input logic rst_n,

    input slot_t slot_i,
    input dirs_t dirs_i,

    input  shw_t shadow_i,
    input  rbq_t readback_i,
    output rbd_t readback_o,

    output slot_t  slot_o,
    output score_t score_o
);

  localparam int unsigned LeavesPerTree = 1 << CFG.depth;
  localparam int unsigned LeafSlots = ImageLeafStride;
  localparam int unsigned LeafIndexWidth = $clog2(ImageLeafStride);
  localparam int unsigned TreeSlots = (ImageWords - ImageLeafBase) / ImageLeafStride;
  localparam int unsigned TreeSlotWidth = $clog2(TreeSlots);
  localparam int unsigned WordsPerRead = 4;

  // Two guard bits hold the exact sum of 32 leaves and the bias
  localparam int unsigned SumWidth = ScoreWidth + 2;
  localparam int unsigned Operands = CFG.trees + 1;

  typedef logic signed [LeafWidth-1:0] leaf_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef leaf_t [CFG.trees-1:0][LeafSlots-1:0] leaf_image_t;

  // Node visited at a step of the walk to a leaf
  function automatic int unsigned path_node(int unsigned leaf, int unsigned step);
    int unsigned node;
    node = 0;
    for (int unsigned k = 0; k < step; k++) begin
      node = 2 * node + 1 + ((leaf >> (CFG.depth - 1 - k)) & 1);
    end
    return node;
  endfunction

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

  // Decode the shadow write
  logic                      write_leaf_region;
  logic                      write_bias;
  logic [ TreeSlotWidth-1:0] write_tree;
  logic [LeafIndexWidth-1:0] write_leaf;

  assign write_leaf_region = shadow_i.valid && (shadow_i.address >> $clog2(
      ImageLeafBase
  )) == 1 && shadow_i.address < ImageAddrWidth'(ImageWords);
  assign write_bias = shadow_i.valid && shadow_i.address == ImageAddrWidth'(ImageBiasAddr);
  assign write_tree = shadow_i.address[LeafIndexWidth+:TreeSlotWidth];
  assign write_leaf = shadow_i.address[LeafIndexWidth-1:0];

  // Leaf and bias registers, two copies
  leaf_image_t [1:0]                 leaf_image;
  logic        [1:0][ScoreWidth-1:0] bias;

  for (genvar c = 0; c < 2; c++) begin : g_copy
    logic signed [ScoreWidth-1:0] bias_q;

    always_ff @(posedge clk) begin
      if (write_bias && shadow_i.copy == c) begin
        bias_q <= shadow_i.data[ScoreWidth-1:0];
      end
    end

    assign bias[c] = bias_q;

    for (genvar t = 0; t < CFG.trees; t++) begin : g_tree
      for (genvar l = 0; l < LeafSlots; l++) begin : g_leaf
        if (l < LeavesPerTree) begin : g_slot
          leaf_t entry_q;
          logic  write_hit;

          assign write_hit = write_leaf_region && shadow_i.copy == c &&
              write_tree == TreeSlotWidth'(t) && write_leaf == LeafIndexWidth'(l);

          always_ff @(posedge clk) begin
            if (write_hit) begin
              entry_q <= shadow_i.data[LeafWidth-1:0];
            end
          end

          assign leaf_image[c][t][l] = entry_q;
        end else begin : g_absent
          assign leaf_image[c][t][l] = '0;
        end
      end
    end
  end

  // Resolve each path and pick its leaf
  leaf_t [CFG.trees-1:0]                    leaf_pick;
  logic  [CFG.trees-1:0][LeavesPerTree-1:0] leaf_hit;

  for (genvar t = 0; t < CFG.trees; t++) begin : g_path
    leaf_t [LeavesPerTree-1:0] leaf_of_context;

    for (genvar l = 0; l < LeavesPerTree; l++) begin : g_leaf
      logic [CFG.depth-1:0] step_match;

      for (genvar k = 0; k < CFG.depth; k++) begin : g_step
        localparam int unsigned Node = path_node(l, k);
        localparam bit Right = ((l >> (CFG.depth - 1 - k)) & 1) != 0;

        assign step_match[k] = dirs_i[t][Node] == Right;
      end

      assign leaf_hit[t][l] = &step_match;
      assign leaf_of_context[l] = slot_i.context_id ? leaf_image[1][t][l] : leaf_image[0][t][l];
    end

    leaf_t pick;

    always_comb begin
      pick = '0;
      for (int l = 0; l < LeavesPerTree; l++) begin
        pick |= leaf_of_context[l] & {LeafWidth{leaf_hit[t][l]}};
      end
    end

    assign leaf_pick[t] = pick;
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

  // Register the carry-save sum at E8
  sum_t sum_q;
  sum_t carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_o <= '0;
    end else begin
      slot_o <= slot_leaf_q;
    end
  end

  always_ff @(posedge clk) begin
    sum_q   <= csa_row[CsaLevels][0];
    carry_q <= csa_row[CsaLevels][1];
  end

  // Add, saturate and compare for kw_align
  sum_t                         total;
  logic signed [ScoreWidth-1:0] score;
  logic                         in_range;

  localparam logic signed [ScoreWidth-1:0] ScoreMax = {1'b0, {(ScoreWidth - 1) {1'b1}}};
  localparam logic signed [ScoreWidth-1:0] ScoreMin = {1'b1, {(ScoreWidth - 1) {1'b0}}};

  assign total = sum_q + carry_q;
  assign in_range = total[SumWidth-1:ScoreWidth-1] == '0 || total[SumWidth-1:ScoreWidth-1] == '1;
  assign score = in_range ? total[ScoreWidth-1:0] : total[SumWidth-1] ? ScoreMin : ScoreMax;

  assign score_o.score = score;
  assign score_o.buy = score >= slot_o.buy_threshold;
  assign score_o.sell = score <= slot_o.sell_threshold;

  // Read back four aligned words
  localparam int unsigned Groups = LeafSlots / WordsPerRead;
  localparam int unsigned GroupWidth = $clog2(Groups);

  typedef leaf_t [WordsPerRead-1:0] leaf_group_t;

  logic                            read_leaf_region;
  logic                            read_bias;
  logic        [TreeSlotWidth-1:0] read_tree;
  logic        [   GroupWidth-1:0] read_group;
  leaf_group_t                     read_entries;
  rbd_t                            read_words;

  assign read_leaf_region = readback_i.valid && (readback_i.address >> $clog2(
      ImageLeafBase
  )) == 1 && readback_i.address < ImageAddrWidth'(ImageWords);
  assign read_bias = readback_i.valid &&
      readback_i.address[ImageAddrWidth-1:2] == (ImageAddrWidth - 2)'(ImageBiasAddr >> 2);
  assign read_tree = readback_i.address[LeafIndexWidth+:TreeSlotWidth];
  assign read_group = readback_i.address[LeafIndexWidth-1:2];

  // Select one group of four leaves as an AND-OR over copies, trees and groups
  always_comb begin
    read_entries = '0;
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < CFG.trees; t++) begin
        for (int g = 0; g < Groups; g++) begin
          read_entries |= leaf_image[c][t][WordsPerRead*g+:WordsPerRead] &
              {$bits(leaf_group_t) {readback_i.copy == 1'(c) && read_tree == TreeSlotWidth'(t) &&
                                    read_group == GroupWidth'(g)}};
        end
      end
    end
  end

  always_comb begin
    read_words = '0;
    for (int k = 0; k < WordsPerRead; k++) begin
      if (read_leaf_region) begin
        read_words[32*k+:LeafWidth] = read_entries[k];
      end
    end
    if (read_bias) begin
      read_words[32*(ImageBiasAddr%4)+:ScoreWidth] = readback_i.copy ? bias[1] : bias[0];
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

  assign unused_inputs = ^{shadow_i, readback_i};

  // Assertions
  for (genvar t = 0; t < CFG.trees; t++) begin : g_check
    a_one_leaf :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(leaf_hit[t]))
    else $error("kw_tree: tree %0d does not resolve to exactly one leaf", t);
  end

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) slot_o.valid && slot_o.outcome |-> $past(
      slot_i.valid && slot_i.outcome, 2
  ))
  else $error("kw_tree: an outcome slot left without passing E7");

  a_score_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) slot_o.valid && slot_o.outcome |->
      (in_range ? total == SumWidth'(score) : score == ScoreMin || score == ScoreMax))
  else $error("kw_tree: score is not the saturated sum");

endmodule
