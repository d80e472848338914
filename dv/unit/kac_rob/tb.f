+incdir+rtl
rtl/kac_pkg.sv
rtl/kac_clkgate.sv
rtl/kac_rf_1r1w.sv
rtl/kac_rob.sv
dv/unit/kac_rob/tb_kac_rob.sv
