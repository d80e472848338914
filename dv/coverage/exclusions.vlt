// Kerry-ACL coverage exclusions
//
// Each coverage_off line names a file and its lines and gives the reason in a
// comment on the same line.

`verilator_config

// Constant functions, evaluated only during elaboration
coverage_off -file "rtl/kac_hash.sv" -lines 119-129 // crc_bytes computes the per-table CRC constants for localparam CrcFix
coverage_off -file "rtl/kac_hash.sv" -lines 134-146 // crc_fix_table fills localparam CrcFix
coverage_off -file "rtl/kac_crc32.sv" -lines 17-47 // msg_bit, crc_taps and crc_seed fill localparams Taps and Seed
