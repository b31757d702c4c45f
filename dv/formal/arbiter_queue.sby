# Merged stream of kw_arbiter, as in arbiter.sby, with line buffers of 128 beats, in which a
# second frame of a line can wait behind the first. The prove task is a k-induction at depth 6
# from reset, not a bounded proof. It runs on bitwuzla, which takes about half the time of
# yices on it, and the cover task on yices, which is the faster one there. The cover task reaches
# two frames waiting in one line at step 7, a frame place given again while an older frame of its
# line is still held at step 9, and the play of the second waiting frame after the first at step 13.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang kw_fv_assert.sv kw_fv_assume.sv kw_fv_cover.sv kw_fv_reset.sv
read_slang -I rtl -D KW_FV_QUEUE rtl/kw_pkg.sv rtl/kw_ram_1r1w.sv rtl/kw_count_ones.sv rtl/kw_arbiter_sequence.sv rtl/kw_arbiter_window.sv rtl/kw_arbiter_line.sv rtl/kw_arbiter.sv --top kw_fv_arbiter --ignore-assertions --unroll-limit 100000 kw_fv_arbiter.sv
hierarchy -top kw_fv_arbiter
proc
flatten
cutpoint w:u_arbiter.verdict_new w:u_arbiter.verdict_duplicate w:u_arbiter.verdict_stale w:u_arbiter.check_duplicate w:u_arbiter.check_stale w:u_arbiter.lead_q
opt_clean
prep -top kw_fv_arbiter

[files]
rtl ../../rtl
kw_fv_assert.sv
kw_fv_assume.sv
kw_fv_cover.sv
kw_fv_reset.sv
kw_fv_arbiter.sv
