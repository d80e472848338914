// Kerry-ACL lint waivers of the flow table build
//
// These apply only to the lint of kac_flow_top, on top of lint_waivers.vlt.

`verilator_config

lint_off -rule UNUSEDPARAM -file "rtl/kac_pkg.sv" // the flow table takes the key format and the CRC constants from the classifier's package and leaves its other sizes unused
lint_off -rule UNUSEDPARAM -file "rtl/kac_flow_pkg.sv" -match "*'FlowReg*" // the package names every register of the map for software and the testbench, and the decoder reads the counter and staging blocks from their first address
lint_off -rule UNUSEDSIGNAL -file "rtl/kac_flow_pkg.sv" -match "*'slot'*" // the slot helpers take a whole slot and read only the fields they test
lint_off -rule SYNCASYNCNET -file "rtl/kac_flow_top.sv" -match "*'rst_ni'*" // rst_ni is read on the clock only in code that synthesis leaves out: disable iff in the assertion macros, and the reset_seen flop and idle check of kac_axil_slave. The logic reads it as a level, to hold the ready outputs of kac_axil_slave low in reset and to enable the table, staging and read-back clock gates of kac_flow_reg and the read data clock gate of kac_axil_slave during reset. Those paths are timed from the input delay of rst_ni, which is deasserted synchronously to clk_i
