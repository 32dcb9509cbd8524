# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -max port budgets of ilo_sched from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {act_gnt_i}
ilo_untimed input {col_issue_i}
ilo_budget_port input -max 1535 {act_ok_i}
ilo_budget_port input -max 475 {bank_open_i}
ilo_budget_port input -max 505 {bank_row_i}
ilo_budget_port input -max 455 {block_i}
ilo_budget_port input -max 1290 {cfg_i}
ilo_budget_port input -max 2115 {col_gnt_i}
ilo_budget_port input -max 2140 {enq_i}
ilo_budget_port input -max 1105 {enq_valid_i}
ilo_budget_port input -max 625 {hold_i}
ilo_budget_port input -max 1015 {idle_expired_i}
ilo_budget_port input -max 1020 {merge_done_i}
ilo_budget_port input -max 2155 {pre_gnt_i}
ilo_budget_port input -max 1495 {pre_ok_i}
ilo_budget_port input -max 1545 {rd_done_i}
ilo_budget_port input -max 1915 {rd_ok_i}
ilo_budget_port input -max 1230 {ref_block_i}
ilo_budget_port input -max 1300 {ref_claim_i}
ilo_budget_port input -max 925 {slot_hold_i}
ilo_budget_port input -max 1145 {slots_i}
ilo_budget_port input -max 610 {wr_confirm_i}
ilo_budget_port input -max 705 {wr_lookup_i}
ilo_budget_port input -max 1930 {wr_ok_i}
ilo_budget_port input -max 720 {wr_pick_hold_i}
ilo_budget_port output -max 790 {act_pick_o}
ilo_budget_port output -max 1290 {bank_pending_o}
ilo_budget_port output -max 780 {col_pick_o}
ilo_budget_port output -max 2220 {enq_rd_ready_o}
ilo_budget_port output -max 2220 {enq_scrub_ready_o}
ilo_budget_port output -max 2215 {enq_wr_ready_o}
ilo_budget_port output -max 2075 {idle_o}
ilo_budget_port output -max 775 {pre_pick_o}
ilo_budget_port output -max 295 {rd_done_line_o}
ilo_budget_port output -max 270 {rd_pending_o}
ilo_budget_port output -max 1885 {wr_free_entry_o}
ilo_budget_port output -max 275 {wr_lookup_line_o}
ilo_budget_port output -max 340 {wr_pending_o}
