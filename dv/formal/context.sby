[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang kw_fv_assert.sv kw_fv_assume.sv kw_fv_cover.sv kw_fv_reset.sv
read_slang -f rtl/kw_top.f -D KW_BUILD=KW_CFG_FORMAL --top kw_top --ignore-assertions --unroll-limit 100000 kw_fv_context.sv kw_fv_line_a.sv
hierarchy -top kw_top
proc
flatten
delete -port kw_top/o:*
cutpoint w:accept w:retire w:state_retire w:context_request w:global_config w:readback_extract w:readback_state w:readback_feature w:readback_binner w:readback_node w:readback_tree w:payload_beat w:payload_end w:frame_status w:frame_config
opt_clean
prep -top kw_top

[files]
rtl ../../rtl
kw_fv_assert.sv
kw_fv_assume.sv
kw_fv_cover.sv
kw_fv_reset.sv
kw_fv_context.sv
kw_fv_line_a.sv
