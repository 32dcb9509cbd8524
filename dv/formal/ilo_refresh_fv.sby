[tasks]
debt

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/ilo_hbmc.f ilo_refresh_fv.sv --top ilo_refresh_fv
prep -top ilo_refresh_fv

[files]
rtl ../../rtl
../../dv/formal/ilo_refresh_fv.sv
