# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -max port budgets of ilo_sched from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {act_gnt_i}
ilo_untimed input {col_issue_i}
ilo_budget_port input -max 1430 {act_ok_i}
ilo_budget_port input -max 480 {bank_open_i}
ilo_budget_port input -max 515 {bank_row_i}
ilo_budget_port input -max 550 {block_i}
ilo_budget_port input -max 1290 {cfg_i}
ilo_budget_port input -max 2095 {col_gnt_i}
ilo_budget_port input -max 2065 {enq_i}
ilo_budget_port input -max 1065 {enq_valid_i}
ilo_budget_port input -max 790 {hold_i}
ilo_budget_port input -max 1010 {idle_expired_i}
ilo_budget_port input -max 1020 {merge_done_i}
ilo_budget_port input -max 2150 {pre_gnt_i}
ilo_budget_port input -max 1335 {pre_ok_i}
ilo_budget_port input -max 1450 {rd_done_i}
ilo_budget_port input -max 1800 {rd_ok_i}
ilo_budget_port input -max 1225 {ref_block_i}
ilo_budget_port input -max 1190 {ref_claim_i}
ilo_budget_port input -max 1010 {slot_hold_i}
ilo_budget_port input -max 1130 {slots_i}
ilo_budget_port input -max 610 {wr_confirm_i}
ilo_budget_port input -max 845 {wr_lookup_i}
ilo_budget_port input -max 1815 {wr_ok_i}
ilo_budget_port input -max 730 {wr_pick_hold_i}
ilo_budget_port output -max 790 {act_pick_o}
ilo_budget_port output -max 1245 {bank_pending_o}
ilo_budget_port output -max 715 {col_pick_o}
ilo_budget_port output -max 2270 {enq_rd_ready_o}
ilo_budget_port output -max 2270 {enq_scrub_ready_o}
ilo_budget_port output -max 2265 {enq_wr_ready_o}
ilo_budget_port output -max 2085 {idle_o}
ilo_budget_port output -max 730 {pre_pick_o}
ilo_budget_port output -max 365 {rd_done_line_o}
ilo_budget_port output -max 250 {rd_pending_o}
ilo_budget_port output -max 1815 {wr_free_entry_o}
ilo_budget_port output -max 365 {wr_lookup_line_o}
ilo_budget_port output -max 375 {wr_pending_o}
