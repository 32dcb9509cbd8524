[tasks]
once
order
rank
replay

[options]
once: mode prove
once: depth 3
order: mode prove
order: depth 3
rank: mode prove
rank: depth 3
replay: mode prove
replay: depth 3

[engines]
once: smtbmc bitwuzla
order: smtbmc bitwuzla
rank: smtbmc bitwuzla
replay: smtbmc bitwuzla

[script]
read_rtlil ilo_retry_fv.il
once: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_once ilo_retry_fv/ret_inv_* %u %d
order: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_order ilo_retry_fv/ret_inv_* %u %d
# The replay limit is split in two proofs. rank assumes ret_inv_*, which
# once proves, and replay assumes those and the three invariants that rank
# proves, so no proof rests on its own result.
rank: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_inv_* ilo_retry_fv/ret_rank_slots ilo_retry_fv/ret_rank_list ilo_retry_fv/ret_rank_phase %u %u %u %d
rank: chformal -assert2assume ilo_retry_fv/ret_inv_*
replay: chformal -assert -remove ilo_retry_fv/c:* ilo_retry_fv/ret_replay ilo_retry_fv/ret_inv_* ilo_retry_fv/ret_rank_* %u %u %d
replay: chformal -assert2assume ilo_retry_fv/ret_inv_* ilo_retry_fv/ret_rank_slots ilo_retry_fv/ret_rank_list ilo_retry_fv/ret_rank_phase

# The netlist is read and prepared once by make formal for every task
[files]
ilo_retry_fv.il
