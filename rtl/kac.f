+incdir+rtl
rtl/kac_pkg.sv
rtl/kac_ram_sp.sv
rtl/kac_clkgate.sv
rtl/kac_rf_1r1w.sv
rtl/kac_axil_slave.sv
rtl/kac_reg.sv
rtl/kac_keyq.sv
rtl/kac_crc32.sv
rtl/kac_hash.sv
rtl/kac_bloom.sv
rtl/kac_root.sv
rtl/kac_walk_sched.sv
rtl/kac_walk_pool.sv
rtl/kac_walk.sv
rtl/kac_match.sv
rtl/kac_rob.sv
rtl/kac_top.sv
