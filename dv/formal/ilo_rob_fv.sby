[tasks]
order
last
alloc
leak
progress

[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/ilo_hbmc.f ilo_rob_fv.sv --top ilo_rob_fv
prep -top ilo_rob_fv
order: chformal -assert -remove ilo_rob_fv/c:* ilo_rob_fv/rob_order ilo_rob_fv/rob_foreign ilo_rob_fv/rob_slverr %u %u %d
last: chformal -assert -remove ilo_rob_fv/c:* ilo_rob_fv/rob_last ilo_rob_fv/rob_resp %u %d
alloc: chformal -assert -remove ilo_rob_fv/c:* ilo_rob_fv/rob_alloc_free %d
leak: chformal -assert -remove ilo_rob_fv/c:* ilo_rob_fv/rob_no_leak %d
progress: chformal -assert -remove ilo_rob_fv/c:* ilo_rob_fv/rob_progress %d

[files]
rtl ../../rtl
../../dv/formal/ilo_rob_fv.sv
