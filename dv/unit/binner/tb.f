+incdir+rtl
dv/unit/binner/lint.vlt
rtl/kw_pkg.sv
rtl/kw_decode.sv
rtl/kw_mux.sv
rtl/kw_feature_lane.sv
rtl/kw_feature.sv
rtl/kw_binner_group.sv
rtl/kw_binner.sv
dv/unit/binner/tb_binner.sv
