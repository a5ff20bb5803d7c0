# Floorplan timing summary

set report_file $::env(REPORTS_DIR)/kl_floorplan_timing.rpt

# Write one summary line per corner
set out [open $report_file w]
foreach corner {WC BC} {
  puts $out [format "worst_setup_slack %s %.1f" $corner [worst_slack -corner $corner -max]]
  puts $out [format "worst_hold_slack %s %.1f" $corner [worst_slack -corner $corner -min]]
  puts $out [format "setup_tns %s %.1f" $corner [total_negative_slack -corner $corner -max]]
}
close $out

# Append the worst paths
report_checks -corner WC -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} >> $report_file
report_checks -corner BC -path_delay min -group_path_count 1 >> $report_file
puts "Floorplan timing summary written to $report_file"
