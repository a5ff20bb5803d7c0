# Konya-LBIST timing constraints

# Clocks
set core_period 2353
set tck_period 20000

set has_core [llength [get_ports -quiet clk_i]]
if {$has_core} {
  create_clock -name core_clk -period $core_period [get_ports clk_i]
}

# Each reset is listed with its own domain, so it gets port delays as well.
set tap_input_names {trst_ni tdi_i tap_capture_dr_i tap_shift_dr_i tap_update_dr_i
  tap_sel_access_i tap_sel_seed_i}
set tap_output_names {tdo_o}
set clock_names {clk_i tck_i}

# Sort the ports by domain
proc port_base_name {port} {
  regsub {\[.*$} [get_name $port] {} base
  return $base
}

# A block without a core clock (the streaming-scan network) has every port
# in the TCK domain.
set core_inputs {}
set tap_inputs {}
foreach port [all_inputs] {
  set base [port_base_name $port]
  if {[lsearch -exact $clock_names $base] >= 0} {
    continue
  } elseif {!$has_core || [lsearch -exact $tap_input_names $base] >= 0} {
    lappend tap_inputs $port
  } elseif {[lsearch -exact $clock_names $base] < 0} {
    lappend core_inputs $port
  }
}

set core_outputs {}
set tap_outputs {}
foreach port [all_outputs] {
  if {!$has_core || [lsearch -exact $tap_output_names [port_base_name $port]] >= 0} {
    lappend tap_outputs $port
  } else {
    lappend core_outputs $port
  }
}

set has_tck [llength [get_ports -quiet tck_i]]

if {$has_tck} {
  create_clock -name tck -period $tck_period [get_ports tck_i]
}

# Clock crossing
# core_clk and tck are unrelated. kl_regs crosses between them with
# four-phase handshakes whose request and acknowledge levels enter kl_sync
# synchronizers. The sending side holds the bundled data stable from the
# edge that raises its level until the answer has come back:
#   tck to core_clk: the command and seed of kl_tdr (cmd_q, seed_q) and the
#     drop flag sent with the status copy acknowledge (mirror_drop_q)
#   core_clk to tck: the answers of kl_cmd_cdc (cmd_*_q, seed_*_q) and the
#     status copy (mirror_q)
# Every path between the clocks is bounded to one core period (2353 ps) from
# the launching clock pin to the capturing pin, without clock latency. The
# core uses these data 2 core cycles after the TCK edge at the earliest (the
# drop flag, behind the two synchronizer flops), the seed 2.5 cycles after it
# (the falling-edge write-data register of the seed macro, behind the channel
# state register as well) and a command 3 cycles after it (the register
# file). The bound therefore leaves at least one core cycle for the level to
# cross and for both clock trees. The TCK side takes an answer or status copy
# 2 TCK cycles (40 ns) after the core edge at the earliest, so the same bound
# holds there with a wide margin.
# Two exceptions remain:
#   The levels into the first flop (meta_q) of the synchronizers in
#     kl_cmd_cdc and kl_tdr are false paths, because the synchronizer absorbs
#     any arrival time.
#   Hold is not checked between the clocks, because the sending side changes
#     its data only after the answer has come back through a synchronizer.
# A synchronizer pattern that matches nothing stops the SDC with an error,
# because those levels would otherwise be timed against the bound.
proc crossing_sync_pins {pattern} {
  set pins [get_pins -quiet -hierarchical $pattern]
  if {![llength $pins]} {
    error "constraints.sdc: no synchronizer flop matches $pattern"
  }
  return $pins
}

if {$has_tck && $has_core} {
  set crossing_max_delay $core_period
  set core_sync_pins [crossing_sync_pins {*u_cmd_cdc?u_sync?meta_q*/D}]
  set tck_sync_pins [crossing_sync_pins {*u_tdr?u_sync?meta_q*/D}]

  set_max_delay -ignore_clock_latency -from [get_clocks tck] -to [get_clocks core_clk] \
    $crossing_max_delay
  set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks tck] \
    $crossing_max_delay
  set_false_path -hold -from [get_clocks tck] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks tck]
  set_false_path -from [get_clocks tck] -to $core_sync_pins
  set_false_path -from [get_clocks core_clk] -to $tck_sync_pins
}

# Core ports
# Inputs arrive and outputs are taken within 30 % of the cycle at most. The
# minimum values give the external hold margin.
set core_in_max [expr {0.30 * $core_period}]
set core_in_min [expr {0.05 * $core_period}]
set core_out_max [expr {0.30 * $core_period}]
set core_out_min 0

if {$has_core} {
  set_input_delay -clock core_clk -max $core_in_max $core_inputs
  set_input_delay -clock core_clk -min $core_in_min $core_inputs
  set_output_delay -clock core_clk -max $core_out_max $core_outputs
  set_output_delay -clock core_clk -min $core_out_min $core_outputs
}

# TAP ports
if {$has_tck} {
  set tap_in_max [expr {0.30 * $tck_period}]
  set tap_in_min [expr {0.05 * $tck_period}]
  set tap_out_max [expr {0.30 * $tck_period}]
  set tap_out_min 0

  set_input_delay -clock tck -max $tap_in_max $tap_inputs
  set_input_delay -clock tck -min $tap_in_min $tap_inputs
  set_output_delay -clock tck -max $tap_out_max $tap_outputs
  set_output_delay -clock tck -min $tap_out_min $tap_outputs
}

# Resets
# Every reset port enters a kl_rst_sync of its own domain, which asserts at
# once and releases on clock edges, so the paths from the reset ports are not
# timed. The LBIST core logic takes its reset from a second kl_rst_sync behind
# the first, whose paths are timed as any other.
foreach name {rst_ni trst_ni por_ni} {
  set port [get_ports -quiet $name]
  if {[llength $port]} {
    set_false_path -from $port
  }
}

# part_reset_i is asynchronous and enters a kl_sync synchronizer, so its
# timing to the first synchronizer flop is not checked.
set_false_path -from [get_ports -quiet part_reset_i]

# Before placement the synchronized resets still drive every flop without a
# buffer tree, so their recovery and removal checks mean nothing yet. Runs
# that stop at the floorplan set KL_PRE_PLACEMENT=1 to time data pins only.
if {[info exists ::env(KL_PRE_PLACEMENT)] && $::env(KL_PRE_PLACEMENT)} {
  set async_pins [get_pins -quiet -hierarchical {*/RESETN */SETN}]
  if {[llength $async_pins]} {
    set_false_path -to $async_pins
  }
}

# Test enable
# test_en_i is static: the SoC holds it low in functional mode and high while
# it scans the block, and never changes it at speed. Each mode is therefore
# timed on its own by case analysis rather than with test_en_i as a 425 MHz
# data input. Functional mode is the default, and KL_TIMING_MODE=scan selects
# the scan mode.
set test_en_port [get_ports -quiet test_en_i]
if {[llength $test_en_port]} {
  if {[info exists ::env(KL_TIMING_MODE)] && $::env(KL_TIMING_MODE) == "scan"} {
    set_case_analysis 1 $test_en_port
  } else {
    set_case_analysis 0 $test_en_port
  }
}
