// Kerry-ACL lint waivers
//
// Each lint_off line carries its reason in a comment on the same line. A
// slang waiver is a comment line of the form
// "// slang -Wno-<warning> <reason>", which the Makefile passes to slang.

`verilator_config

// Design
lint_off -rule SYNCASYNCNET -file "rtl/kac_top.sv" -match "*'rst_ni'*" // disable iff in the assertion macros samples the asynchronous reset, no logic does
lint_off -rule SYNCASYNCNET -file "rtl/kac_lpm_top.sv" -match "*'rst_ni'*" // disable iff in the assertion macros samples the asynchronous reset, no logic does
lint_off -rule SYNCASYNCNET -file "rtl/kac_flow_top.sv" -match "*'rst_ni'*" // disable iff in the assertion macros samples the asynchronous reset, the shared AXI4-Lite slave holds its ready outputs low in reset, and the host register clock gates run during reset so that gated registers reset on a clock edge
lint_off -rule LATCH -file "syn/models/ICGx1_ASAP7_75t_R.v" // the clock-gate cell model is a latch by design
lint_off -rule WIDTHCONCAT -file "rtl/kac_crc32.sv" // the tap table of the flow table's 38-byte message has 9,728 bits, built once at elaboration
lint_off -rule UNUSEDPARAM -file "rtl/kac_pkg.sv" -match "*FilterWordIdxW*" // the package names every field width of the filter word index, used or not
lint_off -rule UNUSEDSIGNAL -file "rtl/kac_pkg.sv" -match "*'ptr'[12]*" // a pointer is null by its word address alone, whatever its bank bit

// slang -Wno-useless-cast width casts are written for every parameter value and are no-ops at some sizes
// slang -Wno-case-redundant-default a unique case keeps its default so that an unknown state still has a defined next state

// Testbenches
lint_off -rule WIDTHEXPAND -file "dv/*" // testbench arithmetic mixes int counters and loop indices with narrow fields on purpose
lint_off -rule WIDTHTRUNC -file "dv/*" // testbench arithmetic mixes int counters and loop indices with narrow fields on purpose
