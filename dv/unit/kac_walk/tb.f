+incdir+rtl
rtl/kac_pkg.sv
rtl/kac_ram_sp.sv
rtl/kac_clkgate.sv
rtl/kac_rf_1r1w.sv
syn/models/fakeregfile_32x46.v
rtl/kac_walk_pool.sv
rtl/kac_walk_sched.sv
rtl/kac_walk.sv
rtl/kac_match.sv
dv/unit/kac_walk/tb_kac_walk.sv
