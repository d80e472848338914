// Kerry-ACL lint waivers of the flow table build
//
// These apply only to the lint of kac_flow_top, on top of lint_waivers.vlt.

`verilator_config

lint_off -rule UNUSEDPARAM -file "rtl/kac_pkg.sv" // the flow table takes the key format and the CRC constants from the classifier's package and leaves its other sizes unused
