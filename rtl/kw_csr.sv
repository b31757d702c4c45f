// Control and status registers

module kw_csr
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type gcfg_t = logic,
    parameter type regq_t = logic,
    parameter type regd_t = logic,
    parameter type commit_t = logic,
    parameter type commit_copies_t = logic,
    parameter type camq_t = logic,
    parameter type camd_t = logic,
    parameter type actw_t = logic,
    parameter type actq_t = logic,
    parameter type actd_t = logic,
    parameter type cnt_ingress_t = logic,
    parameter type cnt_split_t = logic,
    parameter type cnt_extract_t = logic,
    parameter type cnt_feature_t = logic,
    parameter type cnt_align_t = logic,
    parameter type cnt_ctx_t = logic,
    parameter type acfg_t = logic,
    parameter type arb_status_t = logic,
    parameter type cnt_arbiter_t = logic
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [AxilAddrWidth-1:0] s_axil_awaddr,
    // The protection bits are ignored by this slave.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [              2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [AxilDataWidth-1:0] s_axil_wdata,
    input  logic [              3:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [AxilAddrWidth-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [              2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [AxilDataWidth-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

    // Global configuration
    output gcfg_t gcfg_o,

    // Context registers and shadow window
    output regq_t ctx_reg_o,
    input  regd_t ctx_reg_i,

    // Live tables
    output commit_t        commit_o,
    output commit_copies_t cam_commit_o,
    output camq_t          cam_query_o,
    input  camd_t          cam_data_i,
    output actw_t          act_write_o,
    output actq_t          act_query_o,
    input  actd_t          act_data_i,

    // Line arbiter settings and status
    output acfg_t       acfg_o,
    input  arb_status_t arb_status_i,

    // Counter and interrupt events
    input cnt_ingress_t count_ingress_a_i,
    input cnt_ingress_t count_ingress_b_i,
    input cnt_split_t   count_split_i,
    input cnt_extract_t count_extract_i,
    input cnt_feature_t count_feature_i,
    input cnt_align_t   count_align_i,
    input cnt_ctx_t     count_ctx_i,
    input cnt_arbiter_t count_arbiter_i,

    output logic irq
);

  `include "kw_widths.svh"

  localparam int unsigned WordAddrWidth = AxilAddrWidth - 2;
  // A lost-number counter can step by a whole 32-bit count in one cycle
  localparam int unsigned IncrementWidth = 32;
  localparam int unsigned IrqWidth = IrqCount;

  // Word addresses of the decoded ranges
  localparam logic [WordAddrWidth-1:0] WordId = RegId[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordBuild0 = RegBuild0[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordBuild1 = RegBuild1[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordIrqStatus = RegIrqStatus[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordIrqEnable = RegIrqEnable[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordFrameHeader = RegFrameHeader[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordFrameLength = RegFrameLength[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordTypeOffset = RegTypeOffset[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordLineCtrl = RegLineCtrl[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordSequenceField = RegSequenceField[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordIdleLimit = RegIdleLimit[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordResync = RegResync[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordLineStatus = RegLineStatus[AxilAddrWidth-1:2];
  localparam logic [WordAddrWidth-1:0] WordLongestWait = RegLongestWait[AxilAddrWidth-1:2];
  localparam int unsigned NewestFirst = 32'(RegNewestBase);
  localparam int unsigned NewestEnd = 32'(RegNewestBase) + 4 * CFG.filters;
  localparam int unsigned FilterFirst = 32'(RegFilterBase);
  localparam int unsigned FilterEnd = 32'(RegFilterBase) + 8 * CFG.filters;
  localparam int unsigned CtxFirst = 32'(RegCtxStatus);
  localparam int unsigned CtxEnd = 32'(RegCtxStatus) + 'h100;
  localparam int unsigned CounterFirst = 32'(RegCounterBase);
  localparam int unsigned CounterEnd = 32'(RegCounterBase) + 8 * CNT_COUNT;
  localparam int unsigned CamFirst = 32'(RegInstCamBase);
  localparam int unsigned CamEnd = 32'(RegInstCamBase) + 16 * CFG.instruments;
  localparam int unsigned ActFirst = 32'(RegInstActBase);
  localparam int unsigned ActEnd = 32'(RegInstActBase) + 8 * CFG.instruments;
  localparam int unsigned ShadowFirst = 32'(RegShadowBase);
  localparam int unsigned ShadowEnd = 32'(RegShadowBase) + 4 * ImageWords;

  // Register fields
  localparam logic [1:0] CamFieldKeyLow = 2'd0;
  localparam logic [1:0] CamFieldKeyHigh = 2'd1;
  localparam logic [1:0] CamFieldControl = 2'd2;
  localparam int unsigned CamCommitBit = 0;
  localparam int unsigned CamValidBit = 1;
  localparam int unsigned CamClearBit = 2;
  localparam logic [AxilDataWidth-1:0] FrameLengthReset = 32'h0000_0300;
  localparam logic [3:0] TypeOffsetReset = 4'h2;
  localparam logic [Lines-1:0] LineEnableReset = 2'b01;
  localparam int unsigned LineStatusLead = 4;
  localparam int unsigned LineStatusSeeded = 16;

  // Cycles from an INST_CAM query to the answer of kw_instcam
  localparam int unsigned CamReadLatency = 3;

  // Wait states for forwarded accesses
  typedef enum logic [1:0] {
    WAIT_NONE,
    WAIT_CONTEXT,
    WAIT_CAM,
    WAIT_ACT
  } wait_e;

  regq_t                        request;
  regd_t                        response;

  wait_e                        wait_state;
  logic  [                 1:0] cam_field;
  logic                         act_sell;

  // Global registers
  logic  [        IrqWidth-1:0] irq_status;
  logic  [        IrqWidth-1:0] irq_enable;
  logic  [        IrqWidth-1:0] irq_event;
  logic  [        IrqWidth-1:0] irq_clear;
  logic  [        IrqWidth-1:0] irq_status_next;
  logic  [        IrqWidth-1:0] irq_enable_next;

  // Live-table staging
  logic  [        KeyWidth-1:0] staging_key;
  logic  [      ScoreWidth-1:0] staging_buy;

  // Counters
  logic  [  IncrementWidth-1:0] counter_increment    [CNT_COUNT];
  logic  [    CounterWidth-1:0] counter_value        [CNT_COUNT];
  logic  [   AxilDataWidth-1:0] counter_snapshot;

  // Address decode
  logic  [   AxilAddrWidth-1:0] address;
  logic  [   WordAddrWidth-1:0] word_address;
  logic                         hit_filter;
  logic                         hit_newest;
  logic                         hit_context;
  logic                         hit_counter;
  logic                         hit_cam;
  logic                         hit_act;
  logic  [FilterIndexWidth-1:0] filter_index;
  logic  [FilterIndexWidth-1:0] newest_index;
  logic                         filter_group;
  logic  [                 5:0] counter_index;
  logic                         counter_high;
  logic  [  InstIndexWidth-1:0] cam_index;
  logic  [                 1:0] cam_word;
  logic  [  InstIndexWidth-1:0] act_index;
  logic                         act_word_sell;

  logic                         request_read;
  logic                         request_write;
  logic                         local_read_hit;
  logic  [   AxilDataWidth-1:0] local_read_data;
  logic                         local_write_hit;
  logic                         write_irq_status;
  logic                         write_irq_enable;
  logic                         write_frame_header;
  logic                         write_frame_length;
  logic                         write_type_offset;
  logic                         write_filter;
  logic                         write_line_ctrl;
  logic                         write_sequence_field;
  logic                         write_idle_limit;
  logic                         write_resync;
  logic                         write_longest_wait;
  logic                         commit_request;

  kw_axil_slave #(
      .CFG   (CFG),
      .regq_t(regq_t),
      .regd_t(regd_t)
  ) u_axil_slave (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .request_o     (request),
      .response_i    (response)
  );

  // Decode the held address
  assign address = {request.address[AxilAddrWidth-1:2], 2'b00};
  assign word_address = request.address[AxilAddrWidth-1:2];

  assign hit_filter = (32'(address) >= FilterFirst) && (32'(address) < FilterEnd);
  assign hit_newest = (32'(address) >= NewestFirst) && (32'(address) < NewestEnd);
  assign hit_context = ((32'(address) >= CtxFirst) && (32'(address) < CtxEnd))
      || ((32'(address) >= ShadowFirst) && (32'(address) < ShadowEnd));
  assign hit_counter = (32'(address) >= CounterFirst) && (32'(address) < CounterEnd);
  assign hit_cam = (32'(address) >= CamFirst) && (32'(address) < CamEnd) && (address[3:2] != 2'd3);
  assign hit_act = (32'(address) >= ActFirst) && (32'(address) < ActEnd);

  // Every range base is aligned to the size of its range, so indices are plain address bits
  assign filter_index = address[3+:FilterIndexWidth];
  assign filter_group = address[2];
  assign newest_index = address[2+:FilterIndexWidth];
  assign counter_index = address[8:3];
  assign counter_high = address[2];
  assign cam_index = address[4+:InstIndexWidth];
  assign cam_word = address[3:2];
  assign act_index = address[3+:InstIndexWidth];
  assign act_word_sell = address[2];

  assign request_read = request.valid && !request.write && !hit_context;
  assign request_write = request.valid && request.write && !hit_context;

  // Local read data
  always_comb begin
    local_read_hit  = 1'b1;
    local_read_data = '0;
    if (hit_filter) begin
      if (filter_group) begin
        local_read_data = gcfg_o.filter[filter_index].group;
      end else begin
        local_read_data[31]   = gcfg_o.filter[filter_index].enable;
        local_read_data[17]   = gcfg_o.filter[filter_index].port_enable;
        local_read_data[16]   = gcfg_o.filter[filter_index].group_enable;
        local_read_data[15:0] = gcfg_o.filter[filter_index].port;
      end
    end else if (hit_newest) begin
      local_read_data = arb_status_i.newest[newest_index];
    end else if (hit_counter) begin
      local_read_data = counter_high ? counter_snapshot
          : counter_value[counter_index][AxilDataWidth-1:0];
    end else begin
      unique case (word_address)
        WordId:          local_read_data = KwIdValue;
        WordBuild0: begin
          local_read_data[7:0]   = 8'(CFG.trees);
          local_read_data[11:8]  = 4'(CFG.depth);
          local_read_data[23:16] = 8'(CFG.features);
          local_read_data[31:24] = 8'(CFG.latency);
        end
        WordBuild1: begin
          local_read_data[15:0]  = 16'(CFG.comparators);
          local_read_data[31:16] = 16'(CFG.instruments);
        end
        WordIrqStatus:   local_read_data[IrqWidth-1:0] = irq_status;
        WordIrqEnable:   local_read_data[IrqWidth-1:0] = irq_enable;
        WordFrameHeader: local_read_data[7:0] = gcfg_o.header_length;
        WordFrameLength: begin
          local_read_data[31:16] = gcfg_o.length_adjust;
          local_read_data[9]     = gcfg_o.length_big_endian;
          local_read_data[8]     = gcfg_o.length_wide;
          local_read_data[3:0]   = gcfg_o.length_offset;
        end
        WordTypeOffset:  local_read_data[3:0] = gcfg_o.type_offset;
        WordLineCtrl:    local_read_data[Lines-1:0] = acfg_o.enable;
        WordSequenceField: begin
          local_read_data[9]   = acfg_o.sequence_big_endian;
          local_read_data[8]   = acfg_o.sequence_wide;
          local_read_data[7:0] = acfg_o.sequence_offset;
        end
        WordIdleLimit:   local_read_data = acfg_o.idle_limit;
        WordResync:      ;
        WordLineStatus: begin
          local_read_data[LineStatusSeeded+:CFG.filters] = arb_status_i.seeded;
          local_read_data[LineStatusLead] = arb_status_i.lead;
          local_read_data[Lines-1:0] = arb_status_i.down;
        end
        WordLongestWait: local_read_data = arb_status_i.longest_wait;
        default:         local_read_hit = 1'b0;
      endcase
    end
  end

  // Local write decode
  assign write_irq_status = request_write && (word_address == WordIrqStatus);
  assign write_irq_enable = request_write && (word_address == WordIrqEnable);
  assign write_frame_header = request_write && (word_address == WordFrameHeader);
  assign write_frame_length = request_write && (word_address == WordFrameLength);
  assign write_type_offset = request_write && (word_address == WordTypeOffset);
  assign write_filter = request_write && hit_filter;
  assign write_line_ctrl = request_write && (word_address == WordLineCtrl);
  assign write_sequence_field = request_write && (word_address == WordSequenceField);
  assign write_idle_limit = request_write && (word_address == WordIdleLimit);
  assign write_resync = request_write && (word_address == WordResync);
  assign write_longest_wait = request_write && (word_address == WordLongestWait);
  assign commit_request = request_write && hit_cam && (cam_word == CamFieldControl)
      && request.data[CamCommitBit];
  assign local_write_hit = write_irq_status || write_irq_enable || write_frame_header
      || write_frame_length || write_type_offset || write_filter || write_line_ctrl
      || write_sequence_field || write_idle_limit || write_resync || write_longest_wait
      || (request_write && hit_cam)
      || (request_write && hit_act);

  // Execute requests and collect forwarded responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response    <= '0;
      wait_state  <= WAIT_NONE;
      cam_field   <= '0;
      act_sell    <= 1'b0;
      ctx_reg_o   <= '0;
      cam_query_o <= '0;
      act_query_o <= '0;
    end else begin
      response.valid    <= 1'b0;
      ctx_reg_o.valid   <= 1'b0;
      cam_query_o.valid <= 1'b0;
      act_query_o.valid <= 1'b0;

      if (request.valid && hit_context) begin
        ctx_reg_o.valid   <= 1'b1;
        ctx_reg_o.write   <= request.write;
        ctx_reg_o.address <= request.address;
        ctx_reg_o.data    <= request.data;
        wait_state        <= WAIT_CONTEXT;
      end else if (request_read && hit_cam) begin
        cam_query_o.valid <= 1'b1;
        cam_query_o.index <= cam_index;
        cam_field         <= cam_word;
        wait_state        <= WAIT_CAM;
      end else if (request_read && hit_act) begin
        act_query_o.valid <= 1'b1;
        act_query_o.index <= act_index;
        act_sell          <= act_word_sell;
        wait_state        <= WAIT_ACT;
      end else if (request_read) begin
        response.valid <= 1'b1;
        response.error <= !local_read_hit;
        response.data  <= local_read_hit ? local_read_data : '0;
      end else if (request_write) begin
        response.valid <= 1'b1;
        response.error <= !local_write_hit;
        response.data  <= '0;
      end

      unique case (wait_state)
        WAIT_CONTEXT: begin
          if (ctx_reg_i.valid) begin
            response.valid <= 1'b1;
            response.error <= ctx_reg_i.error;
            response.data  <= ctx_reg_i.data;
            wait_state     <= WAIT_NONE;
          end
        end
        WAIT_CAM: begin
          if (cam_data_i.valid) begin
            response.valid <= 1'b1;
            response.error <= 1'b0;
            unique case (cam_field)
              CamFieldKeyLow: response.data <= cam_data_i.key[AxilDataWidth-1:0];
              CamFieldKeyHigh: response.data <= cam_data_i.key[KeyWidth-1:AxilDataWidth];
              default: response.data <= 32'(cam_data_i.key_valid) << CamValidBit;
            endcase
            wait_state <= WAIT_NONE;
          end
        end
        WAIT_ACT: begin
          if (act_data_i.valid) begin
            response.valid <= 1'b1;
            response.error <= 1'b0;
            response.data <= act_sell ? AxilDataWidth'($signed(
                act_data_i.sell
            )) : AxilDataWidth'($signed(
                act_data_i.buy
            ));
            wait_state <= WAIT_NONE;
          end
        end
        default: ;
      endcase
    end
  end

  // Live-table writes
  logic                      act_write_valid_q;
  logic [InstIndexWidth-1:0] act_write_index_q;
  logic [    ScoreWidth-1:0] act_write_buy_q;
  logic [    ScoreWidth-1:0] act_write_sell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_key <= '0;
      staging_buy <= '0;
      commit_o          <= '0;
      act_write_valid_q <= 1'b0;
    end else begin
      commit_o.valid    <= 1'b0;
      act_write_valid_q <= 1'b0;

      if (request_write && hit_cam) begin
        unique case (cam_word)
          CamFieldKeyLow:  staging_key[AxilDataWidth-1:0] <= request.data;
          CamFieldKeyHigh: staging_key[KeyWidth-1:AxilDataWidth] <= request.data;
          default:         ;
        endcase
      end

      if (commit_request) begin
        commit_o.valid       <= 1'b1;
        commit_o.index       <= cam_index;
        commit_o.key         <= staging_key;
        commit_o.key_valid   <= request.data[CamValidBit];
        commit_o.clear_state <= request.data[CamClearBit];
      end

      if (request_write && hit_act) begin
        if (act_word_sell) begin
          act_write_valid_q <= 1'b1;
        end else begin
          staging_buy <= request.data[ScoreWidth-1:0];
        end
      end
    end
  end

  // Reset only the valid bit of the INST_ACT write. The RAMs keep their entries across a reset,
  // and a reset that cleared the index and data could let a tile capture them half cleared and
  // write another entry.
  always_ff @(posedge clk) begin
    if (request_write && hit_act && act_word_sell) begin
      act_write_index_q <= act_index;
      act_write_buy_q   <= staging_buy;
      act_write_sell_q  <= request.data[ScoreWidth-1:0];
    end
  end

  assign act_write_o.valid = act_write_valid_q;
  assign act_write_o.index = act_write_index_q;
  assign act_write_o.buy   = act_write_buy_q;
  assign act_write_o.sell  = act_write_sell_q;

  // Commit copies for the CAM entry groups, written with commit_o
  (* keep *)
  commit_copies_t cam_commit_q;

  for (genvar g = 0; g < InstrumentCopies; g++) begin : g_cam_commit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cam_commit_q[g] <= '0;
      end else begin
        cam_commit_q[g].valid <= 1'b0;
        if (commit_request) begin
          cam_commit_q[g].valid       <= 1'b1;
          cam_commit_q[g].index       <= cam_index;
          cam_commit_q[g].key         <= staging_key;
          cam_commit_q[g].key_valid   <= request.data[CamValidBit];
          cam_commit_q[g].clear_state <= request.data[CamClearBit];
        end
      end
    end
  end

  assign cam_commit_o = cam_commit_q;

  // Global configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcfg_o.header_length     <= '0;
      gcfg_o.length_adjust     <= FrameLengthReset[31:16];
      gcfg_o.length_big_endian <= FrameLengthReset[9];
      gcfg_o.length_wide       <= FrameLengthReset[8];
      gcfg_o.length_offset     <= FrameLengthReset[3:0];
      gcfg_o.type_offset       <= TypeOffsetReset;
    end else begin
      if (write_frame_header) begin
        gcfg_o.header_length <= request.data[7:0];
      end
      if (write_frame_length) begin
        gcfg_o.length_adjust     <= request.data[31:16];
        gcfg_o.length_big_endian <= request.data[9];
        gcfg_o.length_wide       <= request.data[8];
        gcfg_o.length_offset     <= request.data[3:0];
      end
      if (write_type_offset) begin
        gcfg_o.type_offset <= request.data[3:0];
      end
    end
  end

  // Line arbiter settings. kw_arbiter itself unseeds every channel when the second line of two
  // is enabled.
  logic [CFG.filters-1:0] resync_next;

  assign resync_next = write_resync ? request.data[CFG.filters-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acfg_o.enable              <= LineEnableReset;
      acfg_o.sequence_offset     <= '0;
      acfg_o.sequence_wide       <= 1'b0;
      acfg_o.sequence_big_endian <= 1'b0;
      acfg_o.idle_limit          <= '0;
      acfg_o.resync              <= '0;
      acfg_o.wait_clear          <= 1'b0;
    end else begin
      acfg_o.resync     <= resync_next;
      acfg_o.wait_clear <= write_longest_wait;
      if (write_line_ctrl) begin
        acfg_o.enable <= request.data[Lines-1:0];
      end
      if (write_sequence_field) begin
        acfg_o.sequence_big_endian <= request.data[9];
        acfg_o.sequence_wide       <= request.data[8];
        acfg_o.sequence_offset     <= request.data[7:0];
      end
      if (write_idle_limit) begin
        acfg_o.idle_limit <= request.data;
      end
    end
  end

  // Filter entries
  for (genvar k = 0; k < CFG.filters; k++) begin : g_filter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gcfg_o.filter[k] <= '0;
      end else if (write_filter && (filter_index == FilterIndexWidth'(k))) begin
        if (filter_group) begin
          gcfg_o.filter[k].group <= request.data;
        end else begin
          gcfg_o.filter[k].enable       <= request.data[31];
          gcfg_o.filter[k].port_enable  <= request.data[17];
          gcfg_o.filter[k].group_enable <= request.data[16];
          gcfg_o.filter[k].port         <= request.data[15:0];
        end
      end
    end
  end

  // Interrupt status, enable and output
  assign irq_event[IrqSwapped] = count_ctx_i.swapped;
  assign irq_event[IrqArmFailed] = count_ctx_i.arm_failed;
  assign irq_event[IrqRetract] = count_align_i.retract;
  assign irq_event[IrqLogDrop] = count_align_i.log_drop;
  assign irq_event[IrqLineDownA] = count_arbiter_i.down[0];
  assign irq_event[IrqLineDownB] = count_arbiter_i.down[1];
  assign irq_clear = write_irq_status ? request.data[IrqWidth-1:0] : '0;
  assign irq_status_next = (irq_status & ~irq_clear) | irq_event;
  assign irq_enable_next = write_irq_enable ? request.data[IrqWidth-1:0] : irq_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq        <= |(irq_status_next & irq_enable_next);
    end
  end

  // Keep the frame ends of each line that the arbiter took
  cnt_ingress_t ingress_a;
  cnt_ingress_t ingress_b;

  assign ingress_a = arb_status_i.ingress_taken[0] ? count_ingress_a_i : '0;
  assign ingress_b = arb_status_i.ingress_taken[1] ? count_ingress_b_i : '0;

  // Counter increments
  always_comb begin
    counter_increment = '{default: '0};
    counter_increment[CNT_RX_FRAMES]        = IncrementWidth'(ingress_a.frame) +
        IncrementWidth'(ingress_b.frame);
    counter_increment[CNT_RX_DISCARDED]     = IncrementWidth'(ingress_a.discarded) +
        IncrementWidth'(ingress_b.discarded);
    counter_increment[CNT_RX_FILTERED]      = IncrementWidth'(ingress_a.filtered) +
        IncrementWidth'(ingress_b.filtered);
    counter_increment[CNT_RX_TRUNCATED]     = IncrementWidth'(ingress_a.truncated) +
        IncrementWidth'(ingress_b.truncated);
    counter_increment[CNT_RX_FCS_ERRORS]    = IncrementWidth'(ingress_a.fcs_error) +
        IncrementWidth'(ingress_b.fcs_error);
    counter_increment[CNT_MSG_ACCEPTED] = IncrementWidth'(count_split_i.accepted);
    counter_increment[CNT_MSG_REJECTED] = IncrementWidth'(count_split_i.rejected);
    counter_increment[CNT_DEC_PASS] = IncrementWidth'(count_align_i.pass);
    counter_increment[CNT_DEC_BUY] = IncrementWidth'(count_align_i.buy);
    counter_increment[CNT_DEC_SELL] = IncrementWidth'(count_align_i.sell);
    counter_increment[CNT_FLAGGED_PASS] = IncrementWidth'(count_align_i.flagged);
    counter_increment[CNT_DROP_NO_MODEL] = IncrementWidth'(count_align_i.no_model);
    counter_increment[CNT_DROP_UNKNOWN] = IncrementWidth'(count_align_i.unknown_type);
    counter_increment[CNT_DROP_NO_KEY] = IncrementWidth'(count_align_i.no_key);
    counter_increment[CNT_DROP_CAM_MISS] = IncrementWidth'(count_align_i.cam_miss);
    counter_increment[CNT_DROP_FCS] = IncrementWidth'(count_align_i.fcs);
    counter_increment[CNT_RETRACTS] = IncrementWidth'(count_align_i.retract);
    counter_increment[CNT_SWAPS] = IncrementWidth'(count_ctx_i.swap);
    counter_increment[CNT_FIELD_OVERFLOW] = IncrementWidth'(count_extract_i.field_overflow);
    counter_increment[CNT_FEATURE_OVERFLOW] = IncrementWidth'(count_feature_i.feature_overflow);
    counter_increment[CNT_LOG_DROPS] = IncrementWidth'(count_align_i.log_drop);
    for (int line = 0; line < Lines; line++) begin
      counter_increment[CNT_LINE_ACCEPTED+LineCounters*line] =
          IncrementWidth'(count_arbiter_i.accepted[line]);
      counter_increment[CNT_LINE_DUPLICATE+LineCounters*line] =
          IncrementWidth'(count_arbiter_i.duplicate[line]);
      counter_increment[CNT_LINE_STALE+LineCounters*line] =
          IncrementWidth'(count_arbiter_i.stale[line]);
      counter_increment[CNT_LINE_OVERFLOW+LineCounters*line] =
          IncrementWidth'(count_arbiter_i.overflow[line]);
      counter_increment[CNT_LINE_CUT+LineCounters*line] =
          IncrementWidth'(count_arbiter_i.cut[line]);
      counter_increment[CNT_LINE_DELAYED+LineCounters*line] =
          IncrementWidth'(count_arbiter_i.delayed[line]);
    end
    for (int channel = 0; channel < CFG.filters; channel++) begin
      if (count_arbiter_i.lost && count_arbiter_i.lost_channel == FilterIndexWidth'(channel)) begin
        counter_increment[CNT_LOST+channel] = count_arbiter_i.lost_count;
      end
    end
  end

  for (genvar n = 0; n < CNT_COUNT; n++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_value[n] <= '0;
      end else if (counter_increment[n] != '0) begin
        counter_value[n] <= counter_value[n] + CounterWidth'(counter_increment[n]);
      end
    end
  end

  // Copy the high half on a low read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_snapshot <= '0;
    end else if (request_read && hit_counter && !counter_high) begin
      counter_snapshot <= counter_value[counter_index][CounterWidth-1:AxilDataWidth];
    end
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) request.valid |-> wait_state == WAIT_NONE)
  else $error("kw_csr: request while a forwarded access is open");

  assert property (@(posedge clk) disable iff (!rst_n)
                   ctx_reg_i.valid |-> wait_state == WAIT_CONTEXT)
  else $error("kw_csr: context response without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
                   wait_state == WAIT_CONTEXT && !ctx_reg_i.valid |=> wait_state == WAIT_CONTEXT)
  else $error("kw_csr: context access closed without a response");

  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("kw_csr: irq does not follow IRQ_STATUS and IRQ_ENABLE");

  assert property (@(posedge clk) disable iff (!rst_n) commit_o.valid |=> !commit_o.valid)
  else $error("kw_csr: commit longer than one cycle");

  a_cam_answer_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cam_query_o.valid |-> ##CamReadLatency cam_data_i.valid)
  else $error("kw_csr: INST_CAM answer not in %0d cycles", CamReadLatency);

  a_cam_answer_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) cam_data_i.valid |-> wait_state == WAIT_CAM)
  else $error("kw_csr: INST_CAM answer without a request");

  for (genvar g = 0; g < InstrumentCopies; g++) begin : g_commit_copies
    a_cam_commit_copies_agree :
    assert property (@(posedge clk) disable iff (!rst_n) cam_commit_o[g] == commit_o)
    else $error("kw_csr: CAM commit copy %0d differs from the commit", g);
  end

  // INST_ACT write port across a reset
  logic [InstIndexWidth+2*ScoreWidth-1:0] act_write_fields;
  logic [InstIndexWidth+2*ScoreWidth-1:0] act_write_fields_next;

  assign act_write_fields = {act_write_o.index, act_write_o.buy, act_write_o.sell};
  assign act_write_fields_next = (request_write && hit_act && act_word_sell)
      ? {act_index, staging_buy, request.data[ScoreWidth-1:0]} : act_write_fields;

  // Each edge in reset compares with what the edge before loaded. The last edge before the reset
  // can load a write, and so can the first edge of simulation, from flops that the reset has not
  // reached yet. Each sequence starts at a sampled edge, so no $past value from before the first
  // edge is used.
  a_act_write_kept_at_reset :
  assert property (@(posedge clk) rst_n ##1 !rst_n |-> act_write_fields == $past(
      act_write_fields_next
  ))
  else
    $error(
        "kw_csr: reset changed the INST_ACT write port to index %0d buy 0x%06h sell 0x%06h",
        act_write_o.index,
        act_write_o.buy,
        act_write_o.sell
    );

  a_act_write_kept_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> act_write_fields == $past(
      act_write_fields_next
  ))
  else $error("kw_csr: INST_ACT write index or data changed during reset");

endmodule
