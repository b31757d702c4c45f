// Kawau-GBDT package

package kw_pkg;

  // Each unit uses some of these constants
  /* verilator lint_off UNUSEDPARAM */

  // Build configuration
  typedef struct packed {
    int unsigned trees;
    int unsigned depth;
    int unsigned features;
    int unsigned comparators;
    int unsigned thresholds;
    int unsigned instruments;
    int unsigned state_words;
    int unsigned types;
    int unsigned descriptors;
    int unsigned field_lanes;
    int unsigned feature_lanes;
    int unsigned messages;
    int unsigned filters;
    int unsigned latency;
    int unsigned log_depth;
    // Comparators and CAM entries served by one register copy of a broadcast
    int unsigned comparator_group;
    int unsigned instrument_group;
    // Second line: marks behind each channel's newest number, and each line's buffer
    int unsigned sequence_window;
    int unsigned line_buffer_beats;
    int unsigned line_buffer_frames;
  } kw_cfg_t;

  // Shipped build
  localparam kw_cfg_t KW_CFG = '{
      trees: 32,
      depth: 6,
      features: 32,
      comparators: 1024,
      thresholds: 31,
      instruments: 256,
      state_words: 8,
      types: 16,
      descriptors: 16,
      field_lanes: 4,
      feature_lanes: 8,
      messages: 8,
      filters: 16,
      latency: 10,
      log_depth: 16,
      comparator_group: 32,
      instrument_group: 64,
      sequence_window: 64,
      line_buffer_beats: 256,
      line_buffer_frames: 4
  };

  // Layout build for make pnr
  localparam kw_cfg_t KW_CFG_PNR = '{
      trees: 8,
      depth: 6,
      features: 32,
      comparators: 256,
      thresholds: 31,
      instruments: 256,
      state_words: 8,
      types: 16,
      descriptors: 16,
      field_lanes: 4,
      feature_lanes: 8,
      messages: 8,
      filters: 16,
      latency: 10,
      log_depth: 16,
      comparator_group: 32,
      instrument_group: 64,
      sequence_window: 64,
      line_buffer_beats: 256,
      line_buffer_frames: 4
  };

  // Reduced layout build for make pnr of the units that pass 40,000 cells at KW_CFG_PNR
  // (kw_extract, kw_instcam, kw_feature, kw_binner, kw_node and kw_tree)
  localparam kw_cfg_t KW_CFG_PNR_REDUCED = '{
      trees: 1,
      depth: 6,
      features: 8,
      comparators: 32,
      thresholds: 31,
      instruments: 64,
      state_words: 8,
      types: 4,
      descriptors: 8,
      field_lanes: 4,
      feature_lanes: 2,
      messages: 8,
      filters: 16,
      latency: 10,
      log_depth: 16,
      comparator_group: 32,
      instrument_group: 64,
      sequence_window: 64,
      line_buffer_beats: 256,
      line_buffer_frames: 4
  };

  // Layout build of kw_state for make pnr: KW_CFG_PNR with two state words. Each state word has
  // its own head-pointer copy, 16-to-1 write-row mux, forwarding select and RAM columns, so two
  // words keep every path and per-word load of the unit while its 16-entry pending buffer of
  // eight words takes it past 40,000 cells at KW_CFG_PNR.
  localparam kw_cfg_t KW_CFG_PNR_STATE = '{
      trees: 8,
      depth: 6,
      features: 32,
      comparators: 256,
      thresholds: 31,
      instruments: 256,
      state_words: 2,
      types: 16,
      descriptors: 16,
      field_lanes: 4,
      feature_lanes: 8,
      messages: 8,
      filters: 16,
      latency: 10,
      log_depth: 16,
      comparator_group: 32,
      instrument_group: 64,
      sequence_window: 64,
      line_buffer_beats: 256,
      line_buffer_frames: 4
  };

  // Layout build of kw_arbiter for make pnr: KW_CFG_PNR with four filter entries. Each channel
  // window (newest number, marks, compares and mark updates) takes about 3,200 cells, so sixteen
  // take the unit past 40,000 cells, while four keep the window, buffer and play paths of a line.
  localparam kw_cfg_t KW_CFG_PNR_ARBITER = '{
      trees: 8,
      depth: 6,
      features: 32,
      comparators: 256,
      thresholds: 31,
      instruments: 256,
      state_words: 8,
      types: 16,
      descriptors: 16,
      field_lanes: 4,
      feature_lanes: 8,
      messages: 8,
      filters: 4,
      latency: 10,
      log_depth: 16,
      comparator_group: 32,
      instrument_group: 64,
      sequence_window: 64,
      line_buffer_beats: 256,
      line_buffer_frames: 4
  };

  // Reduced build for coverage and mutant runs
  localparam kw_cfg_t KW_CFG_SMALL = '{
      trees: 2,
      depth: 6,
      features: 32,
      comparators: 64,
      thresholds: 31,
      instruments: 256,
      state_words: 8,
      types: 16,
      descriptors: 16,
      field_lanes: 4,
      feature_lanes: 8,
      messages: 8,
      filters: 16,
      latency: 10,
      log_depth: 16,
      comparator_group: 32,
      instrument_group: 64,
      sequence_window: 64,
      line_buffer_beats: 256,
      line_buffer_frames: 4
  };

  // Proof build
  localparam kw_cfg_t KW_CFG_FORMAL = '{
      trees: 2,
      depth: 2,
      features: 4,
      comparators: 16,
      thresholds: 4,
      instruments: 4,
      state_words: 2,
      types: 2,
      descriptors: 4,
      field_lanes: 4,
      feature_lanes: 8,
      messages: 8,
      filters: 1,
      latency: 10,
      log_depth: 2,
      comparator_group: 16,
      instrument_group: 4,
      sequence_window: 8,
      line_buffer_beats: 32,
      line_buffer_frames: 2
  };

  // Fixed widths of the port protocol and record
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned DataWidth = 128;
  localparam int unsigned WindowBytes = 32;
  localparam int unsigned TimestampWidth = 64;
  localparam int unsigned KeyWidth = 64;
  localparam int unsigned FieldWidth = 65;
  localparam int unsigned StateWidth = 64;
  localparam int unsigned OffsetWidth = 32;
  localparam int unsigned FeatureWidth = 16;
  localparam int unsigned BinWidth = 5;
  localparam int unsigned RankWidth = 5;
  localparam int unsigned ShiftWidth = 4;
  localparam int unsigned LeafWidth = 16;
  localparam int unsigned ScoreWidth = 22;
  localparam int unsigned SequenceWidth = 29;
  localparam int unsigned TagWidth = 4;
  localparam int unsigned TypeCodeWidth = 8;
  localparam int unsigned DescOffsetWidth = 8;
  localparam int unsigned RecordWidth = 128;
  localparam int unsigned AxilAddrWidth = 18;
  localparam int unsigned AxilDataWidth = 32;
  localparam int unsigned CounterWidth = 64;

  // Cycles from a readback request of kw_ctx to the answer of a unit that reads through register
  // copies (kw_binner, kw_node and kw_tree). The other units see the request two cycles later.
  localparam int unsigned ReadbackLatency = 3;

  // Context image, in 32-bit words
  localparam int unsigned ImageAddrWidth = 13;
  localparam int unsigned ImageWords = 6144;
  localparam int unsigned ImageTypeBase = 'h0000;
  localparam int unsigned ImageTypeStride = 32;
  localparam int unsigned ImageTypeDescBase = 1;
  localparam int unsigned ImageTypeUpdateBase = 17;
  localparam int unsigned ImageFeatureBase = 'h0200;
  localparam int unsigned ImageBiasAddr = 'h0240;
  localparam int unsigned ImagePoolBase = 'h0400;
  localparam int unsigned ImageNodeBase = 'h0800;
  localparam int unsigned ImageNodeStride = 64;
  localparam int unsigned ImageLeafBase = 'h1000;
  localparam int unsigned ImageLeafStride = 64;

  // Width of an index over n items, at least one bit
  function automatic int unsigned kw_idx_w(int unsigned n);
    return (n <= 2) ? 1 : $clog2(n);
  endfunction

  // Node slots per tree
  function automatic int unsigned kw_nodes(int unsigned depth);
    return (1 << depth) - 1;
  endfunction

  // Record fields
  typedef enum logic [1:0] {
    ACTION_PASS = 2'd0,
    ACTION_BUY  = 2'd1,
    ACTION_SELL = 2'd2
  } kw_action_e;

  typedef enum logic [1:0] {
    KIND_DECISION = 2'd0,
    KIND_FLAGGED  = 2'd1,
    KIND_RETRACT  = 2'd2
  } kw_kind_e;

  typedef struct packed {
    logic [TimestampWidth-1:0] timestamp;
    logic [SequenceWidth-1:0]  message_sequence;
    logic [ScoreWidth-1:0]     score;
    logic [7:0]                instrument;
    kw_action_e                action;
    logic                      context_id;
    kw_kind_e                  kind;
  } kw_record_t;

  // State update operations
  typedef enum logic [2:0] {
    UPDATE_KEEP      = 3'd0,
    UPDATE_LOAD      = 3'd1,
    UPDATE_ADD       = 3'd2,
    UPDATE_SUBTRACT  = 3'd3,
    UPDATE_INCREMENT = 3'd4,
    UPDATE_CLEAR     = 3'd5
  } kw_update_e;

  // ARM failure codes
  typedef enum logic [3:0] {
    ARM_OK       = 4'd0,
    ARM_BAD_CRC  = 4'd1,
    ARM_BAD_POOL = 4'd2,
    ARM_BAD_TYPE = 4'd3
  } kw_arm_fail_e;

  // Context controller states
  typedef enum logic [1:0] {
    CTX_IDLE     = 2'd0,
    CTX_SCANNING = 2'd1,
    CTX_DRAINING = 2'd2
  } kw_ctx_state_e;

  // Global register offsets (bytes)
  localparam logic [17:0] RegId = 18'h00000;
  localparam logic [17:0] RegBuild0 = 18'h00004;
  localparam logic [17:0] RegBuild1 = 18'h00008;
  localparam logic [17:0] RegIrqStatus = 18'h00010;
  localparam logic [17:0] RegIrqEnable = 18'h00014;
  localparam logic [17:0] RegFrameHeader = 18'h00020;
  localparam logic [17:0] RegFrameLength = 18'h00024;
  localparam logic [17:0] RegTypeOffset = 18'h00028;
  localparam logic [17:0] RegLineCtrl = 18'h00030;
  localparam logic [17:0] RegSequenceField = 18'h00034;
  localparam logic [17:0] RegIdleLimit = 18'h00038;
  localparam logic [17:0] RegResync = 18'h0003C;
  localparam logic [17:0] RegLineStatus = 18'h00040;
  localparam logic [17:0] RegLongestWait = 18'h00044;
  localparam logic [17:0] RegNewestBase = 18'h00080;
  localparam logic [17:0] RegFilterBase = 18'h00100;
  localparam logic [17:0] RegCtxStatus = 18'h00200;
  localparam logic [17:0] RegCtxCrcExpect = 18'h00204;
  localparam logic [17:0] RegCtxArm = 18'h00208;
  localparam logic [17:0] RegCtxSwapSeq = 18'h0020C;
  localparam logic [17:0] RegCtxCrcSeen = 18'h00210;
  localparam logic [17:0] RegCounterBase = 18'h00400;
  localparam logic [17:0] RegInstCamBase = 18'h01000;
  localparam logic [17:0] RegInstActBase = 18'h03000;
  localparam logic [17:0] RegShadowBase = 18'h20000;
  localparam logic [31:0] KwIdValue = 32'h4B57_0001;

  // Counter indices
  typedef enum int unsigned {
    CNT_RX_FRAMES        = 0,
    CNT_RX_DISCARDED     = 1,
    CNT_RX_FILTERED      = 2,
    CNT_RX_TRUNCATED     = 3,
    CNT_RX_FCS_ERRORS    = 4,
    CNT_MSG_ACCEPTED     = 5,
    CNT_MSG_REJECTED     = 6,
    CNT_DEC_PASS         = 7,
    CNT_DEC_BUY          = 8,
    CNT_DEC_SELL         = 9,
    CNT_FLAGGED_PASS     = 10,
    CNT_DROP_NO_MODEL    = 11,
    CNT_DROP_UNKNOWN     = 12,
    CNT_DROP_NO_KEY      = 13,
    CNT_DROP_CAM_MISS    = 14,
    CNT_DROP_FCS         = 15,
    CNT_RETRACTS         = 16,
    CNT_SWAPS            = 17,
    CNT_FIELD_OVERFLOW   = 18,
    CNT_FEATURE_OVERFLOW = 19,
    CNT_LOG_DROPS        = 20,
    // Per line, line A at these indices and line B six above
    CNT_LINE_ACCEPTED    = 21,
    CNT_LINE_DUPLICATE   = 22,
    CNT_LINE_STALE       = 23,
    CNT_LINE_OVERFLOW    = 24,
    CNT_LINE_CUT         = 25,
    CNT_LINE_DELAYED     = 26,
    // Per channel, channel k at CNT_LOST + k
    CNT_LOST             = 33,
    CNT_COUNT            = 49
  } kw_counter_e;

  // Interrupt status bits
  localparam int unsigned IrqSwapped = 0;
  localparam int unsigned IrqArmFailed = 1;
  localparam int unsigned IrqRetract = 2;
  localparam int unsigned IrqLogDrop = 3;
  localparam int unsigned IrqLineDownA = 4;
  localparam int unsigned IrqLineDownB = 5;
  localparam int unsigned IrqCount = 6;

  // Counters of one line, and the offset of line B's
  localparam int unsigned LineCounters = 6;
  localparam int unsigned Lines = 2;

  /* verilator lint_on UNUSEDPARAM */

endpackage
