+incdir+rtl
rtl/kw_pkg.sv
rtl/kw_feature.sv
rtl/kw_binner.sv
dv/unit/binner/tb_binner.sv
