[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -I prim ilo_rr_arb.sv ilo_rr_fv.sv --top ilo_rr_fv
prep -top ilo_rr_fv

[files]
prim/ilo_assert.svh ../../rtl/prim/ilo_assert.svh
../../rtl/prim/ilo_rr_arb.sv
../../dv/formal/ilo_rr_fv.sv
