// Kerry-ACL coverage exclusions
//
// Each coverage_off line names a file and its lines and gives the reason in a
// comment on the same line.

`verilator_config
