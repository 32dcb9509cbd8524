# One unit of the small build at 400 MHz, times in ps and loads in fF

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]

# Setup uncertainty of make synth, kept after the tree is built
set_clock_uncertainty -setup 100 [get_clocks clk]

# Clock reference of the ports
# A port of a unit launches from or captures into flops of the block that see
# the same clock tree as the unit's own, so every port delay counts from the
# clock at one of the unit's flops. Before the tree is built that clock is
# ideal and the delays count from the edge, as in make synth.
set reference [lindex [all_registers -clock_pins -edge_triggered] 0]

# IO budgets of make synth on every port
set io_max [expr {0.4 * $clk_period}]
set in_min 100
set out_min -50

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $reference -max $io_max $inputs
set_input_delay -clock clk -reference_pin $reference -min $in_min $inputs
set_output_delay -clock clk -reference_pin $reference -max $io_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $out_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# Reset
# A unit's rst_ni comes straight from the flop of the top's reset
# synchronizer, so it arrives 250 ps after the edge rather than within the
# data budget, and its tree is timed for recovery and removal from there.
set_input_delay -clock clk -reference_pin $reference -max 250 [get_ports rst_ni]

# Budgets of the unit's own ports
# Ports inside the block get the committed budgets of syn/budgets, the
# arrival and required times of the whole small build before placement plus
# a guard band (make pnr-budgets), and these replace the block budgets above.
# A port bit that no timed path of the whole build passes is tied off or
# unloaded there, so paths through it exist only in the unit alone and are
# not timed. A bit that a reduced unit does not have is skipped.
proc ilo_budget {direction limit delay name} {
  set port [get_ports -quiet $name]
  if {[llength $port] == 1} {
    set_${direction}_delay $limit -clock clk -reference_pin $::reference $delay $port
  }
}
proc ilo_budget_port {direction limit delay name} {
  foreach port [get_ports -quiet ${name}*] {
    if {[regexp {^(\w+)(\[[0-9]+\])?$} [get_name $port] - base] && $base eq $name} {
      set_${direction}_delay $limit -clock clk -reference_pin $::reference $delay $port
    }
  }
}
proc ilo_untimed {direction name} {
  set ports [get_ports -quiet $name]
  if {[llength $ports] == 0} {
    foreach port [get_ports -quiet ${name}*] {
      if {[regexp {^(\w+)(\[[0-9]+\])?$} [get_name $port] - base] && $base eq $name} {
        lappend ports $port
      }
    }
  }
  if {[llength $ports] > 0} {
    if {$direction eq "input"} {
      set_false_path -from $ports
    } else {
      set_false_path -to $ports
    }
  }
}
# The flow sources a copy of this file from its results, so the budgets are
# found from SDC_FILE instead of from the script's own path
set budget_dir [file join [file dirname $::env(SDC_FILE)] budgets]
foreach corner {WC BC} {
  source $budget_dir/$::env(DESIGN_NAME).$corner.sdc
}
