+incdir+rtl
rtl/kac_pkg.sv
rtl/kac_flow_pkg.sv
rtl/kac_crc32.sv
rtl/kac_ram_sp.sv
rtl/kac_clkgate.sv
rtl/kac_axil_slave.sv
rtl/kac_flow_reg.sv
rtl/kac_flow_front.sv
rtl/kac_flow_ram.sv
rtl/kac_flow_mem.sv
rtl/kac_flow_match.sv
rtl/kac_flow_upd.sv
rtl/kac_flow_age.sv
rtl/kac_flow_top.sv
