// Kerry-ACL lint waivers
//
// Each lint_off line carries its reason in a comment on the same line. A
// slang waiver is a comment line of the form
// "// slang -Wno-<warning> <reason>", which the Makefile passes to slang.

`verilator_config

// Design
lint_off -rule SYNCASYNCNET -file "rtl/kac_top.sv" -match "*'rst_ni'*" // rst_ni is read on the clock only in code that synthesis leaves out: disable iff in the assertion macros, the reset_seen flop and idle check of kac_axil_slave, and the key ready check of kac_keyq. The logic reads it as a level, to hold the ready outputs of kac_axil_slave and kac_keyq low in reset and to enable the clock gates of kac_reg and of the read data of kac_axil_slave during reset. Those paths are timed from the input delay of rst_ni, which is deasserted synchronously to clk_i
lint_off -rule SYNCASYNCNET -file "rtl/kac_lpm_top.sv" -match "*'rst_ni'*" // rst_ni is read on the clock only in code that synthesis leaves out: disable iff in the assertion macros, the reset_seen flop and idle check of kac_axil_slave, and the key ready and result valid checks of kac_lpm_ctx. The logic reads it as a level, to hold the ready outputs of kac_axil_slave and the key ready and result valid outputs of kac_lpm_ctx low in reset and to enable the root register clock gates of kac_lpm_reg and the read data clock gate of kac_axil_slave during reset. Those paths are timed from the input delay of rst_ni, which is deasserted synchronously to clk_i
lint_off -rule LATCH -file "syn/models/ICGx1_ASAP7_75t_R.v" // the clock-gate cell model is a latch by design
lint_off -rule WIDTHCONCAT -file "rtl/kac_crc32.sv" // the tap table of the flow table's 38-byte message has 9,728 bits, built once at elaboration
lint_off -rule UNUSEDPARAM -file "rtl/kac_pkg.sv" -match "*FilterWordIdxW*" // the package names every field width of the filter word index, used or not
lint_off -rule UNUSEDSIGNAL -file "rtl/kac_pkg.sv" -match "*'ptr'[12]*" // a pointer is null by its word address alone, whatever its bank bit

// slang -Wno-useless-cast width casts are written for every parameter value and are no-ops at some sizes
// slang -Wno-case-redundant-default a unique case keeps its default so that an unknown state still has a defined next state

// Testbenches
lint_off -rule WIDTHEXPAND -file "dv/*" // testbench arithmetic mixes int counters and loop indices with narrow fields on purpose
lint_off -rule WIDTHTRUNC -file "dv/*" // testbench arithmetic mixes int counters and loop indices with narrow fields on purpose
