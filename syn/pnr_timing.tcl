# Sign-off timing of the routed block

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Extract the routed parasitics
# Write and read back the SPEF, as the flow's final report does, because
# timing straight from the extraction database crashes this OpenROAD
if {[env_var_exists_and_non_empty RCX_RULES]} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef_file $::env(RESULTS_DIR)/kl_signoff.spef
  write_spef $spef_file
  read_spef $spef_file
  set parasitics rcx
} else {
  estimate_parasitics -global_routing
  set parasitics global_routing
}

set out [open $::env(KL_PNR_REPORT) w]
puts $out "parasitics $parasitics"

# Write the worst slack per corner and clock
foreach corner {WC BC} {
  foreach clock {core_clk tck} {
    set setup_paths [find_timing_paths -corner $corner -path_delay max -group_path_count 1 \
      -to [get_clocks $clock]]
    set hold_paths [find_timing_paths -corner $corner -path_delay min -group_path_count 1 \
      -to [get_clocks $clock]]
    foreach {kind paths} [list setup $setup_paths hold $hold_paths] {
      if {[llength $paths] == 0} {
        puts $out [format "slack %s %s %s none" $kind $corner $clock]
      } else {
        puts $out [format "slack %s %s %s %.1f" $kind $corner $clock \
          [get_property [lindex $paths 0] slack]]
      }
    }
  }
}

# Write the enable slack of every clock gate
set gate_pins [get_pins -quiet -hierarchical */ENA]
set gate_worst ""
foreach pin $gate_pins {
  foreach corner {WC BC} {
    foreach kind {max min} {
      set paths [find_timing_paths -corner $corner -path_delay $kind -to $pin]
      if {[llength $paths] == 0} {
        continue
      }
      set slack [get_property [lindex $paths 0] slack]
      set key "$kind $corner"
      if {![info exists gate_worst_slack($key)] || $slack < $gate_worst_slack($key)} {
        set gate_worst_slack($key) $slack
      }
    }
  }
}
puts $out [format "clock_gates %d" [llength $gate_pins]]
foreach key [lsort [array names gate_worst_slack]] {
  lassign $key kind corner
  puts $out [format "gate_enable_slack %s %s %.1f" $kind $corner $gate_worst_slack($key)]
}

# Write the design size
set block [ord::get_db_block]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] == "CORE_WELLTAP"} {
    continue
  }
  incr cells
}
puts $out [format "instances %d" $cells]
puts $out [format "design_area %s" [sta::format_area [rsz::design_area] 0]]
puts $out [format "utilization %.1f" [expr {100.0 * [rsz::utilization]}]]

# Count signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] != "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $out [format "unrouted_nets %d" $unrouted]
close $out

# Append the worst paths for reading
report_checks -corner WC -path_delay max -group_path_count 3 -fields {fanout} >> $::env(KL_PNR_REPORT)
report_checks -corner BC -path_delay min -group_path_count 3 >> $::env(KL_PNR_REPORT)
puts "Sign-off timing written to $::env(KL_PNR_REPORT)"
