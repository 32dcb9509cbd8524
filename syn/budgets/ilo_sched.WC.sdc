# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -max port budgets of ilo_sched from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {act_gnt_i}
ilo_untimed input {col_issue_i}
ilo_budget_port input -max 1525 {act_ok_i}
ilo_budget_port input -max 470 {bank_open_i}
ilo_budget_port input -max 510 {bank_row_i}
ilo_budget_port input -max 455 {block_i}
ilo_budget_port input -max 1340 {cfg_i}
ilo_budget_port input -max 2110 {col_gnt_i}
ilo_budget_port input -max 2140 {enq_i}
ilo_budget_port input -max 1115 {enq_valid_i}
ilo_budget_port input -max 625 {hold_i}
ilo_budget_port input -max 1015 {idle_expired_i}
ilo_budget_port input -max 1040 {merge_done_i}
ilo_budget_port input -max 2145 {pre_gnt_i}
ilo_budget_port input -max 1490 {pre_ok_i}
ilo_budget_port input -max 1545 {rd_done_i}
ilo_budget_port input -max 1925 {rd_ok_i}
ilo_budget_port input -max 1225 {ref_block_i}
ilo_budget_port input -max 1285 {ref_claim_i}
ilo_budget_port input -max 1005 {slot_hold_i}
ilo_budget_port input -max 1165 {slots_i}
ilo_budget_port input -max 600 {wr_confirm_i}
ilo_budget_port input -max 705 {wr_lookup_i}
ilo_budget_port input -max 1940 {wr_ok_i}
ilo_budget_port input -max 720 {wr_pick_hold_i}
ilo_budget_port output -max 780 {act_pick_o}
ilo_budget_port output -max 1290 {bank_pending_o}
ilo_budget_port output -max 775 {col_pick_o}
ilo_budget_port output -max 2220 {enq_rd_ready_o}
ilo_budget_port output -max 2220 {enq_scrub_ready_o}
ilo_budget_port output -max 2215 {enq_wr_ready_o}
ilo_budget_port output -max 2075 {idle_o}
ilo_budget_port output -max 775 {pre_pick_o}
ilo_budget_port output -max 295 {rd_done_line_o}
ilo_budget_port output -max 270 {rd_pending_o}
ilo_budget_port output -max 1900 {wr_free_entry_o}
ilo_budget_port output -max 275 {wr_lookup_line_o}
ilo_budget_port output -max 340 {wr_pending_o}
