# Synthesis of one unit to ASAP7 slow-corner cells, for timing a unit alone.
# The make file passes the unit, its parameters and the library files.

set unit $::env(UNIT)
set out_dir $::env(UNIT_DIR)
set libs $::env(UNIT_LIBS)
set macro_libs $::env(UNIT_MACRO_LIBS)

# Sources, with the RAMs as register-file macros
foreach lib $macro_libs {
  yosys read_liberty -lib $lib
}
yosys read_slang -f rtl/ilo_hbmc.f rtl/prim/ilo_ram_tiled.sv --top $unit {*}$::env(UNIT_G) \
  -DSYNTHESIS -DILO_RAM_MACRO --unroll-limit=1000000
yosys hierarchy -check -top $unit

# Generic synthesis, then flops and gates from the library. The hierarchy
# is kept, so every cell in the timing report carries the path of its unit.
yosys synth -top $unit
yosys opt_clean -purge

set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
yosys dfflibmap {*}$lib_args {*}$dont_use
yosys abc -D 2500 -constr $out_dir/abc.constr {*}$lib_args {*}$dont_use
yosys opt_clean -purge
yosys autoname
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys splitnets -ports
yosys opt_clean -purge
yosys tee -o $out_dir/stat.txt stat {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
