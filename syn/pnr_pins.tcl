# Clock pin of a unit (PRE_IO_PLACEMENT_TCL)

# The router widens the clock net at its pin, and with pins one track apart
# it left a metal-spacing violation against both neighbours of clk_i in
# ilo_timing. So clk_i is placed first, in the middle of the left edge, and
# no other pin may come within a micron of it.
set die [ord::get_die_area]
set die_x [lindex $die 0]
set mid_y [expr {([lindex $die 1] + [lindex $die 3]) / 2.0}]

place_pin -pin_name clk_i -layer $::env(IO_PLACER_H) -location [list $die_x $mid_y] -force_to_die_boundary
set ::env(PLACE_PINS_ARGS) "[env_var_or_empty PLACE_PINS_ARGS] -exclude left:[expr {$mid_y - 1.0}]-[expr {$mid_y + 1.0}]"
