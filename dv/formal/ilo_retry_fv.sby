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
read_rtlil ilo_retry_fv.il
once: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_once %d
order: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_order %d
replay: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_replay %d

# The netlist is read and prepared once by make formal for every task
[files]
ilo_retry_fv.il
