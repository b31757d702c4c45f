// Context controller

module kw_ctx
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type gcfg_t = logic,
    parameter type regq_t = logic,
    parameter type regd_t = logic,
    parameter type shw_t = logic,
    parameter type rbq_t = logic,
    parameter type rbd_t = logic,
    parameter type ctxs_t = logic,
    parameter type acc_t = logic,
    parameter type ret_t = logic,
    parameter type cnt_ctx_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Only the type byte offset is used, by the type check.
    /* verilator lint_off UNUSEDSIGNAL */
    input gcfg_t gcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Register access from kw_csr
    input  regq_t reg_i,
    output regd_t reg_o,

    // Shadow writes and readback
    output shw_t shadow_o,
    output rbq_t readback_o,
    output rbq_t readback_late_o,
    input  rbd_t readback_extract_i,
    input  rbd_t readback_state_i,
    input  rbd_t readback_feature_i,
    input  rbd_t readback_binner_i,
    input  rbd_t readback_node_i,
    input  rbd_t readback_tree_i,

    // Context state and message accounting
    output ctxs_t    ctx_o,
    // The swap token is for the datapath. Only acceptances and the next sequence number are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  acc_t     accept_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ret_t     retire_i,
    input  ret_t     state_retire_i,
    output cnt_ctx_t count_o
);

  localparam int unsigned WordAddrWidth = AxilAddrWidth - 2;
  localparam int unsigned WordsPerBeat = 4;
  localparam int unsigned GroupWidth = ImageAddrWidth - 2;
  localparam int unsigned LastGroup = ImageWords / WordsPerBeat - 1;
  localparam int unsigned InflightWidth = 8;
  localparam logic [InflightWidth-1:0] InflightMax = '1;
  localparam int unsigned LateStages = ReadbackLatency - 1;
  localparam int unsigned ReadResponseCycles = ReadbackLatency + 2;

  // Edges after shadow_o by which every unit has stored a shadow write
  localparam int unsigned ShadowWriteEdges = 2;

  // Word addresses of the context registers
  localparam logic [WordAddrWidth-1:0] WordStatus = RegCtxStatus[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordCrcExpect = RegCtxCrcExpect[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordArm = RegCtxArm[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordSwapSeq = RegCtxSwapSeq[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordCrcSeen = RegCtxCrcSeen[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordShadowFirst = RegShadowBase[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordShadowEnd = WordShadowFirst + WordAddrWidth'(ImageWords);

  kw_ctx_state_e                             state;
  logic                                      active;
  logic                                      model_valid;
  logic                                      swapped;
  logic                                      failed;
  kw_arm_fail_e                              fail_code;
  logic          [               31:0]       crc_expect;
  logic          [               31:0]       crc_seen;
  logic          [  SequenceWidth-1:0]       swap_sequence;
  logic                                      swap_sequence_due;

  // Request decode
  logic          [  WordAddrWidth-1:0]       word_address;
  logic                                      hit_shadow;
  logic          [ ImageAddrWidth-1:0]       shadow_word;
  logic                                      idle;
  logic                                      arm_request;

  // Shadow reads
  logic          [  ReadbackLatency:0]       shadow_read_stage;
  logic          [                1:0]       shadow_read_lane;

  // Readback requests in flight, the oldest answered in this cycle
  logic                                      request_scan;
  rbq_t          [ReadbackLatency-1:0]       request_delay;
  logic          [ReadbackLatency-1:0]       scan_flight;

  // Scan pipeline
  logic                                      scan_start;
  logic                                      fetch_active;
  logic          [     GroupWidth-1:0]       fetch_group;
  logic                                      beat_valid;
  logic          [     GroupWidth-1:0]       beat_group;
  logic          [              127:0]       beat_data;
  logic                                      scan_done;
  logic          [                3:0]       scan_type_offset;
  logic          [               31:0]       crc_value;
  logic                                      pool_fail;
  logic                                      type_fail;
  logic                                      scan_pass;
  kw_arm_fail_e                              scan_code;

  // Messages in flight per context, until the outcome and until the state update
  logic          [  InflightWidth-1:0]       inflight          [2];
  logic          [  InflightWidth-1:0]       updating          [2];
  logic                                      old_context;
  logic                                      drained;

  rbd_t                                      readback_any;
  logic          [   WordsPerBeat-1:0][31:0] readback_words;

  assign readback_any = readback_extract_i | readback_state_i | readback_feature_i
      | readback_binner_i | readback_node_i | readback_tree_i;
  assign readback_words = readback_any;

  // Decode the request
  assign word_address = reg_i.address[AxilAddrWidth-1:2];
  assign hit_shadow = (word_address >= WordShadowFirst) && (word_address < WordShadowEnd);
  assign shadow_word = ImageAddrWidth'(word_address - WordShadowFirst);
  assign idle = (state == CTX_IDLE);
  assign arm_request = reg_i.valid && reg_i.write && (word_address == WordArm) && idle
      && reg_i.data[0];

  // Register access and shadow window
  logic                      shadow_valid_q;
  logic                      shadow_copy_q;
  logic [ImageAddrWidth-1:0] shadow_address_q;
  logic [              31:0] shadow_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_o             <= '0;
      shadow_valid_q    <= 1'b0;
      crc_expect        <= '0;
      shadow_read_stage <= '0;
      shadow_read_lane  <= '0;
    end else begin
      reg_o.valid       <= 1'b0;
      shadow_valid_q    <= 1'b0;
      shadow_read_stage <= {shadow_read_stage[ReadbackLatency-1:0], 1'b0};

      if (reg_i.valid && hit_shadow) begin
        if (!idle) begin
          reg_o.valid <= 1'b1;
          reg_o.error <= 1'b1;
          reg_o.data  <= '0;
        end else if (reg_i.write) begin
          shadow_valid_q   <= 1'b1;
          reg_o.valid      <= 1'b1;
          reg_o.error      <= 1'b0;
          reg_o.data       <= '0;
        end else begin
          shadow_read_stage[0] <= 1'b1;
          shadow_read_lane     <= shadow_word[1:0];
        end
      end else if (reg_i.valid && reg_i.write) begin
        reg_o.valid <= 1'b1;
        reg_o.data  <= '0;
        unique case (word_address)
          WordCrcExpect: begin
            reg_o.error <= !idle;
            if (idle) begin
              crc_expect <= reg_i.data;
            end
          end
          WordArm: reg_o.error <= !idle;
          default: reg_o.error <= 1'b1;
        endcase
      end else if (reg_i.valid) begin
        reg_o.valid <= 1'b1;
        reg_o.error <= 1'b0;
        reg_o.data  <= '0;
        unique case (word_address)
          WordStatus: begin
            reg_o.data[1:0]  <= state;
            reg_o.data[2]    <= active;
            reg_o.data[3]    <= model_valid;
            reg_o.data[4]    <= swapped;
            reg_o.data[5]    <= failed;
            reg_o.data[11:8] <= fail_code;
          end
          WordCrcExpect: reg_o.data <= crc_expect;
          WordArm: reg_o.data <= '0;
          WordSwapSeq: reg_o.data <= 32'(swap_sequence);
          WordCrcSeen: reg_o.data <= crc_seen;
          default: reg_o.error <= 1'b1;
        endcase
      end

      // Answer a shadow read from the readback buses
      if (shadow_read_stage[ReadbackLatency]) begin
        reg_o.valid <= 1'b1;
        reg_o.error <= 1'b0;
        reg_o.data  <= readback_words[shadow_read_lane];
      end
    end
  end

  // Reset only the valid bit of the shadow write. Both image copies are kept across a reset, and
  // a reset that cleared the copy, address and data could let a unit store a half cleared write
  // into another word.
  always_ff @(posedge clk) begin
    if (reg_i.valid && hit_shadow && idle && reg_i.write) begin
      shadow_copy_q    <= !active;
      shadow_address_q <= shadow_word;
      shadow_data_q    <= reg_i.data;
    end
  end

  assign shadow_o.valid   = shadow_valid_q;
  assign shadow_o.copy    = shadow_copy_q;
  assign shadow_o.address = shadow_address_q;
  assign shadow_o.data    = shadow_data_q;

  // Readback requests for the scan and for shadow reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_o   <= '0;
      request_scan <= 1'b0;
      fetch_active <= 1'b0;
      fetch_group  <= '0;
    end else begin
      readback_o.valid <= 1'b0;
      request_scan     <= 1'b0;
      if (scan_start) begin
        fetch_active <= 1'b1;
        fetch_group  <= '0;
      end else if (fetch_active) begin
        readback_o.valid   <= 1'b1;
        request_scan       <= 1'b1;
        readback_o.copy    <= !active;
        readback_o.address <= {fetch_group, 2'b00};
        fetch_group        <= fetch_group + 1'b1;
        if (fetch_group == GroupWidth'(LastGroup)) begin
          fetch_active <= 1'b0;
        end
      end else if (reg_i.valid && hit_shadow && !reg_i.write && idle) begin
        readback_o.valid   <= 1'b1;
        readback_o.copy    <= !active;
        readback_o.address <= {shadow_word[ImageAddrWidth-1:2], 2'b00};
      end
    end
  end

  // Delay each request to the cycle of its answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_delay <= '0;
      scan_flight   <= '0;
    end else begin
      request_delay[0] <= readback_o;
      for (int k = 1; k < ReadbackLatency; k++) begin
        request_delay[k] <= request_delay[k-1];
      end
      scan_flight <= {scan_flight[ReadbackLatency-2:0], request_scan};
    end
  end

  // The units that read without register copies get the request late, so that every answer
  // arrives in the same cycle.
  assign readback_late_o = request_delay[LateStages-1];

  // Collect scan beats one cycle after the readback answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_group <= '0;
      beat_data  <= '0;
      scan_done  <= 1'b0;
    end else begin
      beat_valid <= scan_flight[ReadbackLatency-1];
      beat_group <= request_delay[ReadbackLatency-1].address[ImageAddrWidth-1:2];
      if (scan_flight[ReadbackLatency-1]) begin
        beat_data <= readback_any;
      end
      scan_done <= beat_valid && (beat_group == GroupWidth'(LastGroup));
    end
  end

  kw_ctx_crc #(
      .CFG(CFG)
  ) u_crc (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_i     (scan_start),
      .beat_valid_i(beat_valid),
      .beat_data_i (beat_data),
      .crc_o       (crc_value)
  );

  kw_ctx_check #(
      .CFG(CFG)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (scan_start),
      .beat_valid_i (beat_valid),
      .beat_group_i (beat_group),
      .beat_data_i  (beat_data),
      .type_offset_i(scan_type_offset),
      .pool_fail_o  (pool_fail),
      .type_fail_o  (type_fail)
  );

  // Report the first failing check
  always_comb begin
    if (crc_value != crc_expect) begin
      scan_code = ARM_BAD_CRC;
    end else if (pool_fail) begin
      scan_code = ARM_BAD_POOL;
    end else if (type_fail) begin
      scan_code = ARM_BAD_TYPE;
    end else begin
      scan_code = ARM_OK;
    end
  end

  assign scan_pass = scan_done && (scan_code == ARM_OK);

  // Count messages in flight per context
  for (genvar c = 0; c < 2; c++) begin : g_inflight
    logic add;
    logic remove;
    logic settle;
    assign add = accept_i.accept && (accept_i.context_id == 1'(c));
    assign remove = retire_i.retire && (retire_i.context_id == 1'(c));
    assign settle = state_retire_i.retire && (state_retire_i.context_id == 1'(c));
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight[c] <= '0;
      end else if (add && !remove) begin
        inflight[c] <= inflight[c] + 1'b1;
      end else if (remove && !add) begin
        inflight[c] <= inflight[c] - 1'b1;
      end
    end

    // Count until the state update is written or discarded, which can come before the outcome
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        updating[c] <= '0;
      end else if (add && !settle) begin
        updating[c] <= updating[c] + 1'b1;
      end else if (settle && !add) begin
        updating[c] <= updating[c] - 1'b1;
      end
    end
  end

  // The acceptance report from kw_msgsplit is registered, so an acceptance that used the old
  // context can still arrive in the cycle after the flip. It holds off the zero test until it is
  // counted.
  assign old_context = !active;
  assign drained = (inflight[old_context] == '0) && (updating[old_context] == '0)
      && !(accept_i.accept && (accept_i.context_id == old_context));

  // Arm, scan, flip and drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= CTX_IDLE;
      active            <= 1'b0;
      model_valid       <= 1'b0;
      swapped           <= 1'b0;
      failed            <= 1'b0;
      fail_code         <= ARM_OK;
      crc_seen          <= '0;
      swap_sequence     <= '0;
      swap_sequence_due <= 1'b0;
      scan_start        <= 1'b0;
      scan_type_offset  <= '0;
      count_o           <= '0;
    end else begin
      scan_start         <= 1'b0;
      swap_sequence_due  <= 1'b0;
      count_o.swap       <= 1'b0;
      count_o.swapped    <= 1'b0;
      count_o.arm_failed <= 1'b0;

      // Take the sequence number one cycle after the flip, so that an acceptance with the old
      // context at the flip edge is already included.
      if (swap_sequence_due) begin
        swap_sequence <= accept_i.next_sequence;
      end

      unique case (state)
        CTX_IDLE: begin
          if (arm_request) begin
            state            <= CTX_SCANNING;
            swapped          <= 1'b0;
            failed           <= 1'b0;
            fail_code        <= ARM_OK;
            scan_start       <= 1'b1;
            scan_type_offset <= gcfg_i.type_offset;
          end
        end
        CTX_SCANNING: begin
          if (scan_done) begin
            crc_seen <= crc_value;
            if (scan_pass) begin
              state             <= CTX_DRAINING;
              active            <= !active;
              model_valid       <= 1'b1;
              swap_sequence_due <= 1'b1;
              count_o.swap      <= 1'b1;
            end else begin
              state              <= CTX_IDLE;
              failed             <= 1'b1;
              fail_code          <= scan_code;
              count_o.arm_failed <= 1'b1;
            end
          end
        end
        CTX_DRAINING: begin
          if (drained) begin
            state           <= CTX_IDLE;
            swapped         <= 1'b1;
            count_o.swapped <= 1'b1;
          end
        end
        default: state <= CTX_IDLE;
      endcase
    end
  end

  assign ctx_o.active = active;
  assign ctx_o.model_valid = model_valid;

  // Assertions
  logic request_open;
  logic readback_busy;

  // Find any readback request in flight
  always_comb begin
    readback_busy = readback_o.valid;
    for (int k = 0; k < ReadbackLatency; k++) begin
      readback_busy = readback_busy || request_delay[k].valid;
    end
  end

  // Track the open register request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_open <= 1'b0;
    end else if (reg_i.valid) begin
      request_open <= 1'b1;
    end else if (reg_o.valid) begin
      request_open <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) reg_i.valid |-> !request_open)
  else $error("kw_ctx: request before the previous response");

  assert property (@(posedge clk) disable iff (!rst_n) reg_o.valid |-> request_open)
  else $error("kw_ctx: response without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_i.valid |-> ##[1:ReadResponseCycles] reg_o.valid)
  else $error("kw_ctx: request without a response");

  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_i.valid && hit_shadow && !reg_i.write && idle |-> ##ReadResponseCycles
                   reg_o.valid && !reg_o.error)
  else $error("kw_ctx: shadow read not answered %0d cycles after its request", ReadResponseCycles);

  assert property (@(posedge clk) disable iff (!rst_n) readback_late_o == $past(
      readback_o, LateStages
  ))
  else $error("kw_ctx: late readback request is not the request of %0d cycles before", LateStages);

  // A read or a scan that follows a shadow write's response must see the write. The response
  // leaves with shadow_o and the next request comes at least one cycle later, so no readback
  // request is issued until the write has landed, and a write never overtakes a readback.
  assert property (@(posedge clk) disable iff (!rst_n)
                   shadow_o.valid |-> !readback_o.valid [* ShadowWriteEdges])
  else $error("kw_ctx: readback request within %0d cycles of a shadow write", ShadowWriteEdges);

  assert property (@(posedge clk) disable iff (!rst_n) shadow_o.valid |-> !readback_busy)
  else $error("kw_ctx: shadow write while a readback is in flight");

  for (genvar c = 0; c < 2; c++) begin : g_inflight_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     retire_i.retire && (retire_i.context_id == 1'(c)) |-> inflight[c] != '0)
    else $error("kw_ctx: context %0d retired more messages than it accepted", c);

    assert property (@(posedge clk) disable iff (!rst_n)
                     accept_i.accept && (accept_i.context_id == 1'(c)) |-> inflight[c] != InflightMax)
    else $error("kw_ctx: context %0d in-flight count overflow", c);

    assert property (@(posedge clk) disable iff (!rst_n)
                     state_retire_i.retire && (state_retire_i.context_id == 1'(c))
                     |-> updating[c] != '0)
    else $error("kw_ctx: context %0d settled more state updates than it accepted", c);

    assert property (@(posedge clk) disable iff (!rst_n)
                     accept_i.accept && (accept_i.context_id == 1'(c))
                     |-> updating[c] != InflightMax)
    else $error("kw_ctx: context %0d state update count overflow", c);
  end

  assert property (@(posedge clk) disable iff (!rst_n) active != $past(active) |-> $past(scan_pass))
  else $error("kw_ctx: active context flipped outside a successful scan");

  assert property (@(posedge clk) disable iff (!rst_n) shadow_o.valid |-> $past(state) == CTX_IDLE)
  else $error("kw_ctx: shadow write outside IDLE");

  assert property (@(posedge clk) disable iff (!rst_n) shadow_o.valid |-> shadow_o.copy != active)
  else $error("kw_ctx: shadow write to the active copy");

  assert property (@(posedge clk) disable iff (!rst_n)
                   readback_o.valid && state == CTX_SCANNING |-> readback_o.copy != active)
  else $error("kw_ctx: scan of the active copy");

  assert property (@(posedge clk) disable iff (!rst_n) scan_done |-> state == CTX_SCANNING)
  else $error("kw_ctx: scan finished outside SCANNING");

  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_active || request_scan || scan_flight != '0 || beat_valid
                   |-> state == CTX_SCANNING)
  else $error("kw_ctx: scan request or beat outside SCANNING");

  // Shadow write bus across a reset
  logic [ImageAddrWidth+32:0] shadow_fields;
  logic [ImageAddrWidth+32:0] shadow_fields_next;

  assign shadow_fields = {shadow_o.copy, shadow_o.address, shadow_o.data};
  assign shadow_fields_next = (reg_i.valid && hit_shadow && idle && reg_i.write)
      ? {!active, shadow_word, reg_i.data} : shadow_fields;

  // Each edge in reset compares with what the edge before loaded. The last edge before the reset
  // can load a write, and so can the first edge of simulation, from flops that the reset has not
  // reached yet. Each sequence starts at a sampled edge, so no $past value from before the first
  // edge is used.
  a_shadow_kept_at_reset :
  assert property (@(posedge clk) rst_n ##1 !rst_n |-> shadow_fields == $past(shadow_fields_next))
  else
    $error(
        "kw_ctx: reset changed the shadow write to copy %0d word %0d data 0x%08h",
        shadow_o.copy,
        shadow_o.address,
        shadow_o.data
    );

  a_shadow_kept_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> shadow_fields == $past(shadow_fields_next))
  else $error("kw_ctx: shadow write copy, address or data changed during reset");

endmodule
