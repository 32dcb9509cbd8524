[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -I prim ilo_sched_age.sv ilo_age_fv.sv --top ilo_age_fv
prep -top ilo_age_fv

[files]
prim/ilo_assert.svh ../../rtl/prim/ilo_assert.svh
../../rtl/sched/ilo_sched_age.sv
../../dv/formal/ilo_age_fv.sv
