# Sign-off timing of the routed block

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Read the parasitics that the flow extracted from the routed layout
# Extracting again in this session crashes this OpenROAD, so the flow's own
# SPEF is used and its absence is an error.
set spef_file $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef_file]} {
  puts "Error: no routed parasitics in $spef_file"
  exit 1
}
read_spef $spef_file
set parasitics rcx

set out [open $::env(KL_PNR_REPORT) w]
puts $out "parasitics $parasitics"

# Name the clocks whose ports the block has
foreach {clock port} {core_clk clk_i tck tck_i} {
  if {[llength [get_ports -quiet $port]]} {
    puts $out "clock_port $clock"
  }
}

source [file join [file dirname [info script]] timing_procs.tcl]

set has_crossing [expr {[llength [get_clocks -quiet core_clk]] \
  && [llength [get_clocks -quiet tck]]}]

# Time the functional mode (test_en_i low) and the scan mode (test_en_i high)
set test_en_port [get_ports -quiet test_en_i]
foreach {mode test_en} {functional 0 scan 1} {
  if {[llength $test_en_port]} {
    set_case_analysis $test_en $test_en_port
  }

  # Write the worst slack per corner and clock
  foreach corner {WC BC} {
    foreach clock {core_clk tck} {
      foreach {kind delay} {setup max hold min} {
        set worst "none"
        if {[llength [get_clocks -quiet $clock]]} {
          set worst [worst_path_slack -corner $corner -path_delay $delay \
            -group_path_count 1 -to [get_clocks $clock]]
        }
        if {$worst == "none"} {
          puts $out [format "slack %s %s %s %s none" $mode $kind $corner $clock]
        } else {
          puts $out [format "slack %s %s %s %s %.1f" $mode $kind $corner $clock $worst]
        }
      }
    }
  }

  # Write the worst slack of the bounded clock crossing
  foreach corner {WC BC} {
    foreach {launch capture} {tck core_clk core_clk tck} {
      set worst "none"
      if {$has_crossing} {
        set worst [worst_path_slack -corner $corner -path_delay max -group_path_count 1 \
          -from [get_clocks $launch] -to [get_clocks $capture]]
      }
      puts $out [format "crossing_slack %s %s %s %s %s" $mode $corner $launch $capture \
        [format_slack $worst]]
    }
  }

  # Write the enable slack of every clock gate
  array unset gate_worst_slack
  set gate_pins [get_pins -quiet -hierarchical */ENA]
  foreach pin $gate_pins {
    foreach corner {WC BC} {
      foreach kind {max min} {
        set slack [worst_path_slack -corner $corner -path_delay $kind -to $pin]
        if {$slack == "none"} {
          continue
        }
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
    puts $out [format "gate_enable_slack %s %s %s %.1f" $mode $kind $corner \
      $gate_worst_slack($key)]
  }
}

# Return to the functional mode for the path reports
if {[llength $test_en_port]} {
  set_case_analysis 0 $test_en_port
}

# Time the core reset into the table macros
# The flops cleared by u_core_rst_sync change right after a clk_i edge when
# the reset asserts, and their clear-to-output arcs carry that change on to
# the enable, write enable and address of the seed, golden and mask macros.
# OpenSTA skips these arcs by default, so they are enabled for this check
# alone. Scan mode takes the reset from the pin and is not checked here.
set reset_clock_pins {}
foreach pin [all_registers -clock_pins] {
  if {[string match {u_core_rst_sync?*} [get_full_name $pin]]} {
    lappend reset_clock_pins $pin
  }
}
set reset_macros 0
set macro_pins {}
foreach pattern {u_prpg?u_seed_ram?* u_diag?u_golden_ram?* u_xmask?u_mask_ram?*} {
  foreach cell [get_cells -quiet -hierarchical $pattern] {
    if {![string match fakeram7_* [get_property $cell ref_name]]} {
      continue
    }
    incr reset_macros
    foreach pin [get_pins -of_objects $cell] {
      set port [get_property $pin lib_pin_name]
      if {$port == "ce_in" || $port == "we_in" || [string match {addr_in*} $port]} {
        lappend macro_pins $pin
      }
    }
  }
}
puts $out [format "reset_sync_flops %d" [llength $reset_clock_pins]]
puts $out [format "reset_macros %d" $reset_macros]
puts $out [format "reset_macro_pins %d" [llength $macro_pins]]

set clear_arcs [sta::preset_clr_arcs_enabled]
sta::set_preset_clr_arcs_enabled 1
foreach {kind corner delay} {setup WC max hold BC min} {
  set worst "none"
  if {[llength $reset_clock_pins] && [llength $macro_pins]} {
    set worst [worst_path_slack -corner $corner -path_delay $delay -group_path_count 1 \
      -from $reset_clock_pins -to $macro_pins]
  }
  puts $out [format "reset_macro_slack %s %s %s" $kind $corner [format_slack $worst]]
}
sta::set_preset_clr_arcs_enabled $clear_arcs

# Write the design size
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] == "CORE_WELLTAP"} {
    continue
  }
  incr cells
}
puts $out [format "instances %d" $cells]
puts $out [format "design_area %.1f" [expr {[rsz::design_area] * 1e12}]]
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

# Append the worst crossing path each way
if {$has_crossing} {
  foreach {launch capture} {tck core_clk core_clk tck} {
    report_checks -corner WC -path_delay max -from [get_clocks $launch] \
      -to [get_clocks $capture] >> $::env(KL_PNR_REPORT)
  }
}

# Append the worst core reset paths into the macros, with the clear arcs
if {[llength $reset_clock_pins] && [llength $macro_pins]} {
  sta::set_preset_clr_arcs_enabled 1
  report_checks -corner WC -path_delay max -from $reset_clock_pins -to $macro_pins \
    >> $::env(KL_PNR_REPORT)
  report_checks -corner BC -path_delay min -from $reset_clock_pins -to $macro_pins \
    >> $::env(KL_PNR_REPORT)
  sta::set_preset_clr_arcs_enabled $clear_arcs
}
puts "Sign-off timing written to $::env(KL_PNR_REPORT)"
