# Large build at 400 MHz, times in ps and loads in fF
current_design ilo_hbmc

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]

# Setup uncertainty
# We reserve 100 ps (4 % of the cycle) until the clock tree exists, about
# 30 ps of cycle-to-cycle jitter from the PLL and about 70 ps of skew for a
# tree over about 100,000 flops and the RAM macros. Hold keeps the ideal clock.
set_clock_uncertainty -setup 100 [get_clocks clk]

# IO budgets
# Inputs arrive between 100 ps and 40 % of the cycle after the edge. Outputs
# must be ready 40 % of the cycle before the next edge and held 50 ps after
# it, which leaves the other 60 % to the PHY and the AXI fabric.
set io_max [expr {0.4 * $clk_period}]
set in_min 100
set out_min -50

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Reset
# rst_ni is asynchronous and only reaches the reset synchronizer, whose two
# flops absorb its arrival time, so no timing applies from the port.
set_false_path -from [get_ports rst_ni]
