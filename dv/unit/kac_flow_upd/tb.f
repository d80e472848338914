+incdir+rtl
rtl/kac_pkg.sv
rtl/kac_flow_pkg.sv
rtl/kac_crc32.sv
rtl/kac_clkgate.sv
rtl/kac_flow_upd.sv
dv/tb/kac_crc_pkg.sv
dv/formal/kac_flow_upd_check.sv
dv/unit/kac_flow_upd/tb_kac_flow_upd_pkg.sv
dv/unit/kac_flow_upd/tb_kac_flow_upd.sv
