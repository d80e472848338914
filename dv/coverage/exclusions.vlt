// Kerry-ACL coverage exclusions
//
// Each coverage_off line names a file and its lines and gives the reason in a
// comment on the same line. The reason names a signal, function or constant of
// the excluded lines, so that the report can tell when the lines have moved.

`verilator_config

// Constant functions, evaluated only during elaboration
coverage_off -file "rtl/kac_hash.sv" -lines 119-129 // crc_bytes computes the per-table CRC constants for localparam CrcFix
coverage_off -file "rtl/kac_hash.sv" -lines 134-146 // crc_fix_table fills localparam CrcFix
coverage_off -file "rtl/kac_crc32.sv" -lines 17-47 // msg_bit, crc_taps and crc_seed fill localparams Taps and Seed
coverage_off -file "rtl/kac_flow_reg.sv" -lines 183-199 // stage_mask fills localparam Mask of each staging word

// Branches that no input can take
coverage_off -file "rtl/kac_flow_reg.sv" -lines 238 // the decoder selects read-back only for its 12 words, so an index that is not ReadMetaIdx or ReadFlowIdx is always below FlowKeyWords

// Checking logic, whose failing branch is taken only when its assertion fails
coverage_off -file "rtl/kac_flow_mem.sv" -lines 162 // lookup_wait_q saturates at 7, past the 4 cycles that mem_lookup_wait allows
coverage_off -file "rtl/kac_flow_age.sv" -lines 393-395 // evict_lanes_ok clears only when evict_lane_alone fails
coverage_off -file "rtl/kac_flow_upd.sv" -lines 1341-1344 // copy_first clears only when upd_copy_first fails
coverage_off -file "rtl/kac_flow_upd.sv" -lines 1349-1351 // path_unique clears only when upd_path_unique fails
coverage_off -file "rtl/kac_flow_upd.sv" -lines 1372-1374 // path_scrubbed sets only when upd_path_not_scrubbed fails
coverage_off -file "rtl/kac_flow_upd.sv" -lines 1377-1382 // path_kept clears only when upd_path_kept fails
coverage_off -file "rtl/kac_flow_upd.sv" -lines 1396-1402 // step_ops_ok clears only when the age unit breaks upd_step_ops, checked as an assertion in simulation
