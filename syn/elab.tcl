# Structural checks on the elaborated design: no latch, no combinational
# loop, no undriven and no multiply driven net
yosys hierarchy -check -top ilo_hbmc
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
