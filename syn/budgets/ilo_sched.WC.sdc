# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -max port budgets of ilo_sched from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {act_gnt_i}
ilo_untimed input {col_issue_i}
ilo_budget_port input -max 1520 {act_ok_i}
ilo_budget_port input -max 485 {bank_open_i}
ilo_budget_port input -max 520 {bank_row_i}
ilo_budget_port input -max 500 {block_i}
ilo_budget_port input -max 1375 {cfg_i}
ilo_budget_port input -max 1925 {col_gnt_i}
ilo_budget_port input -max 2120 {enq_i}
ilo_budget_port input -max 1065 {enq_valid_i}
ilo_budget_port input -max 660 {hold_i}
ilo_budget_port input -max 1035 {idle_expired_i}
ilo_budget_port input -max 1060 {merge_done_i}
ilo_budget_port input -max 2185 {pre_gnt_i}
ilo_budget_port input -max 1505 {pre_ok_i}
ilo_budget_port input -max 1530 {rd_done_i}
ilo_budget_port input -max 1930 {rd_ok_i}
ilo_budget_port input -max 1210 {ref_block_i}
ilo_budget_port input -max 1335 {ref_claim_i}
ilo_budget_port input -max 1110 {slot_hold_i}
ilo_budget_port input -max 1050 {slots_i}
ilo_budget_port input -max 720 {timing_i}
ilo_budget_port input -max 575 {wr_confirm_i}
ilo_budget_port input -max 655 {wr_lookup_i}
ilo_budget_port input -max 1940 {wr_ok_i}
ilo_budget_port input -max 690 {wr_pick_hold_i}
ilo_budget_port output -max 765 {act_pick_o}
ilo_budget_port output -max 1080 {bank_pending_o}
ilo_budget_port output -max 800 {col_pick_o}
ilo_budget_port output -max 2220 {enq_rd_ready_o}
ilo_budget_port output -max 2215 {enq_scrub_ready_o}
ilo_budget_port output -max 2220 {enq_wr_ready_o}
ilo_budget_port output -max 2080 {idle_o}
ilo_budget_port output -max 685 {pre_pick_o}
ilo_budget_port output -max 260 {rd_done_line_o}
ilo_budget_port output -max 285 {rd_pending_o}
ilo_budget_port output -max 1895 {wr_free_entry_o}
ilo_budget_port output -max 180 {wr_lookup_line_o}
ilo_budget_port output -max 340 {wr_pending_o}
