# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -min port budgets of ilo_sched from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {act_gnt_i}
ilo_untimed input {col_issue_i}
ilo_budget_port input -min 50 {act_ok_i}
ilo_budget_port input -min 20 {bank_open_i}
ilo_budget_port input -min 15 {bank_row_i}
ilo_budget_port input -min 20 {block_i}
ilo_budget_port input -min 15 {cfg_i}
ilo_budget_port input -min 100 {col_gnt_i}
ilo_budget_port input -min 35 {enq_i}
ilo_budget_port input -min 50 {enq_valid_i}
ilo_budget_port input -min 40 {hold_i}
ilo_budget_port input -min 25 {idle_expired_i}
ilo_budget_port input -min 15 {merge_done_i}
ilo_budget_port input -min 65 {pre_gnt_i}
ilo_budget_port input -min 45 {pre_ok_i}
ilo_budget_port input -min 20 {rd_done_i}
ilo_budget_port input -min 60 {rd_ok_i}
ilo_budget_port input -min 40 {ref_block_i}
ilo_budget_port input -min 50 {ref_claim_i}
ilo_budget_port input -min 45 {slot_hold_i}
ilo_budget_port input -min 30 {slots_i}
ilo_budget_port input -min 20 {wr_confirm_i}
ilo_budget_port input -min 10 {wr_lookup_i}
ilo_budget_port input -min 60 {wr_ok_i}
ilo_budget_port input -min 15 {wr_pick_hold_i}
ilo_budget_port output -min -5 {act_pick_o}
ilo_budget_port output -min -20 {bank_pending_o}
ilo_budget_port output -min -25 {col_pick_o}
ilo_budget_port output -min 5 {enq_rd_ready_o}
ilo_budget_port output -min 0 {enq_scrub_ready_o}
ilo_budget_port output -min 10 {enq_wr_ready_o}
ilo_budget_port output -min 0 {idle_o}
ilo_budget_port output -min -5 {pre_pick_o}
ilo_budget_port output -min -25 {rd_done_line_o}
ilo_budget_port output -min -10 {rd_pending_o}
ilo_budget_port output -min -15 {wr_free_entry_o}
ilo_budget_port output -min -25 {wr_lookup_line_o}
ilo_budget_port output -min 0 {wr_pending_o}
