+incdir+dv/tb
dv/formal/kw_props.sv
dv/formal/kw_props_arbiter.sv
dv/tb/kw_cover_pkg.sv
dv/tb/kw_tb_pkg.sv
dv/tb/kw_port_checks.sv
dv/tb/tb_top.sv
dv/tb/kw_dpi.c
