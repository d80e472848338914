+incdir+rtl
rtl/kac_pkg.sv
rtl/kac_ram_sp.sv
rtl/kac_clkgate.sv
rtl/kac_bloom.sv
dv/unit/kac_bloom/tb_kac_bloom.sv
