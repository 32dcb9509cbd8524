# Port budgets of every laid-out unit from the timing of the whole small build
# before placement, one SDC file per unit and corner, with no guard band.
# The slow corner gives the max delays and the fast corner the min delays.

set out_dir $::env(BUDGET_DIR)
set corner $::env(BUDGET_CORNER)
set period 2500.0
set uncertainty 100.0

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

foreach {unit path} $::env(BUDGET_UNITS) {
  set inst [get_cells -quiet $path]
  if {[llength $inst] != 1} {
    error "no instance $path for $unit"
  }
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

    if {[get_property $pin direction] eq "input"} {
      # Loads inside the unit see the arrival at its port
      foreach load [leaf_pins $net input] {
        set kind [expr {$corner eq "WC" ? "arrival_max" : "arrival_min"}]
        foreach value [pin_times $load $kind] {
          dict lappend budgets [list input $name] $value
        }
      }
    } else {
      # The driver inside the unit gives the required time at its port
      foreach driver [leaf_pins $net output] {
        if {$corner eq "WC"} {
          set slack [get_property $driver slack_max]
          set arrival [pin_times $driver arrival_max]
          if {[llength $arrival] && abs($slack) < 1e29} {
            set required [expr {[worst $arrival max] + $slack}]
            dict lappend budgets [list output $name] [expr {$period - $uncertainty - $required}]
          }
        } else {
          set slack [get_property $driver slack_min]
          set arrival [pin_times $driver arrival_min]
          if {[llength $arrival] && abs($slack) < 1e29} {
            dict lappend budgets [list output $name] [expr {$slack - [worst $arrival min]}]
          }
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
