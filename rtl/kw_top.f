+incdir+rtl
rtl/kw_pkg.sv
rtl/kw_reset_sync.sv
rtl/kw_ram_1r1w.sv
rtl/kw_count_ones.sv
rtl/kw_decode.sv
rtl/kw_mux.sv
rtl/kw_ingress.sv
rtl/kw_arbiter_sequence.sv
rtl/kw_arbiter_window.sv
rtl/kw_arbiter_line.sv
rtl/kw_arbiter.sv
rtl/kw_msgsplit.sv
rtl/kw_extract_table.sv
rtl/kw_extract.sv
rtl/kw_instcam.sv
rtl/kw_state_pending.sv
rtl/kw_state.sv
rtl/kw_feature_lane.sv
rtl/kw_feature.sv
rtl/kw_binner_group.sv
rtl/kw_binner.sv
rtl/kw_node_tree.sv
rtl/kw_node.sv
rtl/kw_tree.sv
rtl/kw_log_fifo.sv
rtl/kw_align.sv
rtl/kw_ctx_crc.sv
rtl/kw_ctx_check.sv
rtl/kw_ctx.sv
rtl/kw_axil_slave.sv
rtl/kw_csr.sv
rtl/kw_top.sv
