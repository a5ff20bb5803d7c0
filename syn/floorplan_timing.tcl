# Floorplan timing summary

set report_file $::env(REPORTS_DIR)/kl_floorplan_timing.rpt

source [file join [file dirname [info script]] timing_procs.tcl]

# Write one summary line per corner
set out [open $report_file w]
foreach corner {WC BC} {
  puts $out [format "worst_setup_slack %s %.1f" $corner [worst_slack -corner $corner -max]]
  puts $out [format "worst_hold_slack %s %.1f" $corner [worst_slack -corner $corner -min]]
  puts $out [format "setup_tns %s %.1f" $corner [total_negative_slack -corner $corner -max]]
}

# Write the worst slack of the bounded clock crossing in each direction
# A block with one clock has no such path and writes none.
foreach corner {WC BC} {
  foreach {launch capture} {tck core_clk core_clk tck} {
    set worst "none"
    if {[llength [get_clocks -quiet $launch]] && [llength [get_clocks -quiet $capture]]} {
      set worst [worst_path_slack -corner $corner -path_delay max -group_path_count 1 \
        -from [get_clocks $launch] -to [get_clocks $capture]]
    }
    puts $out [format "crossing_slack %s %s %s %s" $corner $launch $capture \
      [format_slack $worst]]
  }
}
close $out

# Append the worst paths
report_checks -corner WC -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} >> $report_file
report_checks -corner BC -path_delay min -group_path_count 1 >> $report_file

# Append the worst crossing path each way
if {[llength [get_clocks -quiet core_clk]] && [llength [get_clocks -quiet tck]]} {
  foreach {launch capture} {tck core_clk core_clk tck} {
    report_checks -corner WC -path_delay max -from [get_clocks $launch] \
      -to [get_clocks $capture] >> $report_file
  }
}
puts "Floorplan timing summary written to $report_file"
