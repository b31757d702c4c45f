+incdir+rtl
dv/unit/state/tb.vlt
rtl/kw_pkg.sv
rtl/kw_decode.sv
rtl/kw_mux.sv
rtl/kw_fakeregfile_128x64_model.sv
rtl/kw_ram_1r1w.sv
rtl/kw_instcam.sv
rtl/kw_state_pending.sv
rtl/kw_state.sv
dv/unit/state/tb_state.sv
