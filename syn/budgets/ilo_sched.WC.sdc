# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -max port budgets of ilo_sched from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {act_gnt_i}
ilo_untimed input {col_issue_i}
ilo_budget_port input -max 1555 {act_ok_i}
ilo_budget_port input -max 440 {bank_open_i}
ilo_budget_port input -max 535 {bank_row_i}
ilo_budget_port input -max 520 {block_i}
ilo_budget_port input -max 1455 {cfg_i}
ilo_budget_port input -max 1975 {col_gnt_i}
ilo_budget_port input -max 1380 {enq_grant_i}
ilo_budget_port input -max 1275 {enq_i}
ilo_budget_port input -max 620 {hold_i}
ilo_budget_port input -max 990 {idle_expired_i}
ilo_budget_port input -max 1005 {merge_done_i}
ilo_budget_port input -max 2165 {pre_gnt_i}
ilo_budget_port input -max 1480 {pre_ok_i}
ilo_budget_port input -max 1535 {rd_done_i}
ilo_budget_port input -max 1930 {rd_ok_i}
ilo_budget_port input -max 1190 {ref_block_i}
ilo_budget_port input -max 1305 {ref_claim_i}
ilo_budget_port input -max 1035 {slot_hold_i}
ilo_budget_port input -max 1025 {slots_i}
ilo_budget_port input -max 785 {timing_i}
ilo_budget_port input -max 605 {wr_confirm_i}
ilo_budget_port input -max 655 {wr_lookup_i}
ilo_budget_port input -max 1935 {wr_ok_i}
ilo_budget_port input -max 770 {wr_pick_hold_i}
ilo_budget_port output -max 715 {act_pick_o}
ilo_budget_port output -max 1140 {bank_pending_o}
ilo_budget_port output -max 765 {col_pick_o}
ilo_budget_port output -max 2205 {enq_rd_ready_o}
ilo_budget_port output -max 2225 {enq_scrub_ready_o}
ilo_budget_port output -max 2175 {enq_wr_ready_o}
ilo_budget_port output -max 2080 {idle_o}
ilo_budget_port output -max 780 {pre_pick_o}
ilo_budget_port output -max 260 {rd_done_line_o}
ilo_budget_port output -max 285 {rd_pending_o}
ilo_budget_port output -max 2000 {wr_free_entry_o}
ilo_budget_port output -max 195 {wr_lookup_line_o}
ilo_budget_port output -max 325 {wr_pending_o}
