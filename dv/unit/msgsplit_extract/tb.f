+incdir+rtl
dv/unit/msgsplit_extract/waivers.vlt
rtl/kw_pkg.sv
rtl/kw_count_ones.sv
rtl/kw_decode.sv
rtl/kw_mux.sv
rtl/kw_ingress.sv
rtl/kw_msgsplit.sv
rtl/kw_extract_table.sv
rtl/kw_extract.sv
dv/unit/msgsplit_extract/tb_msgsplit_extract.sv
