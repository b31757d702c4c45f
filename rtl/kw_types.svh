// Interface structs
// Include inside a module after CFG is declared; units receive these as type parameters.

`include "kw_widths.svh"

// Global configuration
typedef struct packed {
  logic        enable;
  logic        port_enable;
  logic        group_enable;
  logic [15:0] port;
  logic [31:0] group;
} filter_t;

typedef struct packed {
  filter_t [CFG.filters-1:0] filter;
  logic [7:0]                header_length;
  logic [3:0]                length_offset;
  logic                      length_wide;
  logic                      length_big_endian;
  logic [15:0]               length_adjust;
  logic [3:0]                type_offset;
} gcfg_t;

// Frame status, kw_ingress to kw_align and kw_state
typedef struct packed {
  logic                              start;
  logic                              finish;
  logic [kw_pkg::TagWidth-1:0]       tag;
  logic [kw_pkg::TimestampWidth-1:0] timestamp;
  logic                              fcs_error;
} frame_t;

// Front-end internal structs
`include "kw_types_front.svh"

// Slot of one message, from kw_extract down to kw_align
typedef struct packed {
  logic                                    valid;
  logic                                    first;
  logic                                    last;
  logic                                    outcome;
  logic                                    trigger;
  logic [kw_pkg::SequenceWidth-1:0]        message_sequence;
  logic                                    context_id;
  logic                                    parity;
  logic [kw_pkg::TagWidth-1:0]             tag;
  logic                                    swap;
  logic                                    no_model;
  logic                                    unknown_type;
  logic [TypeIndexWidth-1:0]               type_index;
  logic                                    key_seen;
  logic                                    hit;
  logic [InstIndexWidth-1:0]               instrument;
  logic                                    stale;
  logic signed [kw_pkg::ScoreWidth-1:0]    buy_threshold;
  logic signed [kw_pkg::ScoreWidth-1:0]    sell_threshold;
} slot_t;

// Key, kw_extract to kw_instcam, gathered and zero-filled above its length
typedef struct packed {
  logic                        valid;
  logic [kw_pkg::KeyWidth-1:0] key;
} keyq_t;

// One key copy per group of CAM entries
typedef keyq_t [InstrumentCopies-1:0] keyq_copies_t;

// State RAM read, kw_instcam to kw_state (combinational)
typedef struct packed {
  logic                      valid;
  logic [InstIndexWidth-1:0] index;
} camrd_t;

// Field lanes
typedef struct packed {
  logic                      valid;
  logic [DescIndexWidth-1:0] desc;
  logic                      feeds;
  logic                      after_key;
} lsel_t;

typedef lsel_t [SlotFieldLanes-1:0] lsel_bus_t;

typedef struct packed {
  lsel_t                                select;
  logic signed [kw_pkg::FieldWidth-1:0] value;
} field_t;

typedef field_t [SlotFieldLanes-1:0] field_bus_t;

typedef logic [CFG.state_words-1:0][kw_pkg::StateWidth-1:0] words_t;

// Live tables, kw_csr to kw_instcam and kw_state
typedef struct packed {
  logic                          valid;
  logic [InstIndexWidth-1:0]     index;
  logic [kw_pkg::KeyWidth-1:0]   key;
  logic                          key_valid;
  logic                          clear_state;
} commit_t;

// One commit copy per group of CAM entries
typedef commit_t [InstrumentCopies-1:0] commit_copies_t;

typedef struct packed {
  logic                      valid;
  logic [InstIndexWidth-1:0] index;
} camq_t;

typedef struct packed {
  logic                        valid;
  logic [kw_pkg::KeyWidth-1:0] key;
  logic                        key_valid;
} camd_t;

typedef struct packed {
  logic                            valid;
  logic [InstIndexWidth-1:0]       index;
  logic [kw_pkg::ScoreWidth-1:0]   buy;
  logic [kw_pkg::ScoreWidth-1:0]   sell;
} actw_t;

typedef struct packed {
  logic                      valid;
  logic [InstIndexWidth-1:0] index;
} actq_t;

typedef struct packed {
  logic                          valid;
  logic [kw_pkg::ScoreWidth-1:0] buy;
  logic [kw_pkg::ScoreWidth-1:0] sell;
} actd_t;

// Feature lanes, kw_feature to kw_binner
typedef struct packed {
  logic                             present;
  logic [FeatureLaneIndexWidth-1:0] lane;
} fmap_entry_t;

typedef fmap_entry_t [CFG.features-1:0] fmap_t;

typedef struct packed {
  logic                                   valid;
  logic [FeatureIndexWidth-1:0]           feature;
  logic signed [kw_pkg::FeatureWidth-1:0] value;
} flane_t;

typedef flane_t [SlotFeatureLanes-1:0] flane_bus_t;

// One copy of the map, the lanes and their slot's context per comparator group
typedef fmap_t [ComparatorCopies-1:0] fmap_copies_t;
typedef flane_bus_t [ComparatorCopies-1:0] flane_copies_t;
typedef logic [ComparatorCopies-1:0] context_copies_t;

// Bins per feature, kw_binner to kw_node
typedef struct packed {
  logic                        present;
  logic [kw_pkg::BinWidth-1:0] bin;
} fbin_t;

typedef fbin_t [CFG.features-1:0] fbin_bus_t;

// One copy of the bins and of the slot fields that kw_node and kw_tree read, per tree, at E6
typedef fbin_bus_t [CFG.trees-1:0] fbin_copies_t;

typedef struct packed {
  logic valid;
  logic first;
  logic parity;
  logic context_id;
} tslot_t;

typedef tslot_t [CFG.trees-1:0] tslot_bus_t;

// Node directions of one bank, kw_node to kw_tree (combinational), 1 is right
typedef logic [CFG.trees-1:0][NodesPerTree-1:0] dirs_t;

// Score, kw_tree to kw_align (combinational from the E8 registers)
typedef struct packed {
  logic signed [kw_pkg::ScoreWidth-1:0] score;
  logic                                 buy;
  logic                                 sell;
} score_t;

// Shadow write, scan and readback
typedef struct packed {
  logic                                valid;
  logic                                copy;
  logic [kw_pkg::ImageAddrWidth-1:0]   address;
  logic [31:0]                         data;
} shw_t;

typedef struct packed {
  logic                                valid;
  logic                                copy;
  logic [kw_pkg::ImageAddrWidth-1:0]   address;
} rbq_t;

typedef logic [127:0] rbd_t;

// Context state, kw_ctx to kw_msgsplit
typedef struct packed {
  logic active;
  logic model_valid;
} ctxs_t;

// Acceptance, kw_msgsplit to kw_ctx
typedef struct packed {
  logic                             accept;
  logic                             context_id;
  logic                             swap;
  logic [kw_pkg::SequenceWidth-1:0] next_sequence;
} acc_t;

// Retirement, kw_align (outcome) and kw_state (state update) to kw_ctx
typedef struct packed {
  logic retire;
  logic context_id;
} ret_t;

// Register access, kw_csr to kw_ctx
typedef struct packed {
  logic                             valid;
  logic                             write;
  logic [kw_pkg::AxilAddrWidth-1:0] address;
  logic [31:0]                      data;
} regq_t;

typedef struct packed {
  logic        valid;
  logic        error;
  logic [31:0] data;
} regd_t;

// Counter and interrupt events
typedef struct packed {
  logic frame;
  logic discarded;
  logic filtered;
  logic truncated;
  logic fcs_error;
} cnt_ingress_t;

typedef struct packed {
  logic accepted;
  logic rejected;
} cnt_split_t;

typedef struct packed {
  logic [3:0] field_overflow;
} cnt_extract_t;

typedef struct packed {
  logic [4:0] feature_overflow;
} cnt_feature_t;

typedef struct packed {
  logic pass;
  logic buy;
  logic sell;
  logic flagged;
  logic no_model;
  logic unknown_type;
  logic no_key;
  logic cam_miss;
  logic fcs;
  logic retract;
  logic log_drop;
} cnt_align_t;

typedef struct packed {
  logic swap;
  logic swapped;
  logic arm_failed;
} cnt_ctx_t;

// Second line: arbiter settings, kw_csr to kw_arbiter
typedef struct packed {
  logic [kw_pkg::Lines-1:0] enable;
  logic [7:0]               sequence_offset;
  logic                     sequence_wide;
  logic                     sequence_big_endian;
  logic [31:0]              idle_limit;
  logic [CFG.filters-1:0]   resync;
  logic                     wait_clear;
} acfg_t;

// Arbiter status, kw_arbiter to kw_csr
typedef struct packed {
  logic [kw_pkg::Lines-1:0]          down;
  logic                              lead;
  logic [CFG.filters-1:0]            seeded;
  logic [CFG.filters-1:0][31:0]      newest;
  logic [31:0]                       longest_wait;
  logic [kw_pkg::Lines-1:0]          ingress_taken;
} arb_status_t;

// Arbiter counter events per line, and the numbers lost by the one verdict of a cycle. Every
// waiting frame of a line can be dropped in one cycle, so duplicates and stale copies are counts.
localparam int unsigned LineDropWidth = kw_pkg::kw_idx_w(CFG.line_buffer_frames + 1);

typedef struct packed {
  logic [kw_pkg::Lines-1:0]                    accepted;
  logic [kw_pkg::Lines-1:0][LineDropWidth-1:0] duplicate;
  logic [kw_pkg::Lines-1:0][LineDropWidth-1:0] stale;
  logic [kw_pkg::Lines-1:0]    overflow;
  logic [kw_pkg::Lines-1:0]    cut;
  logic [kw_pkg::Lines-1:0]    delayed;
  logic                        lost;
  logic [FilterIndexWidth-1:0] lost_channel;
  logic [31:0]                 lost_count;
  logic [kw_pkg::Lines-1:0]    down;
} cnt_arbiter_t;
