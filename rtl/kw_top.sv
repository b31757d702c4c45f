// Kawau-GBDT top level

`ifndef KW_BUILD
`define KW_BUILD KW_CFG
`endif

module kw_top
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = `KW_BUILD
) (
    input logic clk,
    input logic rst_n,

    // Frames from the MAC of line A
    input  logic                      s_axis_tvalid,
    output logic                      s_axis_tready,
    input  logic [     DataWidth-1:0] s_axis_tdata,
    input  logic [     BeatBytes-1:0] s_axis_tkeep,
    input  logic                      s_axis_tlast,
    input  logic [TimestampWidth-1:0] s_axis_tuser,

    // Frames from the MAC of line B
    input  logic                      s_axis_b_tvalid,
    output logic                      s_axis_b_tready,
    input  logic [     DataWidth-1:0] s_axis_b_tdata,
    input  logic [     BeatBytes-1:0] s_axis_b_tkeep,
    input  logic                      s_axis_b_tlast,
    input  logic [TimestampWidth-1:0] s_axis_b_tuser,

    // Decisions
    output logic                   m_dec_valid,
    output logic [RecordWidth-1:0] m_dec_data,

    // Record log
    output logic                   m_log_tvalid,
    input  logic                   m_log_tready,
    output logic [RecordWidth-1:0] m_log_tdata,
    output logic                   m_log_tlast,

    // Register interface
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [AxilAddrWidth-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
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
    input  logic [              2:0] s_axil_arprot,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [AxilDataWidth-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

    output logic irq
);

  `include "kw_types.svh"

  // Reset release
  logic reset_n;

  kw_reset_sync u_reset_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .rst_n_o(reset_n)
  );

  // Configuration and control nets
  gcfg_t           global_config;
  gcfg_t           frame_config_a;
  gcfg_t           frame_config_b;
  gcfg_t           frame_config;
  acfg_t           arbiter_config;
  arb_status_t     arbiter_status;
  ctxs_t           context_state;
  acc_t            accept;
  ret_t            retire;
  ret_t            state_retire;
  regq_t           context_request;
  regd_t           context_response;
  shw_t            shadow_write;
  rbq_t            readback_request;
  rbq_t            readback_late;
  rbd_t            readback_extract;
  rbd_t            readback_state;
  rbd_t            readback_feature;
  rbd_t            readback_binner;
  rbd_t            readback_node;
  rbd_t            readback_tree;
  commit_t         cam_commit;
  commit_copies_t  cam_commit_copies;
  camq_t           cam_query;
  camd_t           cam_data;
  actw_t           act_write;
  actq_t           act_query;
  actd_t           act_data;

  // Datapath nets, per line and merged
  beat_t           payload_beat_a;
  beat_end_t       payload_end_a;
  frame_t          frame_status_a;
  beat_t           payload_beat_b;
  beat_end_t       payload_end_b;
  frame_t          frame_status_b;
  beat_t           payload_beat;
  beat_end_t       payload_end;
  frame_t          frame_status;
  split_t          message_map;
  slot_t           slot_extract;
  slot_t           slot_instcam;
  slot_t           slot_state;
  slot_t           slot_feature;
  slot_t           slot_binner;
  slot_t           slot_tree;
  keyq_copies_t    key_request;
  lsel_bus_t       lane_select;
  field_bus_t      field_lanes;
  camrd_t          state_read;
  words_t          state_words;
  fmap_copies_t    feature_map;
  context_copies_t map_context;
  flane_copies_t   feature_lanes;
  context_copies_t lane_context;
  tslot_bus_t      tree_slot;
  fbin_copies_t    feature_bins;
  dirs_t           node_directions;
  score_t          score;

  // Counter events
  cnt_ingress_t    count_ingress_a;
  cnt_ingress_t    count_ingress_b;
  cnt_arbiter_t    count_arbiter;
  cnt_split_t      count_split;
  cnt_extract_t    count_extract;
  cnt_feature_t    count_feature;
  cnt_align_t      count_align;
  cnt_ctx_t        count_ctx;

  // One ingress per line, sharing the filter table
  kw_ingress #(
      .CFG          (CFG),
      .gcfg_t       (gcfg_t),
      .beat_t       (beat_t),
      .beat_end_t   (beat_end_t),
      .frame_t      (frame_t),
      .cnt_ingress_t(cnt_ingress_t)
  ) u_ingress_a (
      .clk          (clk),
      .rst_n        (reset_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .gcfg_i       (global_config),
      .gcfg_o       (frame_config_a),
      .beat_o       (payload_beat_a),
      .beat_end_o   (payload_end_a),
      .frame_o      (frame_status_a),
      .count_o      (count_ingress_a)
  );

  kw_ingress #(
      .CFG          (CFG),
      .gcfg_t       (gcfg_t),
      .beat_t       (beat_t),
      .beat_end_t   (beat_end_t),
      .frame_t      (frame_t),
      .cnt_ingress_t(cnt_ingress_t)
  ) u_ingress_b (
      .clk          (clk),
      .rst_n        (reset_n),
      .s_axis_tvalid(s_axis_b_tvalid),
      .s_axis_tready(s_axis_b_tready),
      .s_axis_tdata (s_axis_b_tdata),
      .s_axis_tkeep (s_axis_b_tkeep),
      .s_axis_tlast (s_axis_b_tlast),
      .s_axis_tuser (s_axis_b_tuser),
      .gcfg_i       (global_config),
      .gcfg_o       (frame_config_b),
      .beat_o       (payload_beat_b),
      .beat_end_o   (payload_end_b),
      .frame_o      (frame_status_b),
      .count_o      (count_ingress_b)
  );

  // Merge the lines into one stream
  kw_arbiter #(
      .CFG          (CFG),
      .gcfg_t       (gcfg_t),
      .beat_t       (beat_t),
      .beat_end_t   (beat_end_t),
      .frame_t      (frame_t),
      .acfg_t       (acfg_t),
      .arb_status_t (arb_status_t),
      .cnt_arbiter_t(cnt_arbiter_t)
  ) u_arbiter (
      .clk         (clk),
      .rst_n       (reset_n),
      .gcfg_a_i    (frame_config_a),
      .beat_a_i    (payload_beat_a),
      .beat_end_a_i(payload_end_a),
      .frame_a_i   (frame_status_a),
      .gcfg_b_i    (frame_config_b),
      .beat_b_i    (payload_beat_b),
      .beat_end_b_i(payload_end_b),
      .frame_b_i   (frame_status_b),
      .acfg_i      (arbiter_config),
      .gcfg_o      (frame_config),
      .beat_o      (payload_beat),
      .beat_end_o  (payload_end),
      .frame_o     (frame_status),
      .status_o    (arbiter_status),
      .count_o     (count_arbiter)
  );

  kw_msgsplit #(
      .CFG        (CFG),
      .gcfg_t     (gcfg_t),
      .beat_t     (beat_t),
      .beat_end_t (beat_end_t),
      .split_t    (split_t),
      .ctxs_t     (ctxs_t),
      .acc_t      (acc_t),
      .cnt_split_t(cnt_split_t)
  ) u_msgsplit (
      .clk       (clk),
      .rst_n     (reset_n),
      .gcfg_i    (frame_config),
      .beat_i    (payload_beat),
      .beat_end_i(payload_end),
      .ctx_i     (context_state),
      .split_o   (message_map),
      .accept_o  (accept),
      .count_o   (count_split)
  );

  kw_extract #(
      .CFG          (CFG),
      .gcfg_t       (gcfg_t),
      .split_t      (split_t),
      .ctxs_t       (ctxs_t),
      .slot_t       (slot_t),
      .keyq_t       (keyq_t),
      .keyq_copies_t(keyq_copies_t),
      .lsel_bus_t   (lsel_bus_t),
      .field_bus_t  (field_bus_t),
      .shw_t        (shw_t),
      .rbq_t        (rbq_t),
      .rbd_t        (rbd_t),
      .cnt_extract_t(cnt_extract_t)
  ) u_extract (
      .clk       (clk),
      .rst_n     (reset_n),
      .gcfg_i    (frame_config),
      .split_i   (message_map),
      .ctx_i     (context_state),
      .shadow_i  (shadow_write),
      .readback_i(readback_late),
      .readback_o(readback_extract),
      .slot_o    (slot_extract),
      .key_o     (key_request),
      .select_o  (lane_select),
      .field_o   (field_lanes),
      .count_o   (count_extract)
  );

  kw_instcam #(
      .CFG            (CFG),
      .slot_t         (slot_t),
      .keyq_t         (keyq_t),
      .keyq_copies_t  (keyq_copies_t),
      .camrd_t        (camrd_t),
      .commit_t       (commit_t),
      .commit_copies_t(commit_copies_t),
      .camq_t         (camq_t),
      .camd_t         (camd_t)
  ) u_instcam (
      .clk       (clk),
      .rst_n     (reset_n),
      .slot_i    (slot_extract),
      .key_i     (key_request),
      .commit_i  (cam_commit_copies),
      .query_i   (cam_query),
      .data_o    (cam_data),
      .ram_read_o(state_read),
      .slot_o    (slot_instcam)
  );

  kw_state #(
      .CFG        (CFG),
      .slot_t     (slot_t),
      .camrd_t    (camrd_t),
      .field_bus_t(field_bus_t),
      .words_t    (words_t),
      .commit_t   (commit_t),
      .actw_t     (actw_t),
      .actq_t     (actq_t),
      .actd_t     (actd_t),
      .shw_t      (shw_t),
      .rbq_t      (rbq_t),
      .rbd_t      (rbd_t),
      .frame_t    (frame_t),
      .ret_t      (ret_t)
  ) u_state (
      .clk        (clk),
      .rst_n      (reset_n),
      .slot_i     (slot_instcam),
      .ram_read_i (state_read),
      .field_i    (field_lanes),
      .frame_i    (frame_status),
      .commit_i   (cam_commit),
      .act_write_i(act_write),
      .act_query_i(act_query),
      .act_data_o (act_data),
      .shadow_i   (shadow_write),
      .readback_i (readback_late),
      .readback_o (readback_state),
      .slot_o     (slot_state),
      .words_o    (state_words),
      .retire_o   (state_retire)
  );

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
      .rst_n         (reset_n),
      .slot_early_i  (slot_extract),
      .select_i      (lane_select),
      .field_i       (field_lanes),
      .slot_i        (slot_state),
      .words_i       (state_words),
      .shadow_i      (shadow_write),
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
      .rst_n         (reset_n),
      .map_i         (feature_map),
      .map_context_i (map_context),
      .slot_i        (slot_feature),
      .lane_i        (feature_lanes),
      .lane_context_i(lane_context),
      .shadow_i      (shadow_write),
      .readback_i    (readback_request),
      .readback_o    (readback_binner),
      .slot_o        (slot_binner),
      .tree_slot_o   (tree_slot),
      .bin_o         (feature_bins)
  );

  kw_node #(
      .CFG          (CFG),
      .tslot_t      (tslot_t),
      .tslot_bus_t  (tslot_bus_t),
      .fbin_bus_t   (fbin_bus_t),
      .fbin_copies_t(fbin_copies_t),
      .dirs_t       (dirs_t),
      .shw_t        (shw_t),
      .rbq_t        (rbq_t),
      .rbd_t        (rbd_t)
  ) u_node (
      .clk       (clk),
      .rst_n     (reset_n),
      .slot_i    (tree_slot),
      .bin_i     (feature_bins),
      .shadow_i  (shadow_write),
      .readback_i(readback_request),
      .readback_o(readback_node),
      .dirs_o    (node_directions)
  );

  kw_tree #(
      .CFG        (CFG),
      .slot_t     (slot_t),
      .tslot_bus_t(tslot_bus_t),
      .dirs_t     (dirs_t),
      .score_t    (score_t),
      .shw_t      (shw_t),
      .rbq_t      (rbq_t),
      .rbd_t      (rbd_t)
  ) u_tree (
      .clk        (clk),
      .rst_n      (reset_n),
      .slot_i     (slot_binner),
      .tree_slot_i(tree_slot),
      .dirs_i     (node_directions),
      .shadow_i   (shadow_write),
      .readback_i (readback_request),
      .readback_o (readback_tree),
      .slot_o     (slot_tree),
      .score_o    (score)
  );

  kw_align #(
      .CFG        (CFG),
      .slot_t     (slot_t),
      .score_t    (score_t),
      .frame_t    (frame_t),
      .ret_t      (ret_t),
      .cnt_align_t(cnt_align_t)
  ) u_align (
      .clk         (clk),
      .rst_n       (reset_n),
      .slot_i      (slot_tree),
      .score_i     (score),
      .frame_i     (frame_status),
      .m_dec_valid (m_dec_valid),
      .m_dec_data  (m_dec_data),
      .m_log_tvalid(m_log_tvalid),
      .m_log_tready(m_log_tready),
      .m_log_tdata (m_log_tdata),
      .m_log_tlast (m_log_tlast),
      .retire_o    (retire),
      .count_o     (count_align)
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
      .readback_extract_i(readback_extract),
      .readback_state_i  (readback_state),
      .readback_feature_i(readback_feature),
      .readback_binner_i (readback_binner),
      .readback_node_i   (readback_node),
      .readback_tree_i   (readback_tree),
      .ctx_o             (context_state),
      .accept_i          (accept),
      .retire_i          (retire),
      .state_retire_i    (state_retire),
      .count_o           (count_ctx)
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
      .clk              (clk),
      .rst_n            (reset_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .gcfg_o           (global_config),
      .ctx_reg_o        (context_request),
      .ctx_reg_i        (context_response),
      .commit_o         (cam_commit),
      .cam_commit_o     (cam_commit_copies),
      .cam_query_o      (cam_query),
      .cam_data_i       (cam_data),
      .act_write_o      (act_write),
      .act_query_o      (act_query),
      .act_data_i       (act_data),
      .acfg_o           (arbiter_config),
      .arb_status_i     (arbiter_status),
      .count_ingress_a_i(count_ingress_a),
      .count_ingress_b_i(count_ingress_b),
      .count_split_i    (count_split),
      .count_extract_i  (count_extract),
      .count_feature_i  (count_feature),
      .count_align_i    (count_align),
      .count_ctx_i      (count_ctx),
      .count_arbiter_i  (count_arbiter),
      .irq              (irq)
  );

  // Assertions

  // Every port is closed while the internal reset is asserted. Each check starts at the second edge
  // of a reset, because a power-on reset only reaches the flops at the first edge.
  assert property (@(posedge clk) !reset_n ##1 !reset_n |-> !s_axis_tready)
  else $error("kw_top: s_axis_tready high in reset");

  assert property (@(posedge clk) !reset_n ##1 !reset_n |-> !s_axis_b_tready)
  else $error("kw_top: s_axis_b_tready high in reset");

  assert property (@(posedge clk) !reset_n ##1 !reset_n |-> !s_axil_awready)
  else $error("kw_top: s_axil_awready high in reset");

  assert property (@(posedge clk) !reset_n ##1 !reset_n |-> !s_axil_wready)
  else $error("kw_top: s_axil_wready high in reset");

  assert property (@(posedge clk) !reset_n ##1 !reset_n |-> !s_axil_arready)
  else $error("kw_top: s_axil_arready high in reset");

  assert property (@(posedge clk) !reset_n ##1 !reset_n |-> !s_axil_bvalid)
  else $error("kw_top: s_axil_bvalid high in reset");

  assert property (@(posedge clk) !reset_n ##1 !reset_n |-> !s_axil_rvalid)
  else $error("kw_top: s_axil_rvalid high in reset");

  assert property (@(posedge clk) !reset_n ##1 !reset_n |-> !m_dec_valid)
  else $error("kw_top: m_dec_valid high in reset");

  assert property (@(posedge clk) !reset_n ##1 !reset_n |-> !m_log_tvalid)
  else $error("kw_top: m_log_tvalid high in reset");

  assert property (@(posedge clk) !reset_n ##1 !reset_n |-> !irq)
  else $error("kw_top: irq high in reset");

  // The ready signals rise together, at the first edge after the internal reset is released
  assert property (@(posedge clk) !reset_n ##1 reset_n |-> !s_axis_tready && !s_axis_b_tready
                   && !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("kw_top: a port opened before the first edge out of reset");

  assert property (@(posedge clk) !reset_n ##1 reset_n ##1 reset_n
                   |-> s_axis_tready && s_axis_b_tready && s_axil_awready && s_axil_wready
                   && s_axil_arready)
  else $error("kw_top: a port still closed one edge after reset");

endmodule
