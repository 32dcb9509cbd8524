# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -max port budgets of ilo_sched from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {act_gnt_i}
ilo_untimed input {col_issue_i}
ilo_budget_port input -max 1565 {act_ok_i}
ilo_budget_port input -max 480 {bank_open_i}
ilo_budget_port input -max 550 {bank_row_i}
ilo_budget_port input -max 495 {block_i}
ilo_budget_port input -max 1455 {cfg_i}
ilo_budget_port input -max 1975 {col_gnt_i}
ilo_budget_port input -max 2135 {enq_i}
ilo_budget_port input -max 1050 {enq_valid_i}
ilo_budget_port input -max 635 {hold_i}
ilo_budget_port input -max 1020 {idle_expired_i}
ilo_budget_port input -max 1065 {merge_done_i}
ilo_budget_port input -max 2185 {pre_gnt_i}
ilo_budget_port input -max 1540 {pre_ok_i}
ilo_budget_port input -max 1525 {rd_done_i}
ilo_budget_port input -max 1945 {rd_ok_i}
ilo_budget_port input -max 1240 {ref_block_i}
ilo_budget_port input -max 1330 {ref_claim_i}
ilo_budget_port input -max 1085 {slot_hold_i}
ilo_budget_port input -max 1020 {slots_i}
ilo_budget_port input -max 820 {timing_i}
ilo_budget_port input -max 595 {wr_confirm_i}
ilo_budget_port input -max 705 {wr_lookup_i}
ilo_budget_port input -max 1945 {wr_ok_i}
ilo_budget_port input -max 695 {wr_pick_hold_i}
ilo_budget_port output -max 760 {act_pick_o}
ilo_budget_port output -max 1290 {bank_pending_o}
ilo_budget_port output -max 775 {col_pick_o}
ilo_budget_port output -max 2220 {enq_rd_ready_o}
ilo_budget_port output -max 2220 {enq_scrub_ready_o}
ilo_budget_port output -max 2210 {enq_wr_ready_o}
ilo_budget_port output -max 2075 {idle_o}
ilo_budget_port output -max 685 {pre_pick_o}
ilo_budget_port output -max 250 {rd_done_line_o}
ilo_budget_port output -max 285 {rd_pending_o}
ilo_budget_port output -max 1855 {wr_free_entry_o}
ilo_budget_port output -max 235 {wr_lookup_line_o}
ilo_budget_port output -max 355 {wr_pending_o}
