[tasks]
once
order
replay

[options]
once: mode prove
once: depth 3
order: mode prove
order: depth 3
replay: mode prove
replay: depth 3

[engines]
once: smtbmc bitwuzla
order: smtbmc bitwuzla
replay: smtbmc bitwuzla

[script]
read_rtlil ilo_retry_fv.il
once: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_once ilo_retry_fv/ret_inv_* %u %d
order: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_order ilo_retry_fv/ret_inv_* %u %d
replay: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_replay ilo_retry_fv/ret_inv_* ilo_retry_fv/ret_rank_* %u %u %d

# The netlist is read and prepared once by make formal for every task
[files]
ilo_retry_fv.il
