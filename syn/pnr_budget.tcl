# Port budgets of every laid-out unit from the timing of the whole small build
# before placement, one SDC file per unit and corner, with no guard band.
# The slow corner gives the max delays and the fast corner the min delays.

set out_dir $::env(BUDGET_DIR)
set corner $::env(BUDGET_CORNER)
set period 2500.0
set uncertainty 100.0
set cycle [expr {$period - $uncertainty}]

foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SMALL_NETLIST)
link_design ilo_hbmc
read_sdc $::env(BLOCK_SDC)
sta::set_recovery_removal_checks_enabled 0

proc worst {values pick} {
  set values [lsort -real $values]
  return [expr {$pick eq "max" ? [lindex $values end] : [lindex $values 0]}]
}

# Arrival times of a pin at both edges, empty where no path is timed
proc pin_times {pin kind} {
  set times {}
  foreach edge {rise fall} {
    set value [get_property $pin ${kind}_$edge]
    if {$value ne "" && abs($value) < 1e29} {
      lappend times $value
    }
  }
  return $times
}

# Cell pins of one direction on a net, through the ports of submodules
proc leaf_pins {net direction} {
  set pins {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne $direction} {
      continue
    }
    if {[get_property $pin is_hierarchical]} {
      set inner [get_nets -quiet [get_full_name $pin]]
      if {[llength $inner] == 1} {
        lappend pins {*}[leaf_pins $inner $direction]
      }
    } else {
      lappend pins $pin
    }
  }
  return $pins
}

# Worst arrival and slack of a set of pins, empty where no path is timed
proc worst_timing {pins} {
  global corner
  set kind [expr {$corner eq "WC" ? "max" : "min"}]
  set arrivals {}
  set slacks {}
  foreach pin $pins {
    lappend arrivals {*}[pin_times $pin arrival_$kind]
    set slack [get_property $pin slack_$kind]
    if {$slack ne "" && abs($slack) < 1e29} {
      lappend slacks $slack
    }
  }
  if {![llength $arrivals]} {
    return {}
  }
  set slack [expr {[llength $slacks] ? [worst $slacks min] : ""}]
  return [list [worst $arrivals $kind] $slack]
}

# Where a path crosses from one unit into another, the port's delay is the
# time at which the path crosses, and the driver's side takes the slack
# before that time. At WC the slack is shared in proportion to the delay on
# each side, as if every delay on the path were stretched to fill the cycle,
# so a unit in the middle of a path keeps a share too. Each side gets at
# least 100 ps, or half where the slack is short. That covers the setup
# guard that check_budgets.py takes out of its share (25 ps on the 5 ps
# grid) and the port buffer and wire that the flow adds at the unit's edge.
# With the guard alone, a short input path at the end of a long APB decode
# (cfg_i of ilo_dead_pin, 20 ps inside the unit) failed setup by 17.5 ps
# after routing. At BC each side gets half, because hold is lost to clock
# skew at the ends and not along the path. A port that faces only the
# block's own pins leaves the unit the whole slack, as the block's IO
# budgets are fixed.
set least_share 100.0

proc driver_slack {direction arrival slack shared} {
  global corner cycle least_share
  if {!$shared} {
    return [expr {$direction eq "input" ? 0.0 : $slack}]
  }
  if {$corner eq "BC"} {
    return [expr {$slack / 2.0}]
  }
  set least [expr {min($least_share, $slack / 2.0)}]
  set share [expr {$cycle - $slack > 0 ? $slack * $arrival / ($cycle - $slack) : 0.0}]
  return [expr {min(max($share, $least), $slack - $least)}]
}

# Slice of a path's slack that a unit passing it straight from an input to
# an output takes from each neighbour: at WC a quarter up to 100 ps, at BC
# a third up to 30 ps. Such a unit sits between two shares that meet at its
# own ports, and with the plain split it keeps no margin of its own while the
# guard is taken at both of its ports. A port passes paths through when its
# combinational cone inside the unit reaches past another of the unit's
# ports: an input whose fanout ends outside the unit, or an output whose
# fanin starts outside it.
set through [dict create]

proc leaves_outside {pins path} {
  foreach pin $pins {
    set name [get_full_name $pin]
    if {[string first "$path/" $name] != 0} {
      return 1
    }
  }
  return 0
}

proc through_shift {slack} {
  global corner
  if {$corner eq "WC"} {
    return [expr {max(0.0, min(100.0, $slack / 4.0))}]
  }
  return [expr {max(0.0, min(30.0, $slack / 3.0))}]
}

# Leaf drivers of every unit's outputs and leaf loads of its inputs, so that
# the far end of a port can be named
set port_of_leaf [dict create]
foreach {unit path} $::env(BUDGET_UNITS) {
  set inst [get_cells -quiet $path]
  if {[llength $inst] != 1} {
    error "no instance $path for $unit"
  }
  foreach pin [get_pins -of_objects $inst] {
    set bit [get_name $pin]
    set net [get_nets -quiet "$path/$bit"]
    if {$bit in {clk_i rst_ni} || [llength $net] != 1} {
      continue
    }
    set direction [get_property $pin direction]
    foreach leaf [leaf_pins $net $direction] {
      dict lappend port_of_leaf [get_full_name $leaf] [list $unit $bit]
    }
  }
}

# Ports that pass paths through their unit
foreach {unit path} $::env(BUDGET_UNITS) {
  set inst [get_cells -quiet $path]
  foreach pin [get_pins -of_objects $inst] {
    set bit [get_name $pin]
    set net [get_nets -quiet "$path/$bit"]
    if {$bit in {clk_i rst_ni} || [llength $net] != 1} {
      continue
    }
    set direction [get_property $pin direction]
    set ends [leaf_pins $net $direction]
    if {![llength $ends]} {
      continue
    }
    if {$direction eq "input"} {
      set cone [get_fanout -from $ends -flat -endpoints_only]
    } else {
      set cone [get_fanin -to $ends -flat -startpoints_only]
    }
    if {[leaves_outside $cone $path]} {
      dict set through [list $unit $bit] 1
    }
  }
}
puts "budget $corner: [dict size $through] port bits pass paths through their unit"

# Unit-to-unit nets, driver output first, for the pairwise check
if {$corner eq "WC"} {
  set nets_file [open $out_dir/nets.txt w]
  puts $nets_file "# Unit-to-unit nets of the small build, driver output then receiver input"
}
set glue_ports 0

foreach {unit path} $::env(BUDGET_UNITS) {
  set inst [get_cells -quiet $path]
  set budgets [dict create]
  set untimed [dict create]

  # A unit laid out at reduced sizes has other widths, so its budgets go by
  # port name, the tightest of the bits, instead of by bit
  set by_port [expr {$unit in $::env(BUDGET_BY_PORT)}]

  # The clock is ideal and the reset has its own rule in pnr.sdc
  foreach pin [get_pins -of_objects $inst] {
    set bit [get_name $pin]
    if {$bit in {clk_i rst_ni}} {
      continue
    }
    set name [expr {$by_port ? [regsub {\[[0-9]+\]$} $bit {}] : $bit}]
    set net [get_nets -quiet "$path/$bit"]
    set direction [get_property $pin direction]
    dict set untimed [list $direction $name] 1
    if {[llength $net] != 1} {
      continue
    }
    # The far end is shared when it holds a pin of another unit or of the
    # glue between units, and the block's when it holds only block pins
    set ends [leaf_pins $net $direction]
    if {![llength $ends]} {
      continue
    }
    set far {}
    if {$direction eq "input"} {
      set far [get_fanin -to [lindex $ends 0] -flat -pin_levels 1]
    } else {
      foreach driver $ends {
        lappend far {*}[get_fanout -from $driver -flat -pin_levels 1]
      }
    }
    set shared 0
    set glue 0
    set far_units {}
    foreach far_pin $far {
      set far_name [get_full_name $far_pin]
      if {[string first / $far_name] < 0 || [string first "$path/" $far_name] == 0} {
        continue
      }
      set shared 1
      if {[dict exists $port_of_leaf $far_name]} {
        lappend far_units {*}[dict get $port_of_leaf $far_name]
      } else {
        set glue 1
      }
    }
    incr glue_ports $glue

    # Loads inside the unit see the arrival at its port, and the driver
    # inside the unit gives the required time at its port
    set timing [worst_timing $ends]
    if {![llength $timing]} {
      continue
    }
    lassign $timing arrival slack
    if {$slack eq ""} {
      if {$direction eq "output"} {
        continue
      }
      set slack 0.0
    }
    set share [driver_slack $direction $arrival $slack $shared]

    # A unit that passes paths straight through sits between two shares
    # that meet at its own ports, so it takes a further slice from each
    # neighbour. Both ends of a net apply the same shift.
    if {$shared} {
      set far_through 0
      foreach far_port $far_units {
        if {[dict exists $through $far_port]} {
          set far_through 1
        }
      }
      set shift [through_shift $slack]
      set own_through [dict exists $through [list $unit $bit]]
      if {$direction eq "input"} {
        set share [expr {$share - $own_through * $shift + $far_through * $shift}]
      } else {
        set share [expr {$share + $own_through * $shift - $far_through * $shift}]
      }
      # The floor of each end still holds
      if {$corner eq "WC"} {
        set least [expr {min($least_share, $slack / 2.0)}]
        set share [expr {min(max($share, $least), $slack - $least)}]
      }
    }
    set time [expr {$corner eq "WC" ? $arrival + $share : $arrival - $share}]
    if {$direction eq "input"} {
      dict lappend budgets [list input $name] $time
    } else {
      dict lappend budgets [list output $name] [expr {$corner eq "WC" ? $cycle - $time : -$time}]
      if {$corner eq "WC"} {
        foreach far_port [lsort -unique $far_units] {
          lassign $far_port far_unit far_bit
          puts $nets_file "ilo_net $unit {$bit} $far_unit {$far_bit}"
        }
      }
    }
  }

  # One budget per port bit or port, the tightest of its loads or drivers
  set limit [expr {$corner eq "WC" ? "-max" : "-min"}]
  set pick [expr {$corner eq "WC" ? "max" : "min"}]
  set sdc [open $out_dir/$unit.$corner.sdc w]
  puts $sdc "# $limit port budgets of $unit from $path in the small build"
  # A port bit with no timed path in the whole build is tied off or drives
  # nothing there, so no path through it exists in the block
  dict for {key -} $untimed {
    if {![dict exists $budgets $key]} {
      lassign $key direction port
      puts $sdc "ilo_untimed $direction {$port}"
    }
  }
  dict for {key values} $budgets {
    lassign $key direction port
    set command [expr {$by_port ? "ilo_budget_port" : "ilo_budget"}]
    puts $sdc "$command $direction $limit [format %.1f [worst $values $pick]] {$port}"
  }
  close $sdc
  puts "budget $unit $corner: [dict size $budgets] budgets over [llength [get_pins -of_objects $inst]] port bits"
}
if {$corner eq "WC"} {
  close $nets_file
}
puts "budget $corner: $glue_ports port bits face the glue between units"
