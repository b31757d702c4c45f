+incdir+rtl
+incdir+dv/tb
+incdir+dv/unit/arbiter
dv/unit/arbiter/tb.vlt
rtl/kw_pkg.sv
rtl/kw_fakeregfile_128x64_model.sv
rtl/kw_ram_1r1w.sv
rtl/kw_count_ones.sv
rtl/kw_arbiter_window.sv
rtl/kw_arbiter_sequence.sv
rtl/kw_arbiter_line.sv
rtl/kw_arbiter.sv
dv/unit/arbiter/tb_arbiter.sv
