+incdir+rtl
rtl/kw_pkg.sv
rtl/kw_reset_sync.sv
rtl/kw_axil_slave.sv
rtl/kw_csr.sv
rtl/kw_ctx_crc.sv
rtl/kw_ctx_check.sv
rtl/kw_ctx.sv
dv/unit/ctx/tb_ctx.sv
