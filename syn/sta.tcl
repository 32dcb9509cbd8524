# Timing of the synthesized large build before placement, slow corner

set report_file $::env(REPORTS_DIR)/ilo_sta.txt
set paths_file $::env(REPORTS_DIR)/ilo_paths.txt
set worst_count 20

source $::env(PLATFORM_TCL)
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

# The synchronized reset is one unbuffered net to every flop until placement
# builds its tree, so recovery and removal are left to the layout flow.
sta::set_recovery_removal_checks_enabled 0

# Unit of an instance or pin: the generate scopes and the first two u_ levels
# of its path, for example g_pc[0].u_channel.u_sched
proc unit_of {name} {
  set parts [split [string map {"\\" "" "/" "."} $name] .]
  set unit {}
  set depth 0
  foreach part [lrange $parts 0 end-1] {
    if {[string match g_* $part]} {
      lappend unit $part
    } elseif {[string match u_* $part] && $depth < 2} {
      lappend unit $part
      incr depth
    } else {
      break
    }
  }
  if {$unit eq {}} {
    return top
  }
  return [join $unit .]
}

proc pin_unit {pin} {
  if {[get_property $pin is_port]} {
    return io
  }
  return [unit_of [get_full_name $pin]]
}

proc clean_name {name} {
  return [string map {"\\" "" " " "_"} $name]
}

set out [open $report_file w]

# Summary
set worst [worst_slack -max]
puts $out "## summary"
puts $out "clock_period_ps [format %.1f [get_property [lindex [all_clocks] 0] period]]"
puts $out "worst_setup_slack_ps [format %.1f $worst]"
puts $out "tns_ps [format %.1f [total_negative_slack -max]]"
puts $out "failing_endpoints [sta::endpoint_violation_count max]"
puts $out "worst_hold_slack_ps [format %.1f [worst_slack -min]]"

# Setup checks: every line is one problem and its object count, none is clean
puts $out "## checks"
foreach problem [sta::check_timing_cmd 1 1 1 1 1 1 1] {
  puts $out "[expr {[llength $problem] - 1}] [lindex $problem 0]"
}

# Worst paths, one per endpoint
puts $out "## worst_paths"
set rank 0
foreach path_end [find_timing_paths -path_delay max -group_path_count $worst_count \
                    -endpoint_path_count 1 -sort_by_slack] {
  incr rank
  set start_pin [get_property $path_end startpoint]
  set end_pin [get_property $path_end endpoint]
  set levels [expr {[llength [get_property $path_end points]] / 2}]
  puts $out [format "%d %.1f %d %s %s %s %s" $rank [get_property $path_end slack] $levels \
               [pin_unit $start_pin] [pin_unit $end_pin] \
               [clean_name [get_full_name $start_pin]] [clean_name [get_full_name $end_pin]]]
}

# Failing endpoints per unit
puts $out "## failing_per_unit"
set failing [dict create]
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max 0] {
  set unit [pin_unit [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  if {![dict exists $failing $unit]} {
    dict set failing $unit [list 0 $slack 0.0]
  }
  lassign [dict get $failing $unit] count unit_worst unit_tns
  dict set failing $unit [list [incr count] [expr {min($unit_worst, $slack)}] \
                            [expr {$unit_tns + $slack}]]
}
foreach unit [lsort [dict keys $failing]] {
  lassign [dict get $failing $unit] count unit_worst unit_tns
  puts $out [format "%s %d %.1f %.1f" $unit $count $unit_worst $unit_tns]
}

# Cells, flops and area per unit
puts $out "## cells_per_unit"
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells [dict create]
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set unit [unit_of [$inst getName]]
  if {![dict exists $cells $unit]} {
    dict set cells $unit [list 0 0 0.0]
  }
  lassign [dict get $cells $unit] count flops area
  incr count
  if {[$master isSequential]} {
    incr flops
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  dict set cells $unit [list $count $flops $area]
  if {[$master isBlock]} {
    lappend macros "[$master getName] [clean_name [$inst getName]]"
  }
}
foreach unit [lsort [dict keys $cells]] {
  lassign [dict get $cells $unit] count flops area
  puts $out [format "%s %d %d %.1f" $unit $count $flops $area]
}

# Macros
puts $out "## macros"
foreach line [lsort $macros] {
  puts $out $line
}
close $out

report_checks -path_delay max -group_path_count $worst_count -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $paths_file
