[tasks]
order
last
alloc
leak
progress

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/ilo_hbmc.f ilo_rob_fv.sv --top ilo_rob_fv
prep -top ilo_rob_fv
order: chformal -assert -remove ilo_rob_fv/c:* ilo_rob_fv/rob_order ilo_rob_fv/rob_foreign ilo_rob_fv/rob_slverr ilo_rob_fv/rob_inv_* %u %u %u %d
last: chformal -assert -remove ilo_rob_fv/c:* ilo_rob_fv/rob_last ilo_rob_fv/rob_resp ilo_rob_fv/rob_inv_* %u %u %d
alloc: chformal -assert -remove ilo_rob_fv/c:* ilo_rob_fv/rob_alloc_free ilo_rob_fv/rob_inv_* %u %d
leak: chformal -assert -remove ilo_rob_fv/c:* ilo_rob_fv/rob_no_leak ilo_rob_fv/rob_inv_* %u %d
progress: chformal -assert -remove ilo_rob_fv/c:* ilo_rob_fv/rob_progress ilo_rob_fv/rob_inv_* %u %d

[files]
rtl ../../rtl
../../dv/formal/ilo_rob_fv.sv
