[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang kw_fv_assert.sv kw_fv_assume.sv kw_fv_cover.sv kw_fv_reset.sv
read_slang -f rtl/kw_top.f -D KW_BUILD=KW_CFG_FORMAL --top kw_top --ignore-assertions --unroll-limit 100000 kw_fv_pipeline.sv kw_fv_line_a.sv
hierarchy -top kw_top
proc
flatten
delete -port kw_top/o:*
cutpoint w:slot_extract w:key_request w:lane_select w:field_lanes w:score w:cam_commit w:cam_commit_copies w:payload_beat w:payload_end w:frame_status w:frame_config
opt_clean
prep -top kw_top

[files]
rtl ../../rtl
kw_fv_assert.sv
kw_fv_assume.sv
kw_fv_cover.sv
kw_fv_reset.sv
kw_fv_pipeline.sv
kw_fv_line_a.sv
