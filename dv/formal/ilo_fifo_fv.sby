[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -I prim ilo_fifo.sv ilo_fifo_fv.sv --top ilo_fifo_fv
prep -top ilo_fifo_fv

[files]
prim/ilo_assert.svh ../../rtl/prim/ilo_assert.svh
../../rtl/prim/ilo_fifo.sv
../../dv/formal/ilo_fifo_fv.sv
