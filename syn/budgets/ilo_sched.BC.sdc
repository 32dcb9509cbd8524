# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -min port budgets of ilo_sched from the whole small build, 0 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {act_gnt_i}
ilo_untimed input {col_issue_i}
ilo_budget_port input -min -10 {act_ok_i}
ilo_budget_port input -min 0 {bank_open_i}
ilo_budget_port input -min -55 {bank_row_i}
ilo_budget_port input -min -30 {block_i}
ilo_budget_port input -min -25 {cfg_i}
ilo_budget_port input -min 30 {col_gnt_i}
ilo_budget_port input -min 5 {enq_grant_i}
ilo_budget_port input -min -15 {enq_i}
ilo_budget_port input -min 30 {hold_i}
ilo_budget_port input -min -10 {idle_expired_i}
ilo_budget_port input -min 0 {merge_done_i}
ilo_budget_port input -min 0 {pre_gnt_i}
ilo_budget_port input -min -25 {pre_ok_i}
ilo_budget_port input -min -15 {rd_done_i}
ilo_budget_port input -min -25 {rd_ok_i}
ilo_budget_port input -min 20 {ref_block_i}
ilo_budget_port input -min 10 {ref_claim_i}
ilo_budget_port input -min -45 {slot_hold_i}
ilo_budget_port input -min -20 {slots_i}
ilo_budget_port input -min -15 {timing_i}
ilo_budget_port input -min 0 {wr_confirm_i}
ilo_budget_port input -min 0 {wr_lookup_i}
ilo_budget_port input -min -20 {wr_ok_i}
ilo_budget_port input -min -10 {wr_pick_hold_i}
ilo_budget_port output -min -55 {act_pick_o}
ilo_budget_port output -min -20 {bank_pending_o}
ilo_budget_port output -min -55 {col_pick_o}
ilo_budget_port output -min -35 {enq_rd_ready_o}
ilo_budget_port output -min -35 {enq_scrub_ready_o}
ilo_budget_port output -min -45 {enq_wr_ready_o}
ilo_budget_port output -min -25 {idle_o}
ilo_budget_port output -min -40 {pre_pick_o}
ilo_budget_port output -min -15 {rd_done_line_o}
ilo_budget_port output -min 15 {rd_pending_o}
ilo_budget_port output -min -55 {wr_free_entry_o}
ilo_budget_port output -min -10 {wr_lookup_line_o}
ilo_budget_port output -min 20 {wr_pending_o}
