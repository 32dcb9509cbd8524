[tasks]
once
order
replay

[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/ilo_hbmc.f ilo_retry_fv.sv --top ilo_retry_fv
prep -top ilo_retry_fv
once: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_once %d
order: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_order %d
replay: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_replay %d

[files]
rtl ../../rtl
../../dv/formal/ilo_retry_fv.sv
