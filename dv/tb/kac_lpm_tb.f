-f rtl/kac_lpm.f
+incdir+dv/tb
dv/tb/kac_lpm_ref_pkg.sv
dv/tb/kac_axil_master.sv
dv/tb/kac_lpm_key_src.sv
dv/tb/kac_res_sink.sv
dv/tb/kac_lpm_tb_cover.sv
dv/tb/kac_lpm_tb.sv
