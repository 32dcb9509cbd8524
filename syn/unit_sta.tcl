# Timing of one synthesized unit at the slow corner, with the block's SDC

set out_dir $::env(UNIT_DIR)

foreach lib [concat $::env(UNIT_LIBS) $::env(UNIT_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out_dir/netlist.v
link_design $::env(UNIT)

# The block's clock, uncertainty and IO budgets, applied to the unit's own ports
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 100 [get_clocks clk]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] $data_inputs
set_input_delay -clock clk -min 100 $data_inputs

# Configuration comes straight from registers of the register block
set config_inputs [get_ports -quiet {timing_i* sched_cfg_i* cfg_i* idle_close_i* alert_fatal_i*}]
if {[llength $config_inputs] > 0} {
  set_input_delay -clock clk -max 50 $config_inputs
}
set_output_delay -clock clk -max [expr {0.4 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min -50 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
set_false_path -from [get_ports rst_ni]
sta::set_recovery_removal_checks_enabled 0

# Register-to-register paths first, then the worst paths through ports
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 1 > $out_dir/reg2reg.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $out_dir/worst.txt

set out [open $out_dir/summary.txt w]
puts $out "worst_setup_slack_ps [format %.1f [worst_slack -max]]"
puts $out "tns_ps [format %.1f [total_negative_slack -max]]"
puts $out "failing_endpoints [sta::endpoint_violation_count max]"
puts $out "worst_hold_slack_ps [format %.1f [worst_slack -min]]"
set reg_paths [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
                 -to [all_registers -data_pins]]
if {[llength $reg_paths] > 0} {
  puts $out "worst_reg2reg_slack_ps [format %.1f [get_property [lindex $reg_paths 0] slack]]"
}
close $out
