[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang kw_fv_assert.sv kw_fv_assume.sv kw_fv_cover.sv kw_fv_reset.sv
read_slang -I rtl rtl/kw_pkg.sv rtl/kw_ram_1r1w.sv rtl/kw_count_ones.sv rtl/kw_arbiter_sequence.sv rtl/kw_arbiter_window.sv rtl/kw_arbiter_line.sv rtl/kw_arbiter.sv --top kw_fv_arbiter --ignore-assertions --unroll-limit 100000 kw_fv_arbiter.sv
hierarchy -top kw_fv_arbiter
proc
flatten
opt_clean
prep -top kw_fv_arbiter

[files]
rtl ../../rtl
kw_fv_assert.sv
kw_fv_assume.sv
kw_fv_cover.sv
kw_fv_reset.sv
kw_fv_arbiter.sv
