# Post-synthesis timing at the slow corner

set platform $::env(FLOW_HOME)/platforms/asap7
set top kac_top
if {[info exists ::env(KAC_TOP)]} {
  set top $::env(KAC_TOP)
}
set results $::env(WORK_HOME)/results/asap7/$top/base
set macros $::env(KAC_MACROS)

# Read the slow-corner cells and the macros
foreach lib [lsort [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]] {
  read_liberty $lib
}
foreach macro $macros {
  read_liberty $platform/lib/NLDM/$macro.lib
}

read_verilog $results/1_2_yosys.v
link_design $top
read_sdc $::env(KAC_ROOT)/syn/constraint.sdc

# Leave recovery and removal to the placed design, because the reset net is
# not buffered until placement and its fanout delay means nothing here
set sta_recovery_removal_checks_enabled 0

puts "=== worst setup paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1
puts "=== summary"
report_wns -digits 1
report_tns -digits 1
report_check_types -max_delay -violators
