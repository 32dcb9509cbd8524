# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -max port budgets of ilo_sched from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {act_gnt_i}
ilo_untimed input {col_issue_i}
ilo_budget_port input -max 730 {act_ok_i}
ilo_budget_port input -max 155 {bank_open_i}
ilo_budget_port input -max 140 {bank_row_i}
ilo_budget_port input -max 200 {block_i}
ilo_budget_port input -max 185 {cfg_i}
ilo_budget_port input -max 1335 {col_gnt_i}
ilo_budget_port input -max 665 {enq_i}
ilo_budget_port input -max 475 {enq_valid_i}
ilo_budget_port input -max 350 {hold_i}
ilo_budget_port input -max 260 {idle_expired_i}
ilo_budget_port input -max 175 {merge_done_i}
ilo_budget_port input -max 1415 {pre_gnt_i}
ilo_budget_port input -max 750 {pre_ok_i}
ilo_budget_port input -max 805 {rd_done_i}
ilo_budget_port input -max 745 {rd_ok_i}
ilo_budget_port input -max 545 {ref_block_i}
ilo_budget_port input -max 600 {ref_claim_i}
ilo_budget_port input -max 520 {slot_hold_i}
ilo_budget_port input -max 300 {slots_i}
ilo_budget_port input -max 170 {wr_confirm_i}
ilo_budget_port input -max 140 {wr_lookup_i}
ilo_budget_port input -max 745 {wr_ok_i}
ilo_budget_port input -max 380 {wr_pick_hold_i}
ilo_budget_port output -max 550 {act_pick_o}
ilo_budget_port output -max 125 {bank_pending_o}
ilo_budget_port output -max 560 {col_pick_o}
ilo_budget_port output -max 1380 {enq_rd_ready_o}
ilo_budget_port output -max 1380 {enq_scrub_ready_o}
ilo_budget_port output -max 1365 {enq_wr_ready_o}
ilo_budget_port output -max 1310 {idle_o}
ilo_budget_port output -max 540 {pre_pick_o}
ilo_budget_port output -max 105 {rd_done_line_o}
ilo_budget_port output -max 270 {rd_pending_o}
ilo_budget_port output -max 475 {wr_free_entry_o}
ilo_budget_port output -max 90 {wr_lookup_line_o}
ilo_budget_port output -max 335 {wr_pending_o}
