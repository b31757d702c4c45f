# Merged stream of kw_arbiter and the window inputs that it drives. The prove task is a
# k-induction at depth 6 from reset, not a bounded proof, so it covers runs of any length. The
# cut points free the verdicts of kw_arbiter_window, its checks of waiting copies and the lead,
# which also sets the play order between the lines; arbiter_window.sby proves the window behind
# them. The prove task runs on bitwuzla and the cover task on yices, the faster of the two for
# each. The cover task reaches the last beat of a played 32-beat frame at step 35.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang kw_fv_assert.sv kw_fv_assume.sv kw_fv_cover.sv kw_fv_reset.sv
read_slang -I rtl rtl/kw_pkg.sv rtl/kw_ram_1r1w.sv rtl/kw_count_ones.sv rtl/kw_arbiter_sequence.sv rtl/kw_arbiter_window.sv rtl/kw_arbiter_line.sv rtl/kw_arbiter.sv --top kw_fv_arbiter --ignore-assertions --unroll-limit 100000 kw_fv_arbiter.sv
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
