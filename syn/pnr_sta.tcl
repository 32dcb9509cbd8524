# Timing of one laid-out unit at both corners, before placement and after
# routing, written as key and value lines for check_pnr.py

source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(PNR_STAGE)
set out_file $::env(REPORTS_DIR)/ilo_pnr_$stage.txt

# Before placement: the synthesized netlist, ideal clock, no wires. After
# routing: the final database with its extracted parasitics and the tree.
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  # The reset is one unbuffered net until placement builds its tree, so
  # only data pins are timed here, as in make synth
  sta::set_recovery_removal_checks_enabled 0
} elseif {$stage eq "grt"} {
  # After global routing, with parasitics estimated from the routing guides,
  # for units whose detailed routing did not finish
  load_design 5_1_grt.odb 5_1_grt.sdc
  set_propagated_clock [all_clocks]
  estimate_parasitics -global_routing
} else {
  load_design 6_final.odb 6_1_fill.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
}

set out [open $out_file w]
puts $out "stage $stage"
puts $out "instances [llength [get_cells *]]"
if {$stage eq "final"} {
  puts $out "routed [design_is_routed]"
}

proc slack_of {paths} {
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

# Worst setup and hold slack and TNS per corner, and the worst path between
# flops, which is the figure that carries over to the whole block
foreach corner $::env(CORNERS) {
  puts $out "setup_ws $corner [format %.1f [sta::worst_slack -max -corner $corner]]"
  puts $out "setup_tns $corner [format %.1f [sta::total_negative_slack -max -corner $corner]]"
  puts $out "hold_ws $corner [format %.1f [sta::worst_slack -min -corner $corner]]"
  set reg_paths [find_timing_paths -from [all_registers -clock_pins] -to [all_registers -data_pins] \
                   -path_delay max -corner $corner -group_path_count 1]
  puts $out "reg2reg_ws $corner [slack_of $reg_paths]"
}

# Wire loss on the same endpoints: the 50 worst flop-to-flop endpoints
# before placement are written out, and after routing their slack is read
# again, so the loss is measured on the same paths.
set endpoint_file $::env(REPORTS_DIR)/ilo_pnr_endpoints.txt
if {$stage eq "synth"} {
  set paths [find_timing_paths -from [all_registers -clock_pins] -to [all_registers -data_pins] \
               -path_delay max -corner WC -group_path_count 50 -endpoint_path_count 1]
  set endpoints [open $endpoint_file w]
  foreach path $paths {
    puts $endpoints "[get_full_name [get_property $path endpoint]] [format %.1f [get_property $path slack]]"
  }
  close $endpoints
} else {
  set losses {}
  set endpoints [open $endpoint_file r]
  foreach line [split [string trim [read $endpoints]] "\n"] {
    lassign $line name before
    set pin [get_pins -quiet $name]
    if {$pin eq ""} {
      continue
    }
    set path [find_timing_paths -from [all_registers -clock_pins] -to $pin -path_delay max -corner WC]
    if {[llength $path] == 1} {
      lappend losses [expr {$before - [get_property $path slack]}]
    }
  }
  close $endpoints
  set losses [lsort -real $losses]
  puts $out "endpoint_loss count [llength $losses]"
  if {[llength $losses] > 0} {
    puts $out "endpoint_loss median [format %.1f [lindex $losses [expr {[llength $losses] / 2}]]]"
    puts $out "endpoint_loss max [format %.1f [lindex $losses end]]"
  }
}

# Endpoints without a constraint, counted by check_setup
set check_file $::env(REPORTS_DIR)/ilo_pnr_${stage}_checks.txt
check_setup -verbose -unconstrained_endpoints -loops -generated_clocks > $check_file
close $out

report_checks -path_delay max -corner WC -format full_clock_expanded > $::env(REPORTS_DIR)/ilo_pnr_${stage}_setup.txt
report_checks -path_delay min -corner BC -format full_clock_expanded > $::env(REPORTS_DIR)/ilo_pnr_${stage}_hold.txt
puts "pnr_sta: wrote $out_file"
