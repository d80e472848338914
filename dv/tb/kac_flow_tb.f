-f rtl/kac_flow.f
+incdir+dv/tb
dv/tb/kac_crc_pkg.sv
dv/formal/kac_flow_mem_check.sv
dv/formal/kac_flow_match_check.sv
dv/formal/kac_flow_upd_check.sv
dv/tb/kac_flow_ref_pkg.sv
dv/tb/kac_axil_master.sv
dv/tb/kac_key_src.sv
dv/tb/kac_res_sink.sv
dv/tb/kac_flow_tb.sv
