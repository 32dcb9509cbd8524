# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -min port budgets of ilo_sched from the whole small build, 0 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {act_gnt_i}
ilo_untimed input {col_issue_i}
ilo_budget_port input -min -10 {act_ok_i}
ilo_budget_port input -min -30 {bank_open_i}
ilo_budget_port input -min -55 {bank_row_i}
ilo_budget_port input -min -30 {block_i}
ilo_budget_port input -min -20 {cfg_i}
ilo_budget_port input -min 35 {col_gnt_i}
ilo_budget_port input -min -40 {enq_i}
ilo_budget_port input -min -10 {enq_valid_i}
ilo_budget_port input -min 30 {hold_i}
ilo_budget_port input -min -5 {idle_expired_i}
ilo_budget_port input -min -5 {merge_done_i}
ilo_budget_port input -min -5 {pre_gnt_i}
ilo_budget_port input -min -40 {pre_ok_i}
ilo_budget_port input -min -15 {rd_done_i}
ilo_budget_port input -min -25 {rd_ok_i}
ilo_budget_port input -min -25 {ref_block_i}
ilo_budget_port input -min -30 {ref_claim_i}
ilo_budget_port input -min -50 {slot_hold_i}
ilo_budget_port input -min -20 {slots_i}
ilo_budget_port input -min -25 {timing_i}
ilo_budget_port input -min -5 {wr_confirm_i}
ilo_budget_port input -min 10 {wr_lookup_i}
ilo_budget_port input -min -25 {wr_ok_i}
ilo_budget_port input -min -10 {wr_pick_hold_i}
ilo_budget_port output -min -60 {act_pick_o}
ilo_budget_port output -min -20 {bank_pending_o}
ilo_budget_port output -min -50 {col_pick_o}
ilo_budget_port output -min -35 {enq_rd_ready_o}
ilo_budget_port output -min -35 {enq_scrub_ready_o}
ilo_budget_port output -min -35 {enq_wr_ready_o}
ilo_budget_port output -min -25 {idle_o}
ilo_budget_port output -min -45 {pre_pick_o}
ilo_budget_port output -min -15 {rd_done_line_o}
ilo_budget_port output -min 20 {rd_pending_o}
ilo_budget_port output -min -65 {wr_free_entry_o}
ilo_budget_port output -min -10 {wr_lookup_line_o}
ilo_budget_port output -min 25 {wr_pending_o}
