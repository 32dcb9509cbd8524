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

# Netlist names use both / and . as separators
proc clean_name {name} {
  return [string map {"\\" "" "/" "." " " "_"} $name]
}

# Unit of an instance: its generate scopes and first three u_ levels, for
# example g_pc[0].u_channel.u_sched.u_rdq
proc unit_of {name} {
  set unit {}
  set depth 0
  foreach part [lrange [split [clean_name $name] .] 0 end-1] {
    if {[string match g_* $part] || [string match gen_* $part]} {
      lappend unit $part
    } elseif {[string match u_* $part] && $depth < 3} {
      lappend unit $part
      incr depth
    } else {
      break
    }
  }
  while {[regexp {^(g|gen)_} [lindex $unit end]]} {
    set unit [lrange $unit 0 end-1]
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

# Units a path passes through, by their last level
proc path_units {path_end} {
  set units {}
  foreach point [get_property $path_end points] {
    set unit [lindex [split [pin_unit [get_property $point pin]] .] end]
    if {$unit ne [lindex $units end]} {
      lappend units $unit
    }
  }
  return [join $units >]
}

set out [open $report_file w]

# Summary
puts $out "## summary"
puts $out "clock_period_ps [format %.1f [get_property [lindex [all_clocks] 0] period]]"
puts $out "worst_setup_slack_ps [format %.1f [worst_slack -max]]"
puts $out "tns_ps [format %.1f [total_negative_slack -max]]"
puts $out "failing_endpoints [sta::endpoint_violation_count max]"
puts $out "worst_hold_slack_ps [format %.1f [worst_slack -min]]"

# Setup problems, one line each with its object count, none when clean
puts $out "## checks"
foreach problem [sta::check_timing_cmd 1 1 1 1 1 1 1] {
  puts $out "[expr {[llength $problem] - 1}] [lindex $problem 0]"
}

# Worst paths, one per pair of start and end registers (bits of one
# register and tiles of one RAM count as one). Returns the pins of each pair.
proc report_worst {out path_ends count} {
  set seen [dict create]
  set pins {}
  foreach path_end $path_ends {
    set start_pin [get_property $path_end startpoint]
    set end_pin [get_property $path_end endpoint]
    set start [clean_name [get_full_name $start_pin]]
    set end [clean_name [get_full_name $end_pin]]
    set key [regsub -all {\[[0-9]+\]} "$start $end" {[*]}]
    if {[dict exists $seen $key]} {
      continue
    }
    dict set seen $key 1
    lappend pins $start_pin $end_pin
    puts $out [format "%d %.1f %d %s %s %s %s" [dict size $seen] [get_property $path_end slack] \
                 [expr {[llength [get_property $path_end points]] / 2}] \
                 [path_units $path_end] [pin_unit $end_pin] $start $end]
    if {[dict size $seen] == $count} {
      break
    }
  }
  return $pins
}

puts $out "## worst_paths"
set pins [report_worst $out [find_timing_paths -path_delay max -group_path_count 5000 \
                               -endpoint_path_count 1 -sort_by_slack] $worst_count]
set report_lists [list {} [lmap {start end} $pins {set end}]]

# The same between registers and RAM macros only, which leaves out the
# input and output budgets
puts $out "## worst_reg2reg"
set pins [report_worst $out [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
                               -to [all_registers -data_pins] -group_path_count 5000 \
                               -endpoint_path_count 1 -sort_by_slack] $worst_count]
lappend report_lists [list -from [all_registers -clock_pins]] [lmap {start end} $pins {set end}]

# A new search frees the path ends above, so the full reports come after.
# One search per list, because each search with a pin filter takes seconds.
file delete $paths_file
foreach {from_pins end_pins} $report_lists {
  report_checks -path_delay max {*}$from_pins -to $end_pins -group_path_count [llength $end_pins] \
    -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} -digits 1 >> $paths_file
}

# Failing endpoints and worst endpoint per unit, from the slack of every
# endpoint (an output port counts as unit io)
set failing [dict create]
set unit_worst [dict create]
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  # Endpoints without a timed path report a huge slack
  if {$slack > 1e6} {
    continue
  }
  set unit [pin_unit $pin]
  if {![dict exists $unit_worst $unit] || $slack < [lindex [dict get $unit_worst $unit] 0]} {
    dict set unit_worst $unit [list $slack $pin]
  }
  # Same rule as the summary count, which leaves out a slack of exactly zero
  if {$slack >= 0} {
    continue
  }
  if {![dict exists $failing $unit]} {
    dict set failing $unit [list 0 $slack 0.0]
  }
  lassign [dict get $failing $unit] count worst tns
  dict set failing $unit [list [incr count] [expr {min($worst, $slack)}] [expr {$tns + $slack}]]
}
puts $out "## failing_per_unit"
foreach unit [lsort [dict keys $failing]] {
  lassign [dict get $failing $unit] count worst tns
  puts $out [format "%s %d %.1f %.1f" $unit $count $worst $tns]
}

# Worst path ending in each unit, from one search over their worst endpoints
puts $out "## worst_per_unit"
set unit_of_end [dict create]
dict for {unit worst} $unit_worst {
  dict set unit_of_end [get_full_name [lindex $worst 1]] $unit
}
set unit_paths [dict create]
foreach path_end [find_timing_paths -path_delay max -to [lmap {unit worst} $unit_worst {lindex $worst 1}] \
                    -group_path_count [dict size $unit_worst] -endpoint_path_count 1] {
  set end_pin [get_property $path_end endpoint]
  set start [clean_name [get_full_name [get_property $path_end startpoint]]]
  dict set unit_paths [dict get $unit_of_end [get_full_name $end_pin]] \
    [format "%.1f %d %s %s %s" [get_property $path_end slack] \
       [expr {[llength [get_property $path_end points]] / 2}] \
       [path_units $path_end] $start [clean_name [get_full_name $end_pin]]]
}
foreach unit [lsort [dict keys $unit_paths]] {
  puts $out "$unit [dict get $unit_paths $unit]"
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
