-f rtl/kac.f
+incdir+dv/tb
dv/tb/kac_crc_pkg.sv
dv/tb/kac_ref_pkg.sv
dv/tb/kac_axil_master.sv
dv/tb/kac_axi_bfm.sv
dv/tb/kac_key_src.sv
dv/tb/kac_res_sink.sv
dv/tb/kac_filter_mon.sv
dv/tb/kac_tb_cover.sv
dv/tb/kac_tb.sv
