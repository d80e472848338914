// Kerry-ACL lint waivers of the flow table build
//
// These apply only to the lint of kac_flow_top, on top of lint_waivers.vlt.

`verilator_config

lint_off -rule UNUSEDPARAM -file "rtl/kac_pkg.sv" // the flow table takes the key format and the CRC constants from the classifier's package and leaves its other sizes unused
lint_off -rule UNUSEDPARAM -file "rtl/kac_flow_pkg.sv" -match "*'FlowReg*" // the package names every register of the map for software and the testbench, and the decoder reads the counter and staging blocks from their first address
lint_off -rule UNUSEDSIGNAL -file "rtl/kac_flow_pkg.sv" -match "*'slot'*" // the slot helpers take a whole slot and read only the fields they test
