# Routed timing per corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Use the extracted parasitics when the flow wrote them
set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  read_spef $spef
  puts "parasitics from $spef"
} else {
  estimate_parasitics -global_routing
  puts "parasitics estimated from global routing"
}

# Print worst and total slack in ps for each corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set figures {}
  foreach {check min_max} {setup max hold min} {
    set worst [sta::format_time [sta::worst_slack_scene $scene $min_max] 2]
    set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 2]
    lappend figures "${check}_worst $worst ${check}_total $total"
  }
  puts "corner $corner [join $figures { }]"
}

# Count signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
    if { $unrouted <= 10 } {
      puts "unrouted net [$net getName]"
    }
  }
}
puts "unrouted_nets $unrouted"
