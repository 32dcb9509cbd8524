[tasks]
debt
cover

[options]
debt: mode prove
debt: depth 34
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/ilo_hbmc.f ilo_refresh_fv.sv --top ilo_refresh_fv
prep -top ilo_refresh_fv

[files]
rtl ../../rtl
../../dv/formal/ilo_refresh_fv.sv
