+incdir+rtl
rtl/kac_pkg.sv
rtl/kac_clkgate.sv
rtl/kac_crc32.sv
rtl/kac_hash.sv
dv/unit/kac_hash/tb_kac_hash.sv
