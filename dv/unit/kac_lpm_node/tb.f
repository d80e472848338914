+incdir+rtl
rtl/kac_lpm_pkg.sv
rtl/kac_lpm_node.sv
dv/unit/kac_lpm_node/tb_kac_lpm_node.sv
