+incdir+rtl
rtl/kac_lpm_pkg.sv
rtl/kac_ram_sp.sv
rtl/kac_clkgate.sv
rtl/kac_axil_slave.sv
rtl/kac_lpm_reg.sv
rtl/kac_lpm_ctx.sv
rtl/kac_lpm_node.sv
rtl/kac_lpm_walk.sv
rtl/kac_lpm_top.sv
