# Sequence window of kw_arbiter: each number inside a channel's window is judged new at most
# once. The prove task is a k-induction at depth 4 from reset, not a bounded proof, under the
# window input assumptions that arbiter.sby proves. The cover task reaches a window wrap.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang kw_fv_assert.sv kw_fv_assume.sv kw_fv_cover.sv kw_fv_reset.sv
read_slang -I rtl rtl/kw_pkg.sv rtl/kw_count_ones.sv rtl/kw_arbiter_window.sv --top kw_fv_arbiter_window --ignore-assertions --unroll-limit 100000 kw_fv_arbiter_window.sv
hierarchy -top kw_fv_arbiter_window
proc
flatten
opt_clean
prep -top kw_fv_arbiter_window

[files]
rtl ../../rtl
kw_fv_assert.sv
kw_fv_assume.sv
kw_fv_cover.sv
kw_fv_reset.sv
kw_fv_arbiter_window.sv
