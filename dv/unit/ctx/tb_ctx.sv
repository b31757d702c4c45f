// Context controller and register testbench


module tb_ctx;
  import kw_pkg::*;

  // The stand-ins keep their behavioral state in blocking variables, start their bookkeeping from
  // declared values and record whole structs of which only some fields are checked.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam kw_cfg_t CFG = KW_CFG;
  `include "kw_types.svh"

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlaveError = 2'b10;
  localparam int unsigned Units = 6;
  localparam int unsigned UnitExtract = 0;
  localparam int unsigned UnitState = 1;
  localparam int unsigned UnitFeature = 2;
  localparam int unsigned UnitBinner = 3;
  localparam int unsigned UnitNode = 4;
  localparam int unsigned UnitTree = 5;
  localparam int unsigned UnitNone = 7;
  localparam int unsigned TimeoutCycles = 3_000_000;

  // Clock and reset
  logic clk = 1'b0;
  // The external reset is driven from the test sequence and sampled by the synchronizer only.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */
  logic reset_n;

  always #5 clk = ~clk;

  // AXI4-Lite master side
  logic                               s_axil_awvalid = 1'b0;
  logic                               s_axil_awready;
  logic           [AxilAddrWidth-1:0] s_axil_awaddr = '0;
  logic           [              2:0] s_axil_awprot = '0;
  logic                               s_axil_wvalid = 1'b0;
  logic                               s_axil_wready;
  logic           [AxilDataWidth-1:0] s_axil_wdata = '0;
  logic           [              3:0] s_axil_wstrb = '0;
  logic                               s_axil_bvalid;
  logic                               s_axil_bready = 1'b0;
  logic           [              1:0] s_axil_bresp;
  logic                               s_axil_arvalid = 1'b0;
  logic                               s_axil_arready;
  logic           [AxilAddrWidth-1:0] s_axil_araddr = '0;
  logic           [              2:0] s_axil_arprot = '0;
  logic                               s_axil_rvalid;
  logic                               s_axil_rready = 1'b0;
  logic           [AxilDataWidth-1:0] s_axil_rdata;
  logic           [              1:0] s_axil_rresp;
  logic                               irq;

  // Nets between the units and the stand-ins
  gcfg_t                              global_config;
  regq_t                              context_request;
  regd_t                              context_response;
  shw_t                               shadow_write;
  rbq_t                               readback_request;
  rbq_t                               readback_late;
  rbd_t                               readback_bus          [Units];
  ctxs_t                              context_state;
  acc_t                               accept;
  ret_t                               retire;
  ret_t                               state_retire;
  commit_t                            cam_commit;
  commit_copies_t                     cam_commit_copies;
  camq_t                              cam_query;
  camd_t                              cam_data;
  actw_t                              act_write;
  actq_t                              act_query;
  actd_t                              act_data;
  cnt_ingress_t                       count_ingress = '0;
  cnt_split_t                         count_split = '0;
  cnt_extract_t                       count_extract = '0;
  cnt_feature_t                       count_feature = '0;
  cnt_align_t                         count_align = '0;
  cnt_ctx_t                           count_ctx;
  acfg_t                              arbiter_config;
  arb_status_t                        arbiter_status;
  cnt_arbiter_t                       count_arbiter = '0;

  // Line A alone, whose frame ends all count
  always_comb begin
    arbiter_status               = '0;
    arbiter_status.ingress_taken = 2'b01;
  end

  kw_reset_sync u_reset_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .rst_n_o(reset_n)
  );

  kw_csr #(
      .CFG            (CFG),
      .gcfg_t         (gcfg_t),
      .regq_t         (regq_t),
      .regd_t         (regd_t),
      .commit_t       (commit_t),
      .commit_copies_t(commit_copies_t),
      .camq_t         (camq_t),
      .camd_t         (camd_t),
      .actw_t         (actw_t),
      .actq_t         (actq_t),
      .actd_t         (actd_t),
      .cnt_ingress_t  (cnt_ingress_t),
      .cnt_split_t    (cnt_split_t),
      .cnt_extract_t  (cnt_extract_t),
      .cnt_feature_t  (cnt_feature_t),
      .cnt_align_t    (cnt_align_t),
      .cnt_ctx_t      (cnt_ctx_t),
      .acfg_t         (acfg_t),
      .arb_status_t   (arb_status_t),
      .cnt_arbiter_t  (cnt_arbiter_t)
  ) u_csr (
      .clk            (clk),
      .rst_n          (reset_n),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .gcfg_o         (global_config),
      .ctx_reg_o      (context_request),
      .ctx_reg_i      (context_response),
      .commit_o       (cam_commit),
      .cam_commit_o   (cam_commit_copies),
      .cam_query_o    (cam_query),
      .cam_data_i     (cam_data),
      .act_write_o    (act_write),
      .act_query_o    (act_query),
      .act_data_i     (act_data),
      .acfg_o         (arbiter_config),
      .arb_status_i   (arbiter_status),
      .count_ingress_a_i(count_ingress),
      .count_ingress_b_i('0),
      .count_split_i  (count_split),
      .count_extract_i(count_extract),
      .count_feature_i(count_feature),
      .count_align_i  (count_align),
      .count_ctx_i    (count_ctx),
      .count_arbiter_i(count_arbiter),
      .irq            (irq)
  );

  kw_ctx #(
      .CFG      (CFG),
      .gcfg_t   (gcfg_t),
      .regq_t   (regq_t),
      .regd_t   (regd_t),
      .shw_t    (shw_t),
      .rbq_t    (rbq_t),
      .rbd_t    (rbd_t),
      .ctxs_t   (ctxs_t),
      .acc_t    (acc_t),
      .ret_t    (ret_t),
      .cnt_ctx_t(cnt_ctx_t)
  ) u_ctx (
      .clk               (clk),
      .rst_n             (reset_n),
      .gcfg_i            (global_config),
      .reg_i             (context_request),
      .reg_o             (context_response),
      .shadow_o          (shadow_write),
      .readback_o        (readback_request),
      .readback_late_o   (readback_late),
      .readback_extract_i(readback_bus[UnitExtract]),
      .readback_state_i  (readback_bus[UnitState]),
      .readback_feature_i(readback_bus[UnitFeature]),
      .readback_binner_i (readback_bus[UnitBinner]),
      .readback_node_i   (readback_bus[UnitNode]),
      .readback_tree_i   (readback_bus[UnitTree]),
      .ctx_o             (context_state),
      .accept_i          (accept),
      .retire_i          (retire),
      .state_retire_i    (state_retire),
      .count_o           (count_ctx)
  );

  // ---------------------------------------------------------------------------------------------
  // Image layout, written from the context image table

  function automatic int unsigned image_owner(int unsigned word);
    if (word < ImageFeatureBase) begin
      if (word % ImageTypeStride < ImageTypeUpdateBase) return UnitExtract;
      if (word % ImageTypeStride < ImageTypeUpdateBase + CFG.state_words) return UnitState;
      return UnitNone;
    end
    if (word < ImageFeatureBase + 2 * CFG.features) return UnitFeature;
    if (word == ImageBiasAddr) return UnitTree;
    if (word >= ImagePoolBase && word < ImagePoolBase + CFG.comparators) return UnitBinner;
    if (word >= ImageNodeBase && word < ImageNodeBase + ImageNodeStride * CFG.trees) begin
      if ((word - ImageNodeBase) % ImageNodeStride == ImageNodeStride - 1) return UnitNone;
      return UnitNode;
    end
    if (word >= ImageLeafBase && word < ImageLeafBase + ImageLeafStride * CFG.trees)
      return UnitTree;
    return UnitNone;
  endfunction

  function automatic logic [31:0] image_mask(int unsigned word);
    if (image_owner(word) == UnitNone) return 32'h0;
    if (word < ImageFeatureBase) begin
      if (word % ImageTypeStride == 0) return 32'h8000_FFFF;
      if (word % ImageTypeStride < ImageTypeUpdateBase) return 32'hE700_00FF;
      return 32'h0007_000F;
    end
    if (word < ImageFeatureBase + 2 * CFG.features) begin
      return (word % 2 == 0) ? 32'hC70F_000F : 32'hFFFF_FFFF;
    end
    if (word == ImageBiasAddr) return 32'h003F_FFFF;
    if (word < ImageNodeBase) return 32'h9F1F_FFFF;
    if (word < ImageLeafBase) return 32'h0001_1F1F;
    return 32'h0000_FFFF;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Model store stand-ins: two copies, each written at the second edge after its shadow write, the
  // latest the bus allows. kw_binner, kw_node and kw_tree read their entries in the cycle of the
  // request and answer ReadbackLatency cycles after it. The other units read in the cycle of the
  // late request and answer in the next cycle.

  localparam int unsigned LateStages = ReadbackLatency - 1;
  localparam int unsigned ShadowWriteEdges = 2;
  localparam int unsigned ShadowReadCycles = ReadbackLatency + 2;

  logic        [31:0] store                  [    2][ImageWords];
  shw_t               shadow_write_q;
  rbd_t               answer_pipe            [Units][LateStages];
  int unsigned        shadow_writes_seen = 0;

  function automatic bit reads_through_copies(int unsigned unit);
    return unit == UnitBinner || unit == UnitNode || unit == UnitTree;
  endfunction

  function automatic rbd_t store_answer(int unsigned unit, rbq_t request);
    rbd_t answer;
    answer = '0;
    if (request.valid) begin
      for (int j = 0; j < 4; j++) begin
        int unsigned word;
        word = int'(request.address) + j;
        if (image_owner(word) == unit) answer[32*j+:32] = store[request.copy][word];
      end
    end
    return answer;
  endfunction

  always @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      shadow_write_q = '0;
      for (int u = 0; u < Units; u++) begin
        readback_bus[u] <= '0;
        for (int k = 0; k < LateStages; k++) answer_pipe[u][k] = '0;
      end
    end else begin
      // Answer from the entries as they stood in the cycle of the request
      for (int u = 0; u < Units; u++) begin
        if (reads_through_copies(u)) begin
          readback_bus[u] <= answer_pipe[u][LateStages-1];
          for (int k = LateStages - 1; k > 0; k--) answer_pipe[u][k] = answer_pipe[u][k-1];
          answer_pipe[u][0] = store_answer(u, readback_request);
        end else begin
          readback_bus[u] <= store_answer(u, readback_late);
        end
      end

      // Store the write of the previous cycle
      if (shadow_write_q.valid) begin
        store[shadow_write_q.copy][shadow_write_q.address] = shadow_write_q.data &
            image_mask(int'(shadow_write_q.address));
      end
      shadow_write_q = shadow_write;
      if (shadow_write.valid) shadow_writes_seen++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bus timing of the context controller: the late request, the order of shadow writes and
  // readback requests, and the response time of each access

  rbq_t        request_history                 [LateStages];
  longint      bus_cycle = 0;
  longint      last_shadow_write = -1000;
  longint      request_cycle = 0;
  bit          request_shadow_read = 1'b0;
  int unsigned shadow_reads_timed = 0;
  int unsigned closest_read_after_write = 1000;

  always @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      for (int k = 0; k < LateStages; k++) request_history[k] = '0;
      last_shadow_write = -1000;
    end else begin
      bus_cycle++;
      if (readback_late !== request_history[LateStages-1]) begin
        $fatal(1, "late readback request is not the request of %0d cycles before", LateStages);
      end
      for (int k = LateStages - 1; k > 0; k--) request_history[k] = request_history[k-1];
      request_history[0] = readback_request;

      if (shadow_write.valid) last_shadow_write = bus_cycle;
      if (readback_request.valid) begin
        if (bus_cycle - last_shadow_write < longint'(ShadowWriteEdges)) begin
          $fatal(1, "readback request %0d cycles after a shadow write",
                 bus_cycle - last_shadow_write);
        end
        if (bus_cycle - last_shadow_write < longint'(closest_read_after_write)) begin
          closest_read_after_write = 32'(bus_cycle - last_shadow_write);
        end
      end

      if (context_request.valid) begin
        request_cycle = bus_cycle;
        request_shadow_read = !context_request.write
            && context_request.address >= RegShadowBase
            && 32'(context_request.address) < 32'(RegShadowBase) + 4 * ImageWords;
      end
      if (context_response.valid) begin
        longint expected;
        expected = (request_shadow_read && !context_response.error) ? longint'(ShadowReadCycles) : 64'd1;
        if (bus_cycle - request_cycle != expected) begin
          $fatal(1, "context response %0d cycles after its request, expected %0d",
                 bus_cycle - request_cycle, expected);
        end
        if (request_shadow_read && !context_response.error) shadow_reads_timed++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Message source and sink stand-ins: acceptance reported one cycle later, retirement of the
  // outcome and of the state update in order, each on its own stream and delay

  typedef struct {
    int unsigned number;
    bit          context_id;
    longint      due;
  } message_t;

  message_t    in_flight                  [$];
  message_t    settling                   [$];
  longint      cycle = 0;
  int unsigned next_sequence = 0;
  int unsigned accept_percent = 0;
  bit          accept_at_flip = 1'b0;
  int unsigned retire_delay_min = 4;
  int unsigned retire_delay_max = 12;
  int unsigned settle_delay_min = 2;
  int unsigned settle_delay_max = 16;
  int unsigned old_settles = 0;
  longint      last_old_outcome_cycle = 0;
  longint      last_old_settle_cycle = 0;
  int unsigned swaps_after_outcome = 0;
  int unsigned swaps_after_settle = 0;
  bit          previous_active = 1'b0;
  int unsigned expected_swap_sequence = 0;
  longint      flip_cycle = 0;
  longint      last_old_retire_cycle = 0;
  longint      swapped_cycle = 0;
  int unsigned swap_pulses = 0;
  int unsigned swapped_pulses = 0;
  int unsigned arm_failed_pulses = 0;
  int unsigned messages_accepted = 0;
  int unsigned max_drain_latency = 0;

  always @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      accept <= '0;
      retire <= '0;
      state_retire <= '0;
      settling.delete();
      next_sequence   = 0;
      previous_active = 1'b0;
      in_flight.delete();
    end else begin
      cycle++;

      // Note the flip as the message source sees it
      if (context_state.active != previous_active) begin
        expected_swap_sequence = next_sequence;
        previous_active        = context_state.active;
      end

      // Accept a message with the current context
      accept.accept <= 1'b0;
      accept.swap   <= 1'b0;
      // The scan result is peeked so that an acceptance can land exactly on the flip edge
      if ((accept_percent != 0 && $urandom_range(
              99
          ) < accept_percent) || (accept_at_flip && u_ctx.scan_done)) begin
        message_t message;
        message.number     = next_sequence;
        message.context_id = context_state.active;
        message.due        = cycle + longint'($urandom_range(retire_delay_max, retire_delay_min));
        in_flight.push_back(message);
        message.due = cycle + longint'($urandom_range(settle_delay_max, settle_delay_min));
        settling.push_back(message);
        accept.accept     <= 1'b1;
        accept.context_id <= context_state.active;
        next_sequence = (next_sequence + 1) % (1 << SequenceWidth);
        messages_accepted++;
      end
      accept.next_sequence <= SequenceWidth'(next_sequence);

      // Retire the oldest message when it is due
      retire.retire <= 1'b0;
      if (in_flight.size() != 0 && in_flight[0].due <= cycle) begin
        retire.retire     <= 1'b1;
        retire.context_id <= in_flight[0].context_id;
        if (in_flight[0].context_id != context_state.active) begin
          last_old_retire_cycle  = cycle;
          last_old_outcome_cycle = cycle;
        end
        void'(in_flight.pop_front());
      end

      // Retire the oldest state update when it is due; it can come before or after the outcome
      state_retire.retire <= 1'b0;
      if (settling.size() != 0 && settling[0].due <= cycle) begin
        state_retire.retire     <= 1'b1;
        state_retire.context_id <= settling[0].context_id;
        if (settling[0].context_id != context_state.active) begin
          last_old_retire_cycle = cycle;
          last_old_settle_cycle = cycle;
          old_settles++;
        end
        void'(settling.pop_front());
      end

      // Check the controller's pulses
      if (count_ctx.swap) begin
        swap_pulses++;
        flip_cycle = cycle;
      end
      if (count_ctx.arm_failed) begin
        arm_failed_pulses++;
      end
      if (count_ctx.swapped) begin
        longint since;
        swapped_pulses++;
        swapped_cycle = cycle;
        foreach (in_flight[i]) begin
          if (in_flight[i].context_id != context_state.active) begin
            $fatal(1, "SWAPPED with message %0d of the old context in flight", in_flight[i].number);
          end
        end
        foreach (settling[i]) begin
          if (settling[i].context_id != context_state.active) begin
            $fatal(1, "SWAPPED with the state update of message %0d of the old context open",
                   settling[i].number);
          end
        end
        since = cycle - ((last_old_retire_cycle > flip_cycle) ? last_old_retire_cycle : flip_cycle);
        if (last_old_retire_cycle > flip_cycle) begin
          if (last_old_settle_cycle > last_old_outcome_cycle) swaps_after_settle++;
          else swaps_after_outcome++;
        end
        if (since > longint'(max_drain_latency)) max_drain_latency = 32'(since);
        if (since > 8) begin
          $fatal(1, "SWAPPED %0d cycles after the last old message", since);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Live table stand-ins: the CAM answers a query a fixed three cycles later, INST_ACT after a
  // random delay

  localparam int unsigned CamReadCycles = 3;

  logic        [      KeyWidth-1:0] cam_key             [CFG.instruments];
  logic                             cam_valid           [CFG.instruments];
  logic        [    ScoreWidth-1:0] act_buy             [CFG.instruments];
  logic        [    ScoreWidth-1:0] act_sell            [CFG.instruments];
  commit_t                          last_commit;
  actw_t                            last_act_write;
  int unsigned                      commits_seen = 0;
  int unsigned                      act_writes_seen = 0;
  int                               cam_wait = -1;
  int                               act_wait = -1;
  logic        [InstIndexWidth-1:0] cam_index;
  logic        [InstIndexWidth-1:0] act_index;

  always @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      cam_data <= '0;
      act_data <= '0;
      cam_wait = -1;
      act_wait = -1;
    end else begin
      for (int g = 0; g < InstrumentCopies; g++) begin
        if (cam_commit_copies[g] !== cam_commit) $fatal(1, "CAM commit copy %0d differs", g);
      end
      if (cam_commit.valid) begin
        cam_key[cam_commit.index]   = cam_commit.key;
        cam_valid[cam_commit.index] = cam_commit.key_valid;
        last_commit                 = cam_commit;
        commits_seen++;
      end
      if (act_write.valid) begin
        act_buy[act_write.index]  = act_write.buy;
        act_sell[act_write.index] = act_write.sell;
        last_act_write            = act_write;
        act_writes_seen++;
      end

      // Answer queries
      cam_data.valid <= 1'b0;
      act_data.valid <= 1'b0;
      if (cam_query.valid) begin
        cam_wait  = CamReadCycles - 1;
        cam_index = cam_query.index;
      end
      if (cam_wait == 0) begin
        cam_data.valid     <= 1'b1;
        cam_data.key       <= cam_key[cam_index];
        cam_data.key_valid <= cam_valid[cam_index];
      end
      if (cam_wait >= 0) cam_wait--;
      if (act_query.valid) begin
        act_wait  = $urandom_range(3);
        act_index = act_query.index;
      end
      if (act_wait == 0) begin
        act_data.valid <= 1'b1;
        act_data.buy   <= act_buy[act_index];
        act_data.sell  <= act_sell[act_index];
      end
      if (act_wait >= 0) act_wait--;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ports are closed while the internal reset is asserted

  always @(negedge clk) begin
    if (!reset_n) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid
          || irq) begin
        $fatal(1, "AXI4-Lite port or irq active in reset");
      end
    end
  end

  initial begin
    #(longint'(TimeoutCycles) * 10);
    $fatal(1, "timeout");
  end

  // ---------------------------------------------------------------------------------------------
  // AXI4-Lite master

  task automatic send_address(input logic [AxilAddrWidth-1:0] address);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = address;
    while (!s_axil_awready) @(negedge clk);
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
  endtask

  task automatic send_address_read(input logic [AxilAddrWidth-1:0] address);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = address;
    while (!s_axil_arready) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
  endtask

  task automatic send_data(input logic [31:0] data, input logic [3:0] strobe);
    s_axil_wvalid = 1'b1;
    s_axil_wdata  = data;
    s_axil_wstrb  = strobe;
    while (!s_axil_wready) @(negedge clk);
    @(negedge clk);
    s_axil_wvalid = 1'b0;
    s_axil_wdata  = '0;
    s_axil_wstrb  = '0;
  endtask

  // Write; order 0 sends address and data together, 1 address first, 2 data first
  task automatic axil_write(input logic [AxilAddrWidth-1:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, input int order, output logic [1:0] resp);
    @(negedge clk);
    fork
      begin
        if (order == 2) repeat (3) @(negedge clk);
        send_address(address);
      end
      begin
        if (order == 1) repeat (3) @(negedge clk);
        send_data(data, strobe);
      end
    join
    while (!s_axil_bvalid) @(negedge clk);
    repeat ($urandom_range(2)) @(negedge clk);
    s_axil_bready = 1'b1;
    resp          = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [AxilAddrWidth-1:0] address, output logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = address;
    while (!s_axil_arready) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    while (!s_axil_rvalid) @(negedge clk);
    repeat ($urandom_range(2)) @(negedge clk);
    s_axil_rready = 1'b1;
    data          = s_axil_rdata;
    resp          = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // Address and data handshakes only; the response is taken separately
  task automatic post_write(input logic [AxilAddrWidth-1:0] address, input logic [31:0] data,
                            input int address_delay, input int data_delay);
    @(negedge clk);
    fork
      begin
        repeat (address_delay) @(negedge clk);
        send_address(address);
      end
      begin
        repeat (data_delay) @(negedge clk);
        send_data(data, 4'hF);
      end
    join
  endtask

  task automatic post_read(input logic [AxilAddrWidth-1:0] address);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = address;
    while (!s_axil_arready) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
  endtask

  // Hold a response for some cycles, checking that it stays, then take it
  task automatic take_write_response(input int unsigned hold, input logic [1:0] expected);
    logic [1:0] resp;
    while (!s_axil_bvalid) @(negedge clk);
    resp = s_axil_bresp;
    repeat (hold) begin
      @(negedge clk);
      if (!s_axil_bvalid || s_axil_bresp !== resp) $fatal(1, "write response changed while held");
    end
    if (resp !== expected) $fatal(1, "bresp %0d, expected %0d", resp, expected);
    s_axil_bready = 1'b1;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic take_read_response(input int unsigned hold, input logic [31:0] expected,
                                    input logic [1:0] expected_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    repeat (hold) begin
      @(negedge clk);
      if (!s_axil_rvalid || s_axil_rdata !== data || s_axil_rresp !== resp) begin
        $fatal(1, "read response changed while held");
      end
    end
    if (data !== expected || resp !== expected_resp) begin
      $fatal(1, "read 0x%08h resp %0d, expected 0x%08h resp %0d", data, resp, expected,
             expected_resp);
    end
    s_axil_rready = 1'b1;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic write_expect(input logic [AxilAddrWidth-1:0] address, input logic [31:0] data,
                              input logic [1:0] expected);
    logic [1:0] resp;
    axil_write(address, data, 4'hF, $urandom_range(2), resp);
    if (resp !== expected) begin
      $fatal(1, "write 0x%05h = 0x%08h: bresp %0d, expected %0d", address, data, resp, expected);
    end
  endtask

  task automatic write_ok(input logic [AxilAddrWidth-1:0] address, input logic [31:0] data);
    write_expect(address, data, Okay);
  endtask

  task automatic read_expect(input logic [AxilAddrWidth-1:0] address, input logic [31:0] expected,
                             input logic [1:0] expected_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(address, data, resp);
    if (resp !== expected_resp || data !== expected) begin
      $fatal(1, "read 0x%05h: 0x%08h resp %0d, expected 0x%08h resp %0d", address, data, resp,
             expected, expected_resp);
    end
  endtask

  task automatic read_word(input logic [AxilAddrWidth-1:0] address, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(address, data, resp);
    if (resp !== Okay) $fatal(1, "read 0x%05h: SLVERR", address);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference CRC-32: reflected polynomial 0xEDB88320, preset and final inversion, byte by byte

  function automatic logic [31:0] crc_bytes(input logic [31:0] crc, input logic [7:0] value);
    logic [31:0] next;
    next = crc ^ {24'h0, value};
    for (int k = 0; k < 8; k++) begin
      if (next[0]) next = (next >> 1) ^ 32'hEDB8_8320;
      else next = next >> 1;
    end
    return next;
  endfunction

  logic [31:0] image               [2][ImageWords];
  bit          model_active = 1'b0;

  function automatic logic [31:0] image_crc(input bit copy);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int w = 0; w < ImageWords; w++) begin
      for (int b = 0; b < 4; b++) crc = crc_bytes(crc, image[copy][w][8*b+:8]);
    end
    return ~crc;
  endfunction

  task automatic check_reference_crc();
    logic  [31:0] crc;
    string        text;
    text = "123456789";
    crc  = 32'hFFFF_FFFF;
    for (int i = 0; i < text.len(); i++) crc = crc_bytes(crc, text[i]);
    if (~crc !== 32'hCBF4_3926) $fatal(1, "reference CRC-32 gives 0x%08h", ~crc);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Image generation

  logic [31:0] generated[ImageWords];

  function automatic logic [31:0] descriptor_word(bit enable, int unsigned offset,
                                                  int unsigned length);
    logic [31:0] word;
    word        = $urandom() & 32'h6000_0000;
    word[31]    = enable;
    word[26:24] = 3'(length - 1);
    word[7:0]   = 8'(offset);
    return word;
  endfunction

  // Fill generated[] with an image that passes every ARM check for TYPE_OFFSET 2
  task automatic generate_image();
    int unsigned entry;
    for (int w = 0; w < ImageWords; w++) generated[w] = $urandom();

    // Types: even types enabled; odd types disabled with descriptors that would fail
    for (int t = 0; t < 16; t++) begin
      int unsigned base;
      int unsigned key;
      int unsigned trigger;
      base                = ImageTypeBase + ImageTypeStride * t;
      key                 = $urandom_range(15);
      trigger             = (key + 1 + $urandom_range(14)) % 16;
      generated[base]     = {1'b0, 15'h0, 4'(trigger), 4'(key), 8'(t + 1)};
      generated[base][31] = (t % 2 == 0);
      for (int d = 0; d < 16; d++) begin
        if (d == key) begin
          generated[base+1+d] = descriptor_word(1'b1, 4 + $urandom_range(3), 8);
        end else if (d == trigger) begin
          generated[base+1+d] = descriptor_word(1'b1, 14 + $urandom_range(10), 2);
        end else if (t % 2 == 1) begin
          generated[base+1+d] = descriptor_word(1'b1, 0, 1);
        end else begin
          generated[base+1+d] =
              descriptor_word(1'($urandom_range(1)), 4 + $urandom_range(58), 1 + $urandom_range(7));
        end
      end
    end

    // Pool: runs of random length with gaps, some back to back, one of 31 entries
    entry = 0;
    for (int c = 0; c < CFG.comparators; c++) generated[ImagePoolBase+c] &= 32'h7FFF_FFFF;
    for (int f = 0; f < CFG.features; f++) begin
      int unsigned length;
      int          threshold;
      length = (f == 3) ? CFG.thresholds : $urandom_range(20);
      if ($urandom_range(1) == 1 || f == 4) entry += 1 + $urandom_range(3);
      if (entry + length > CFG.comparators) break;
      threshold = -3000 + int'($urandom_range(2000));
      for (int r = 0; r < length; r++) begin
        generated[ImagePoolBase+entry] = {1'b1, 2'b00, 5'(f), 3'b000, 5'(r), 16'(threshold)};
        threshold += int'($urandom_range(2) * $urandom_range(400));
        entry++;
      end
    end
  endtask

  // Write every word to the shadow copy and keep the model
  task automatic load_image();
    for (int w = 0; w < ImageWords; w++) begin
      write_ok(RegShadowBase + 18'(4 * w), generated[w]);
      image[!model_active][w] = generated[w] & image_mask(w);
    end
  endtask

  task automatic patch_word(input int unsigned word, input logic [31:0] value);
    write_ok(RegShadowBase + 18'(4 * word), value);
    image[!model_active][word] = value & image_mask(word);
  endtask

  // Compare sampled shadow words with the model
  task automatic check_shadow(input int unsigned samples);
    for (int i = 0; i < samples; i++) begin
      int unsigned word;
      word = (i < 8) ? i * 777 % ImageWords : $urandom_range(ImageWords - 1);
      read_expect(RegShadowBase + 18'(4 * word), image[!model_active][word], Okay);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Context helpers

  function automatic logic [31:0] status_word(kw_ctx_state_e state, bit active, bit valid,
                                              bit swapped, bit failed, kw_arm_fail_e code);
    logic [31:0] word;
    word       = '0;
    word[1:0]  = state;
    word[2]    = active;
    word[3]    = valid;
    word[4]    = swapped;
    word[5]    = failed;
    word[11:8] = code;
    return word;
  endfunction

  task automatic wait_state(input kw_ctx_state_e state, output logic [31:0] status);
    do read_word(RegCtxStatus, status); while (status[1:0] != state);
  endtask

  task automatic read_counter(input int unsigned index, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    read_word(RegCounterBase + 18'(8 * index), low);
    read_word(RegCounterBase + 18'(8 * index + 4), high);
    value = {high, low};
  endtask

  // Arm with the given expected CRC and wait for the result
  task automatic arm(input logic [31:0] expect_crc, input kw_arm_fail_e code,
                     input bit model_valid);
    logic [31:0] status;
    logic [31:0] seen;
    logic [63:0] swaps_before;
    logic [63:0] swaps_after;
    int unsigned failed_before;
    logic [31:0] computed;
    computed = image_crc(!model_active);
    read_counter(CNT_SWAPS, swaps_before);
    failed_before = arm_failed_pulses;
    write_ok(RegCtxCrcExpect, expect_crc);
    read_expect(RegCtxCrcExpect, expect_crc, Okay);
    write_ok(RegCtxArm, 32'h1);
    read_word(RegCtxStatus, status);
    if (status[1:0] != 2'(CTX_SCANNING)) $fatal(1, "status 0x%08h after ARM", status);
    if (status[5:4] != 2'b00) $fatal(1, "SWAPPED or FAILED not cleared by ARM: 0x%08h", status);

    // Requests that must be refused while scanning
    write_expect(RegCtxArm, 32'h1, SlaveError);
    write_expect(RegCtxCrcExpect, 32'h1234_5678, SlaveError);
    write_expect(RegShadowBase + 18'(4 * 100), 32'hFFFF_FFFF, SlaveError);
    read_expect(RegShadowBase + 18'(4 * 100), 32'h0, SlaveError);

    if (code == ARM_OK) begin
      wait_state(CTX_IDLE, status);
      model_active = !model_active;
      if (status !== status_word(CTX_IDLE, model_active, 1'b1, 1'b1, 1'b0, ARM_OK)) begin
        $fatal(1, "status 0x%08h after a good ARM", status);
      end
      read_expect(RegCtxSwapSeq, 32'(expected_swap_sequence), Okay);
    end else begin
      wait_state(CTX_IDLE, status);
      if (status !== status_word(CTX_IDLE, model_active, model_valid, 1'b0, 1'b1, code)) begin
        $fatal(1, "status 0x%08h after an ARM that fails with code %0d", status, code);
      end
      if (arm_failed_pulses != failed_before + 1) $fatal(1, "ARM_FAILED not reported once");
    end
    read_word(RegCtxCrcSeen, seen);
    if (seen !== computed) $fatal(1, "CTX_CRC_SEEN 0x%08h, reference 0x%08h", seen, computed);
    read_counter(CNT_SWAPS, swaps_after);
    if (swaps_after != swaps_before + ((code == ARM_OK) ? 1 : 0)) begin
      $fatal(1, "SWAPS went from %0d to %0d", swaps_before, swaps_after);
    end
  endtask

  // Patch a few words, expect one failure code, then restore them
  logic [31:0] saved[int unsigned];

  task automatic break_word(input int unsigned word, input logic [31:0] value);
    if (!saved.exists(word)) saved[word] = image[!model_active][word];
    patch_word(word, value);
  endtask

  task automatic restore_words();
    foreach (saved[word]) patch_word(word, saved[word]);
    saved.delete();
  endtask

  task automatic expect_failure(input string name, input kw_arm_fail_e code);
    $display("[%0t] ARM check: %s, expecting code %0d", $time, name, code);
    arm(image_crc(!model_active), code, 1'b1);
    restore_words();
  endtask

  function automatic int unsigned find_run_start(input int unsigned minimum_length);
    for (int c = 0; c < CFG.comparators - 1; c++) begin
      logic [31:0] word;
      word = image[!model_active][ImagePoolBase+c];
      if (word[31] && word[20:16] == 0) begin
        int unsigned length;
        length = 0;
        while (c + length < CFG.comparators
               && image[!model_active][ImagePoolBase+c+length][31]
               && image[!model_active][ImagePoolBase+c+length][28:24] == word[28:24])
        length++;
        if (length >= minimum_length) return c;
      end
    end
    $fatal(1, "no pool run of %0d entries", minimum_length);
    return 0;
  endfunction

  // Last entry of a run of two or more that is followed at once by another run of two or more
  function automatic int unsigned find_adjacent_runs();
    for (int c = 1; c + 2 < CFG.comparators; c++) begin
      logic [31:0] here;
      logic [31:0] next;
      logic [31:0] after;
      here  = image[!model_active][ImagePoolBase+c];
      next  = image[!model_active][ImagePoolBase+c+1];
      after = image[!model_active][ImagePoolBase+c+2];
      if (here[31] && here[20:16] != 0 && next[31] && next[20:16] == 0 && after[31]
          && after[28:24] == next[28:24]) begin
        return c;
      end
    end
    $fatal(1, "no two adjacent pool runs");
    return 0;
  endfunction

  function automatic int unsigned find_free_entry();
    for (int c = CFG.comparators - 1; c > 0; c--) begin
      if (!image[!model_active][ImagePoolBase+c][31] && !image[!model_active][ImagePoolBase+c-1][31])
        return c;
    end
    $fatal(1, "no free pool entry");
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Test sequence

  logic [31:0] read_data;
  logic [63:0] counter;
  logic [ 1:0] resp;
  logic [31:0] crc_first;
  logic [31:0] crc_second;

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic test_reset_values();
    $display("[%0t] reset values and read-only registers", $time);
    read_expect(RegId, KwIdValue, Okay);
    read_expect(RegBuild0, {8'(CFG.latency), 8'(CFG.features), 4'h0, 4'(CFG.depth), 8'(CFG.trees)},
                Okay);
    read_expect(RegBuild1, {16'(CFG.instruments), 16'(CFG.comparators)}, Okay);
    read_expect(RegIrqStatus, 32'h0, Okay);
    read_expect(RegIrqEnable, 32'h0, Okay);
    read_expect(RegFrameHeader, 32'h0, Okay);
    read_expect(RegFrameLength, 32'h0000_0300, Okay);
    read_expect(RegTypeOffset, 32'h2, Okay);
    for (int k = 0; k < CFG.filters; k++) begin
      read_expect(RegFilterBase + 18'(8 * k), 32'h0, Okay);
      read_expect(RegFilterBase + 18'(8 * k + 4), 32'h0, Okay);
    end
    read_expect(RegCtxStatus, 32'h0, Okay);
    read_expect(RegCtxCrcExpect, 32'h0, Okay);
    read_expect(RegCtxArm, 32'h0, Okay);
    read_expect(RegCtxSwapSeq, 32'h0, Okay);
    read_expect(RegCtxCrcSeen, 32'h0, Okay);
    for (int n = 0; n < CNT_COUNT; n++) begin
      read_counter(n, counter);
      if (counter != 0) $fatal(1, "counter %0d is %0d after reset", n, counter);
    end
    if (context_state.active !== 1'b0 || context_state.model_valid !== 1'b0) begin
      $fatal(1, "context state after reset");
    end
  endtask

  task automatic test_global_registers();
    logic [31:0] header_before;
    logic [17:0] unmapped[16] = '{
        18'h0000C,
        18'h00018,
        18'h0002C,
        18'h00180,
        18'h00214,
        18'h002FC,
        18'h00300,
        18'h00588,
        18'h0100C,
        18'h01FFC,
        18'h02000,
        18'h03800,
        18'h10000,
        18'h1FFFC,
        18'h26000,
        18'h3FFFC
    };
    logic [17:0] read_only[9] = '{
        RegId,
        RegBuild0,
        RegBuild1,
        RegCtxStatus,
        RegCtxSwapSeq,
        RegCtxCrcSeen,
        RegCounterBase,
        RegCounterBase + 18'(4),
        RegCounterBase + 18'(8 * 20 + 4)
    };
    logic [3:0] strobes[5] = '{4'h0, 4'h1, 4'h7, 4'hE, 4'h8};
    $display("[%0t] global registers, decode errors and strobes", $time);
    write_ok(RegFrameHeader, 32'hFFFF_FFA5);
    read_expect(RegFrameHeader, 32'h0000_00A5, Okay);
    write_ok(RegFrameLength, 32'hFFFF_FFFF);
    read_expect(RegFrameLength, 32'hFFFF_030F, Okay);
    write_ok(RegFrameLength, 32'hFFF0_0105);
    read_expect(RegFrameLength, 32'hFFF0_0105, Okay);
    if (global_config.length_adjust !== 16'hFFF0 || global_config.length_wide !== 1'b1
        || global_config.length_big_endian !== 1'b0 || global_config.length_offset !== 4'h5
        || global_config.header_length !== 8'hA5) begin
      $fatal(1, "gcfg_o does not follow the framing registers");
    end
    write_ok(RegTypeOffset, 32'hFFFF_FFF7);
    read_expect(RegTypeOffset, 32'h7, Okay);
    write_ok(RegTypeOffset, 32'h2);
    for (int k = 0; k < CFG.filters; k++) begin
      write_ok(RegFilterBase + 18'(8 * k), 32'hFFFF_FFFF ^ k);
      write_ok(RegFilterBase + 18'(8 * k + 4), 32'hE000_0000 + k);
    end
    for (int k = 0; k < CFG.filters; k++) begin
      read_expect(RegFilterBase + 18'(8 * k), (32'hFFFF_FFFF ^ k) & 32'h8003_FFFF, Okay);
      read_expect(RegFilterBase + 18'(8 * k + 4), 32'hE000_0000 + k, Okay);
      if (global_config.filter[k].port !== 16'(16'hFFFF ^ k)
          || global_config.filter[k].group !== 32'hE000_0000 + k
          || !global_config.filter[k].enable) begin
        $fatal(1, "gcfg_o filter %0d", k);
      end
    end

    // Address bits 1:0 are ignored
    write_ok(RegIrqEnable + 2, 32'h0);
    read_expect(RegIrqEnable + 3, 32'h0, Okay);

    // Unmapped addresses
    foreach (unmapped[i]) begin
      write_expect(unmapped[i], 32'hFFFF_FFFF, SlaveError);
      read_expect(unmapped[i], 32'h0, SlaveError);
    end

    // Read-only registers
    foreach (read_only[i]) write_expect(read_only[i], 32'hFFFF_FFFF, SlaveError);
    read_expect(RegId, KwIdValue, Okay);
    read_expect(RegCtxStatus, 32'h0, Okay);

    // Partial strobes change nothing
    read_word(RegFrameHeader, header_before);
    foreach (strobes[i]) begin
      axil_write(RegFrameHeader, 32'h5A, strobes[i], i % 3, resp);
      if (resp !== SlaveError) $fatal(1, "partial strobe accepted");
    end
    read_expect(RegFrameHeader, header_before, Okay);
    axil_write(RegShadowBase + 18'(4 * 5), 32'h1234_5678, 4'h3, 0, resp);
    if (resp !== SlaveError) $fatal(1, "partial shadow write accepted");
    if (shadow_writes_seen != 0) $fatal(1, "partial shadow write reached the stores");
    axil_write(RegCtxCrcExpect, 32'h1234_5678, 4'hB, 1, resp);
    read_expect(RegCtxCrcExpect, 32'h0, Okay);
    axil_write(RegCtxArm, 32'h1, 4'h1, 2, resp);
    read_expect(RegCtxStatus, 32'h0, Okay);

    // Write and read presented together: the read sees the write
    for (int i = 0; i < 4; i++) begin
      logic [31:0] data;
      logic [ 1:0] read_resp;
      logic [ 1:0] write_resp;
      fork
        axil_write(RegIrqEnable, 32'(i + 5), 4'hF, 0, write_resp);
        axil_read(RegIrqEnable, data, read_resp);
      join
      if (data !== 32'((i + 5) & 4'hF)) $fatal(1, "read beside a write returned 0x%08h", data);
    end
    write_ok(RegIrqEnable, 32'h0);
  endtask

  task automatic test_counters();
    logic [63:0] expected[CNT_COUNT];
    logic [31:0] low;
    $display("[%0t] counters and snapshot", $time);
    for (int n = 0; n < CNT_COUNT; n++) read_counter(n, expected[n]);

    // Pulse every event a known number of times
    for (int n = 0; n < 30; n++) begin
      @(negedge clk);
      count_ingress = '{
          frame: n < 1,
          discarded: n < 2,
          filtered: n < 3,
          truncated: n < 4,
          fcs_error: n < 5
      };
      count_split = '{accepted: n < 6, rejected: n < 7};
      count_align = '{
          pass: n < 8,
          buy: n < 9,
          sell: n < 10,
          flagged: n < 11,
          no_model: n < 12,
          unknown_type: n < 13,
          no_key: n < 14,
          cam_miss: n < 15,
          fcs: n < 16,
          retract: n < 17,
          log_drop: n < 21
      };
      count_extract.field_overflow = (n < 3) ? 4'(n + 4) : 4'h0;
      count_feature.feature_overflow = (n < 2) ? 5'(n * 15 + 1) : 5'h0;
    end
    @(negedge clk);
    count_ingress = '0;
    count_split   = '0;
    count_align   = '0;
    count_extract = '0;
    count_feature = '0;
    for (int n = 0; n < CNT_COUNT; n++) begin
      logic [63:0] delta;
      // The line arbiter counters get no events in this testbench
      delta = (n == CNT_SWAPS || n >= CNT_LINE_ACCEPTED) ? 0 : (n == CNT_FIELD_OVERFLOW) ? 15
          : (n == CNT_FEATURE_OVERFLOW) ? 17 : (n == CNT_LOG_DROPS) ? 21 : 64'(n + 1);
      read_counter(n, counter);
      if (counter != expected[n] + delta) begin
        $fatal(1, "counter %0d is %0d, expected %0d", n, counter, expected[n] + delta);
      end
    end

    // Carry into the high half and the shared snapshot
    @(negedge clk);
    u_csr.counter_value[CNT_MSG_ACCEPTED] = 64'h0000_0001_FFFF_FFFE;
    count_split.accepted = 1'b1;
    repeat (3) @(negedge clk);
    count_split.accepted = 1'b0;
    read_word(RegCounterBase + 18'(8 * CNT_MSG_ACCEPTED), low);
    read_word(RegCounterBase + 18'(8 * CNT_RX_FRAMES), read_data);
    read_expect(RegCounterBase + 18'(8 * CNT_DEC_BUY + 4), 32'h0, Okay);
    read_word(RegCounterBase + 18'(8 * CNT_MSG_ACCEPTED), low);
    if (low !== 32'h1) $fatal(1, "counter low half 0x%08h after carry", low);
    read_expect(RegCounterBase + 18'(8 * CNT_DEC_BUY + 4), 32'h2, Okay);
    read_expect(RegCounterBase + 18'(8 * CNT_MSG_ACCEPTED + 4), 32'h2, Okay);
    write_ok(RegIrqStatus, 32'hF);
  endtask

  task automatic test_interrupts();
    $display("[%0t] interrupt status, enable and clear", $time);
    write_ok(RegIrqStatus, 32'hF);
    read_expect(RegIrqStatus, 32'h0, Okay);
    @(negedge clk);
    count_align.retract = 1'b1;
    @(negedge clk);
    count_align.retract = 1'b0;
    read_expect(RegIrqStatus, 32'h4, Okay);
    if (irq !== 1'b0) $fatal(1, "irq without an enable");
    write_ok(RegIrqEnable, 32'hFFFF_FFF4);
    read_expect(RegIrqEnable, 32'h34, Okay);
    @(negedge clk);
    if (irq !== 1'b1) $fatal(1, "irq low with an enabled status bit");
    write_ok(RegIrqStatus, 32'h4);
    read_expect(RegIrqStatus, 32'h0, Okay);
    @(negedge clk);
    if (irq !== 1'b0) $fatal(1, "irq high after the clear");

    // An event in the cycle of the clearing write keeps the bit
    @(negedge clk);
    count_align.log_drop = 1'b1;
    @(negedge clk);
    count_align.log_drop = 1'b0;
    read_expect(RegIrqStatus, 32'h8, Okay);
    fork
      write_ok(RegIrqStatus, 32'h8);
      begin
        // Find the cycle in which the write reaches the register, from the request register
        do
        @(negedge clk);
        while (
            !(u_csr.request.valid && u_csr.request.write && u_csr.request.address == RegIrqStatus));
        count_align.log_drop = 1'b1;
        @(negedge clk);
        count_align.log_drop = 1'b0;
      end
    join
    read_expect(RegIrqStatus, 32'h8, Okay);
    write_ok(RegIrqStatus, 32'h8);
    read_expect(RegIrqStatus, 32'h0, Okay);
    write_ok(RegIrqEnable, 32'h3);
  endtask

  // Count the responses taken at each edge, for the back-to-back runs
  int unsigned        write_responses = 0;
  logic        [31:0] read_responses      [$];
  bit                 back_to_back = 1'b0;

  always @(posedge clk) begin
    if (back_to_back && s_axil_bvalid && s_axil_bready) begin
      write_responses++;
      if (s_axil_bresp !== Okay) $fatal(1, "back-to-back write got SLVERR");
    end
    if (back_to_back && s_axil_rvalid && s_axil_rready) read_responses.push_back(s_axil_rdata);
  end

  task automatic test_axil_ordering();
    int unsigned responses_before;
    $display("[%0t] AXI4-Lite: a second write behind a held response", $time);
    post_write(RegFrameHeader, 32'h11, 0, 0);
    post_write(RegFrameHeader, 32'h22, 0, 2);
    repeat (40) @(negedge clk);
    if (!s_axil_bvalid) $fatal(1, "no response for the first write");
    if (s_axil_awready || s_axil_wready) $fatal(1, "a third write accepted while two are open");
    if (global_config.header_length !== 8'h11) begin
      $fatal(1, "second write took effect before the first response was taken");
    end

    $display("[%0t] AXI4-Lite: a read goes ahead of the waiting write", $time);
    post_read(RegFrameHeader);
    take_read_response(30, 32'h11, Okay);
    if (global_config.header_length !== 8'h11) $fatal(1, "waiting write took effect");
    take_write_response(5, Okay);
    take_write_response(0, Okay);
    if (global_config.header_length !== 8'h22) $fatal(1, "second write lost");

    $display("[%0t] AXI4-Lite: writes and a second read behind a held read response", $time);
    post_read(RegFrameHeader);
    post_write(RegFrameHeader, 32'h33, 0, 0);
    take_write_response(3, Okay);
    if (global_config.header_length !== 8'h33) $fatal(1, "write behind a held read was not done");
    post_read(RegFrameHeader);
    take_read_response(40, 32'h22, Okay);
    take_read_response(0, 32'h33, Okay);

    $display("[%0t] AXI4-Lite: address long before data, data long before address", $time);
    post_write(RegFrameHeader, 32'h44, 0, 12);
    take_write_response(0, Okay);
    read_expect(RegFrameHeader, 32'h44, Okay);
    post_write(RegFrameHeader, 32'h55, 12, 0);
    take_write_response(0, Okay);
    read_expect(RegFrameHeader, 32'h55, Okay);

    $display("[%0t] AXI4-Lite: back-to-back writes and reads", $time);
    responses_before = write_responses;
    back_to_back = 1'b1;
    s_axil_bready = 1'b1;
    @(negedge clk);
    fork
      for (int k = 0; k < CFG.filters; k++) send_address(RegFilterBase + 18'(8 * k + 4));
      for (int k = 0; k < CFG.filters; k++) send_data(32'hC0A8_0100 + k, 4'hF);
    join
    repeat (8) @(negedge clk);
    s_axil_bready = 1'b0;
    if (write_responses != responses_before + CFG.filters) begin
      $fatal(1, "%0d responses to %0d back-to-back writes", write_responses - responses_before,
             CFG.filters);
    end
    read_responses.delete();
    s_axil_rready = 1'b1;
    @(negedge clk);
    for (int k = 0; k < CFG.filters; k++) send_address_read(RegFilterBase + 18'(8 * k + 4));
    repeat (8) @(negedge clk);
    s_axil_rready = 1'b0;
    back_to_back  = 1'b0;
    if (read_responses.size() != CFG.filters) $fatal(1, "back-to-back reads lost a response");
    foreach (read_responses[k]) begin
      if (read_responses[k] !== 32'hC0A8_0100 + k) begin
        $fatal(1, "back-to-back read %0d returned 0x%08h", k, read_responses[k]);
      end
    end
    write_ok(RegFrameHeader, 32'h0);
  endtask

  task automatic test_live_tables();
    int unsigned commits_before;
    $display("[%0t] INST_CAM staging and commit, INST_ACT staging", $time);
    write_ok(RegInstCamBase + 18'(16 * 9), 32'h1111_2222);
    write_ok(RegInstCamBase + 18'(16 * 200 + 4), 32'h3333_4444);
    commits_before = commits_seen;
    write_ok(RegInstCamBase + 18'(16 * 7 + 8), 32'h0000_0006);
    if (commits_seen != commits_before) $fatal(1, "CTRL without COMMIT committed");
    write_ok(RegInstCamBase + 18'(16 * 7 + 8), 32'h0000_0007);
    if (commits_seen != commits_before + 1 || last_commit.index != 7
        || last_commit.key != 64'h3333_4444_1111_2222 || !last_commit.key_valid
        || !last_commit.clear_state) begin
      $fatal(1, "commit to entry 7 wrong");
    end
    write_ok(RegInstCamBase + 18'(16 * 255 + 4), 32'hDEAD_BEEF);
    write_ok(RegInstCamBase + 18'(16 * 255 + 8), 32'h0000_0001);
    if (last_commit.index != 255 || last_commit.key != 64'hDEAD_BEEF_1111_2222
        || last_commit.key_valid || last_commit.clear_state) begin
      $fatal(1, "commit to entry 255 wrong");
    end
    read_expect(RegInstCamBase + 18'(16 * 7), 32'h1111_2222, Okay);
    read_expect(RegInstCamBase + 18'(16 * 7 + 4), 32'h3333_4444, Okay);
    read_expect(RegInstCamBase + 18'(16 * 7 + 8), 32'h2, Okay);
    read_expect(RegInstCamBase + 18'(16 * 255 + 4), 32'hDEAD_BEEF, Okay);
    read_expect(RegInstCamBase + 18'(16 * 255 + 8), 32'h0, Okay);

    write_ok(RegInstActBase + 18'(8 * 3), 32'hFFFF_FFFF);
    if (act_writes_seen != 0) $fatal(1, "BUY write reached the table");
    write_ok(RegInstActBase + 18'(8 * 3 + 4), 32'h0020_0001);
    if (act_writes_seen != 1 || last_act_write.index != 3 || last_act_write.buy != 22'h3F_FFFF
        || last_act_write.sell != 22'h20_0001) begin
      $fatal(1, "INST_ACT write wrong");
    end
    read_expect(RegInstActBase + 18'(8 * 3), 32'hFFFF_FFFF, Okay);
    read_expect(RegInstActBase + 18'(8 * 3 + 4), 32'hFFE0_0001, Okay);
    write_ok(RegInstActBase + 18'(8 * 255), 32'h0001_2345);
    write_ok(RegInstActBase + 18'(8 * 255 + 4), 32'h001F_FFFF);
    read_expect(RegInstActBase + 18'(8 * 255), 32'h0001_2345, Okay);
    read_expect(RegInstActBase + 18'(8 * 255 + 4), 32'h001F_FFFF, Okay);
  endtask

  // Write a shadow word and read it back with the read held behind the write, so that the read
  // starts as soon as the write's response returns
  task automatic write_then_read(input int unsigned word, input logic [31:0] value);
    logic [AxilAddrWidth-1:0] address;
    address = RegShadowBase + 18'(4 * word);
    fork
      post_write(address, value, 0, 0);
      post_read(address);
    join
    image[!model_active][word] = value & image_mask(word);
    take_write_response(0, Okay);
    take_read_response(0, image[!model_active][word], Okay);
  endtask

  task automatic test_write_then_read();
    int unsigned words[7];
    words = '{
        ImageTypeBase + ImageTypeStride + 3,
        ImageTypeBase + ImageTypeUpdateBase + 2,
        ImageFeatureBase + 5,
        ImageBiasAddr,
        ImagePoolBase + 9,
        ImageNodeBase + ImageNodeStride + 4,
        ImageLeafBase + ImageLeafStride * (CFG.trees - 1) + 63
    };
    $display("[%0t] shadow reads right behind shadow writes, one word of each unit", $time);
    foreach (words[i]) begin
      logic [31:0] old_value;
      old_value = image[!model_active][words[i]];
      write_then_read(words[i], old_value ^ 32'hFFFF_FFFF);
      write_then_read(words[i], old_value);
    end
  endtask

  // Write a leaf word and CTX_ARM back to back, so that the scan starts as soon as the write's
  // response has been taken
  task automatic test_write_then_arm();
    logic [31:0] status;
    logic [31:0] seen;
    int unsigned responses_before;
    int unsigned word;
    word = ImageLeafBase + 17;
    $display("[%0t] CTX_ARM right behind a shadow write", $time);
    image[!model_active][word] = ~image[!model_active][word] & image_mask(word);
    write_ok(RegCtxCrcExpect, image_crc(!model_active));
    responses_before = write_responses;
    back_to_back = 1'b1;
    s_axil_bready = 1'b1;
    post_write(RegShadowBase + 18'(4 * word), image[!model_active][word], 0, 0);
    post_write(RegCtxArm, 32'h1, 0, 0);
    while (write_responses != responses_before + 2) @(negedge clk);
    s_axil_bready = 1'b0;
    back_to_back  = 1'b0;
    wait_state(CTX_IDLE, status);
    model_active = !model_active;
    if (status !== status_word(CTX_IDLE, model_active, 1'b1, 1'b1, 1'b0, ARM_OK)) begin
      $fatal(1, "status 0x%08h after an ARM right behind a shadow write", status);
    end
    read_word(RegCtxCrcSeen, seen);
    if (seen !== image_crc(model_active)) begin
      $fatal(1, "CTX_CRC_SEEN 0x%08h, reference 0x%08h", seen, image_crc(model_active));
    end
  endtask

  initial begin
    logic [31:0] status;
    int unsigned run;
    int unsigned free;
    int unsigned type_base;
    int unsigned key;
    int unsigned trigger;

    // Lower rst_n after time 0, so that the power-on reset is a falling edge before the first
    // clock edge. A reset that starts low gives the flops no event until that edge.
    #1 rst_n = 1'b0;
    check_reference_crc();

    // Ports stay closed through reset
    $display("[%0t] reset", $time);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    test_reset_values();
    test_global_registers();
    test_live_tables();
    test_interrupts();
    test_axil_ordering();
    test_counters();

    // First model into copy 1 and a corrupted CRC
    $display("[%0t] load image A into copy 1", $time);
    generate_image();
    load_image();
    check_shadow(64);
    crc_first = image_crc(1'b1);
    $display("[%0t] image A CRC 0x%08h, ARM with a wrong CRC", $time, crc_first);
    arm(crc_first ^ 32'h0000_0100, ARM_BAD_CRC, 1'b0);
    if (context_state.model_valid) $fatal(1, "model valid after a failed ARM");
    read_expect(RegIrqStatus, 32'h2, Okay);
    if (irq !== 1'b1) $fatal(1, "ARM_FAILED did not raise irq");
    write_ok(RegIrqStatus, 32'h2);

    $display("[%0t] ARM image A on an idle line", $time);
    arm(crc_first, ARM_OK, 1'b1);
    if (!context_state.active || !context_state.model_valid) $fatal(1, "context after swap");
    if (swapped_cycle - flip_cycle > 6)
      $fatal(1, "idle line took %0d cycles to drain", swapped_cycle - flip_cycle);
    read_expect(RegIrqStatus, 32'h1, Okay);
    write_ok(RegIrqStatus, 32'h1);

    // Second model into copy 0, then each check failing alone
    $display("[%0t] load image B into copy 0", $time);
    generate_image();
    load_image();
    check_shadow(64);
    crc_second = image_crc(1'b0);

    run = find_run_start(4);
    break_word(ImagePoolBase + run, image[!model_active][ImagePoolBase+run] | 32'h0001_0000);
    expect_failure("run starts at rank 1", ARM_BAD_POOL);
    run = find_run_start(4);
    break_word(ImagePoolBase + run + 2, {
               image[!model_active][ImagePoolBase+run+2][31:16],
               16'(image[!model_active][ImagePoolBase+run+1][15:0] - 1)
               });
    expect_failure("thresholds decrease", ARM_BAD_POOL);
    run = find_run_start(4);
    break_word(ImagePoolBase + run + 1, image[!model_active][ImagePoolBase+run+1] & 32'h7FFF_FFFF);
    expect_failure("gap inside a run", ARM_BAD_POOL);
    run = find_run_start(3);
    break_word(ImagePoolBase + run, {image[!model_active][ImagePoolBase+run][31:16], 16'h0005});
    break_word(ImagePoolBase + run + 1, {image[!model_active][ImagePoolBase+run+1][31:16], 16'hFFFB
               });
    break_word(ImagePoolBase + run + 2, {image[!model_active][ImagePoolBase+run+2][31:16], 16'h7000
               });
    expect_failure("thresholds decrease across zero", ARM_BAD_POOL);
    run  = find_run_start(2);
    free = find_free_entry();
    break_word(ImagePoolBase + free, {image[!model_active][ImagePoolBase+run][31:21], 5'd0, 16'h7FFF
               });
    expect_failure("second run of one feature", ARM_BAD_POOL);
    run  = find_run_start(CFG.thresholds);
    free = run + CFG.thresholds;
    break_word(ImagePoolBase + free, {
               image[!model_active][ImagePoolBase+run][31:21], 5'(CFG.thresholds), 16'h7FFF});
    expect_failure("rank past the limit", ARM_BAD_POOL);
    run = find_run_start(3);
    break_word(ImagePoolBase + run + 2, image[!model_active][ImagePoolBase+run+2] | 32'h0001_0000);
    expect_failure("rank skips", ARM_BAD_POOL);
    run = find_run_start(3);
    break_word(ImagePoolBase + run + 2, image[!model_active][ImagePoolBase+run+2] & 32'hFFE0_FFFF);
    expect_failure("run restarts at rank 0", ARM_BAD_POOL);
    run = find_adjacent_runs();
    break_word(ImagePoolBase + run, image[!model_active][ImagePoolBase+run+1]);
    break_word(ImagePoolBase + run + 1, image[!model_active][ImagePoolBase+run]);
    expect_failure("two runs interleaved", ARM_BAD_POOL);

    type_base = ImageTypeBase + ImageTypeStride * 4;
    key       = 32'(image[!model_active][type_base][11:8]);
    trigger   = 32'(image[!model_active][type_base][15:12]);
    break_word(type_base + 1 + key, image[!model_active][type_base+1+key] & 32'h7FFF_FFFF);
    expect_failure("key descriptor disabled", ARM_BAD_TYPE);
    break_word(type_base + 1 + trigger, image[!model_active][type_base+1+trigger] & 32'h7FFF_FFFF);
    expect_failure("trigger descriptor disabled", ARM_BAD_TYPE);
    break_word(type_base + 1 + trigger, descriptor_word(1'b1, 13, 2));
    expect_failure("trigger ends at 14", ARM_BAD_TYPE);
    break_word(type_base + 1 + key, descriptor_word(1'b1, 30, 8));
    break_word(type_base + 1 + trigger, descriptor_word(1'b1, 20, 8));
    expect_failure("key ends after the trigger", ARM_BAD_TYPE);
    for (int d = 0; d < 16; d++) begin
      if (d != key && d != trigger) begin
        break_word(type_base + 1 + d, descriptor_word(1'b1, 0, 2));
        break;
      end
    end
    expect_failure("descriptor ends before TYPE_OFFSET", ARM_BAD_TYPE);
    break_word(ImageTypeBase + ImageTypeStride * 15, 32'h8000_0000);
    expect_failure("disabled type enabled with short descriptors", ARM_BAD_TYPE);

    // TYPE_OFFSET comes from the global register
    for (int d = 0; d < 16; d++) begin
      if (d != key && d != trigger) begin
        break_word(type_base + 1 + d, descriptor_word(1'b1, 1, 3));
        break;
      end
    end
    write_ok(RegTypeOffset, 32'h4);
    expect_failure("descriptor ends before a raised TYPE_OFFSET", ARM_BAD_TYPE);
    write_ok(RegTypeOffset, 32'h2);

    // Order of reporting
    run = find_run_start(4);
    break_word(ImagePoolBase + run, image[!model_active][ImagePoolBase+run] | 32'h0001_0000);
    break_word(type_base + 1 + key, image[!model_active][type_base+1+key] & 32'h7FFF_FFFF);
    $display("[%0t] ARM check: pool and type both broken", $time);
    arm(image_crc(!model_active), ARM_BAD_POOL, 1'b1);
    arm(image_crc(!model_active) ^ 32'h8000_0000, ARM_BAD_CRC, 1'b1);
    restore_words();
    check_shadow(32);
    if (image_crc(!model_active) !== crc_second) $fatal(1, "image B not restored");

    // Swap with messages in flight
    $display("[%0t] ARM image B with messages in flight", $time);
    accept_percent   = 40;
    retire_delay_min = 100;
    retire_delay_max = 300;
    settle_delay_min = 50;
    settle_delay_max = 400;
    repeat (400) @(negedge clk);
    write_ok(RegCtxCrcExpect, crc_second);
    write_ok(RegCtxArm, 32'h1);
    wait_state(CTX_DRAINING, status);
    if (!status[3] || status[2] == model_active) $fatal(1, "status 0x%08h while draining", status);
    write_expect(RegCtxArm, 32'h1, SlaveError);
    write_expect(RegCtxCrcExpect, 32'h0, SlaveError);
    write_expect(RegShadowBase + 18'(4 * 7), 32'h0, SlaveError);
    read_expect(RegShadowBase + 18'(4 * 7), 32'h0, SlaveError);
    read_expect(RegCtxCrcExpect, crc_second, Okay);
    repeat (100) @(negedge clk);
    accept_percent = 0;
    read_word(RegCtxStatus, status);
    if (status[1:0] != 2'(CTX_DRAINING)) $fatal(1, "SWAPPED while old messages were in flight");
    wait_state(CTX_IDLE, status);
    model_active = !model_active;
    if (status !== status_word(CTX_IDLE, model_active, 1'b1, 1'b1, 1'b0, ARM_OK)) begin
      $fatal(1, "status 0x%08h after draining", status);
    end
    read_expect(RegCtxSwapSeq, 32'(expected_swap_sequence), Okay);
    $display("[%0t] drained, CTX_SWAP_SEQ %0d", $time, expected_swap_sequence);
    check_shadow(32);

    // Rollback to image A under heavy traffic, several times
    for (int i = 0; i < 6; i++) begin
      accept_percent   = (i % 2 == 0) ? 100 : 60;
      retire_delay_min = 4;
      retire_delay_max = (i < 3) ? 20 : 60;
      settle_delay_min = 2;
      settle_delay_max = (i % 2 == 0) ? 10 : 80;
      $display("[%0t] rollback %0d under traffic", $time, i);
      arm(image_crc(!model_active), ARM_OK, 1'b1);
      check_shadow(8);
    end
    accept_percent = 0;
    repeat (100) @(negedge clk);

    // One acceptance with the old context exactly at the flip, on an otherwise idle line
    accept_at_flip   = 1'b1;
    retire_delay_min = 20;
    retire_delay_max = 30;
    settle_delay_min = 30;
    settle_delay_max = 40;
    for (int i = 0; i < 2; i++) begin
      int unsigned accepted_before;
      $display("[%0t] acceptance at the flip edge %0d", $time, i);
      accepted_before = messages_accepted;
      arm(image_crc(!model_active), ARM_OK, 1'b1);
      if (messages_accepted != accepted_before + 1) $fatal(1, "no acceptance at the flip");
      if (swapped_cycle < last_old_retire_cycle) $fatal(1, "SWAPPED before the last old retire");
    end
    accept_at_flip = 1'b0;

    // Reads and a scan that follow a write's response at the shortest AXI4-Lite timing
    test_write_then_read();
    test_write_then_arm();
    check_shadow(16);

    // A rejected write leaves the shadow alone and ARM with bit 0 clear does nothing
    write_ok(RegCtxArm, 32'h0);
    read_expect(RegCtxStatus, status_word(CTX_IDLE, model_active, 1'b1, 1'b1, 1'b0, ARM_OK), Okay);

    // Reset in the middle of a scan keeps both copies
    $display("[%0t] reset during a scan", $time);
    write_ok(RegCtxCrcExpect, image_crc(!model_active));
    write_ok(RegCtxArm, 32'h1);
    repeat (200) @(negedge clk);
    apply_reset(3);
    model_active = 1'b0;
    test_reset_values();
    if (swap_pulses == 0) $fatal(1, "no swap seen");
    check_shadow(32);
    $display("[%0t] ARM copy 1 after reset without loading it", $time);
    arm(image_crc(1'b1), ARM_OK, 1'b1);
    read_counter(CNT_SWAPS, counter);
    if (counter != 1) $fatal(1, "SWAPS %0d after reset and one swap", counter);

    // Reset in the middle of draining, then an access as soon as the port opens
    $display("[%0t] reset while draining", $time);
    accept_percent   = 50;
    retire_delay_min = 200;
    retire_delay_max = 300;
    settle_delay_min = 200;
    settle_delay_max = 300;
    repeat (300) @(negedge clk);
    write_ok(RegCtxCrcExpect, image_crc(!model_active));
    write_ok(RegCtxArm, 32'h1);
    wait_state(CTX_DRAINING, status);
    accept_percent = 0;
    apply_reset(2);
    model_active = 1'b0;
    read_expect(RegCtxStatus, 32'h0, Okay);
    test_reset_values();

    // Reset while a write response and a read response wait for their readies
    $display("[%0t] reset with held responses", $time);
    post_write(RegIrqEnable, 32'hF, 0, 0);
    post_read(RegIrqEnable);
    repeat (10) @(negedge clk);
    if (!s_axil_bvalid || !s_axil_rvalid) $fatal(1, "responses not held before the reset");
    apply_reset(2);
    if (s_axil_bvalid || s_axil_rvalid) $fatal(1, "a response survived the reset");
    read_expect(RegIrqEnable, 32'h0, Okay);
    write_ok(RegIrqEnable, 32'h0);

    $display(
        "[%0t] swaps %0d, failures %0d, messages %0d, longest drain after the last old message %0d cycles",
        $time, swap_pulses, arm_failed_pulses, messages_accepted, max_drain_latency);
    $display("[%0t] swaps whose last old retirement was an outcome %0d, a state update %0d", $time,
             swaps_after_outcome, swaps_after_settle);
    if (swaps_after_outcome == 0 || swaps_after_settle == 0) $fatal(1, "a retirement stream never ended a drain");
    if (shadow_reads_timed == 0) $fatal(1, "no shadow read was timed");
    $display(
        "[%0t] %0d shadow reads answered %0d cycles after their requests, closest readback %0d cycles after a shadow write",
        $time, shadow_reads_timed, ShadowReadCycles, closest_read_after_write);
    $display("PASS");
    $finish;
  end

endmodule
