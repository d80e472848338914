-f dv/tb/kac_flow_tb.f
dv/coverage/kac_flow_cover.sv
