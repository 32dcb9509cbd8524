# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -min port budgets of ilo_cmd_issue from the whole small build, 0 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {col_pick_i[6]}
ilo_untimed input {col_pick_i[29]}
ilo_untimed input {col_pick_i[34]}
ilo_untimed input {col_pick_i[35]}
ilo_untimed input {col_pick_i[36]}
ilo_untimed input {col_pick_i[37]}
ilo_untimed input {col_pick_i[38]}
ilo_untimed input {col_pick_i[39]}
ilo_untimed input {col_pick_i[40]}
ilo_untimed input {col_pick_i[41]}
ilo_untimed input {col_pick_i[42]}
ilo_untimed input {col_pick_i[43]}
ilo_untimed input {col_pick_i[44]}
ilo_untimed input {col_pick_i[45]}
ilo_untimed input {col_pick_i[46]}
ilo_untimed input {col_pick_i[47]}
ilo_untimed input {col_pick_i[48]}
ilo_untimed input {ref_cmd_i[0]}
ilo_untimed input {ref_cmd_i[1]}
ilo_untimed input {ref_cmd_i[2]}
ilo_untimed input {ref_cmd_i[3]}
ilo_untimed input {ref_cmd_i[4]}
ilo_untimed input {ref_cmd_i[5]}
ilo_untimed input {ref_cmd_i[6]}
ilo_untimed input {ref_cmd_i[7]}
ilo_untimed input {ref_cmd_i[8]}
ilo_untimed input {ref_cmd_i[9]}
ilo_untimed input {ref_cmd_i[10]}
ilo_untimed input {ref_cmd_i[11]}
ilo_untimed input {ref_cmd_i[12]}
ilo_untimed input {ref_cmd_i[13]}
ilo_untimed input {ref_cmd_i[14]}
ilo_untimed input {ref_cmd_i[15]}
ilo_untimed input {ref_cmd_i[16]}
ilo_untimed input {ref_cmd_i[17]}
ilo_untimed input {ref_cmd_i[18]}
ilo_untimed input {ref_cmd_i[19]}
ilo_untimed input {ref_cmd_i[20]}
ilo_untimed input {ref_cmd_i[21]}
ilo_untimed input {ref_cmd_i[22]}
ilo_untimed input {ref_cmd_i[23]}
ilo_untimed input {ref_cmd_i[24]}
ilo_untimed input {ref_cmd_i[25]}
ilo_untimed input {ref_cmd_i[26]}
ilo_untimed input {ref_cmd_i[27]}
ilo_untimed input {ref_cmd_i[28]}
ilo_untimed input {ref_cmd_i[29]}
ilo_untimed input {ref_cmd_i[30]}
ilo_untimed input {ref_cmd_i[31]}
ilo_untimed input {ref_cmd_i[36]}
ilo_untimed input {ref_cmd_i[37]}
ilo_untimed input {ref_cmd_i[41]}
ilo_untimed input {ref_cmd_i[42]}
ilo_untimed input {ref_pre_i[0]}
ilo_untimed input {ref_pre_i[1]}
ilo_untimed input {ref_pre_i[2]}
ilo_untimed input {ref_pre_i[3]}
ilo_untimed input {ref_pre_i[4]}
ilo_untimed input {ref_pre_i[5]}
ilo_untimed input {ref_pre_i[6]}
ilo_untimed input {ref_pre_i[7]}
ilo_untimed input {ref_pre_i[8]}
ilo_untimed input {ref_pre_i[9]}
ilo_untimed input {ref_pre_i[10]}
ilo_untimed input {ref_pre_i[11]}
ilo_untimed input {ref_pre_i[12]}
ilo_untimed input {ref_pre_i[13]}
ilo_untimed input {ref_pre_i[14]}
ilo_untimed input {ref_pre_i[15]}
ilo_untimed input {ref_pre_i[16]}
ilo_untimed input {ref_pre_i[17]}
ilo_untimed input {ref_pre_i[18]}
ilo_untimed input {ref_pre_i[19]}
ilo_untimed input {ref_pre_i[20]}
ilo_untimed input {ref_pre_i[21]}
ilo_untimed input {ref_pre_i[22]}
ilo_untimed input {ref_pre_i[23]}
ilo_untimed input {ref_pre_i[24]}
ilo_untimed input {ref_pre_i[25]}
ilo_untimed input {ref_pre_i[26]}
ilo_untimed input {ref_pre_i[27]}
ilo_untimed input {ref_pre_i[28]}
ilo_untimed input {ref_pre_i[29]}
ilo_untimed input {ref_pre_i[30]}
ilo_untimed input {ref_pre_i[31]}
ilo_untimed input {ref_pre_i[36]}
ilo_untimed input {ref_pre_i[37]}
ilo_untimed input {ref_pre_i[40]}
ilo_untimed input {ref_pre_i[41]}
ilo_untimed input {ref_pre_i[42]}
ilo_untimed input {rty_cmd_i[0]}
ilo_untimed input {rty_cmd_i[42]}
ilo_untimed input {seq_cmd_i[0]}
ilo_untimed input {seq_cmd_i[13]}
ilo_untimed input {seq_cmd_i[14]}
ilo_untimed input {seq_cmd_i[15]}
ilo_untimed input {seq_cmd_i[16]}
ilo_untimed input {seq_cmd_i[17]}
ilo_untimed input {seq_cmd_i[18]}
ilo_untimed input {seq_cmd_i[19]}
ilo_untimed input {seq_cmd_i[20]}
ilo_untimed input {seq_cmd_i[21]}
ilo_untimed input {seq_cmd_i[22]}
ilo_untimed input {seq_cmd_i[23]}
ilo_untimed input {seq_cmd_i[24]}
ilo_untimed input {seq_cmd_i[25]}
ilo_untimed input {seq_cmd_i[26]}
ilo_untimed input {seq_cmd_i[27]}
ilo_untimed input {seq_cmd_i[28]}
ilo_untimed input {seq_cmd_i[29]}
ilo_untimed input {seq_cmd_i[30]}
ilo_untimed input {seq_cmd_i[31]}
ilo_untimed input {seq_cmd_i[32]}
ilo_untimed input {seq_cmd_i[33]}
ilo_untimed input {seq_cmd_i[34]}
ilo_untimed input {seq_cmd_i[35]}
ilo_untimed input {seq_cmd_i[36]}
ilo_untimed input {seq_cmd_i[37]}
ilo_untimed input {seq_cmd_i[42]}
ilo_untimed output {block_o[1]}
ilo_untimed output {block_o[2]}
ilo_untimed output {block_o[3]}
ilo_budget input -min -10 {act_legal_i[0]}
ilo_budget input -min 0 {act_legal_i[1]}
ilo_budget input -min 0 {act_legal_i[2]}
ilo_budget input -min 5 {act_legal_i[3]}
ilo_budget input -min -5 {act_legal_i[4]}
ilo_budget input -min 5 {act_legal_i[5]}
ilo_budget input -min 5 {act_legal_i[6]}
ilo_budget input -min 5 {act_legal_i[7]}
ilo_budget input -min -5 {act_legal_i[8]}
ilo_budget input -min 5 {act_legal_i[9]}
ilo_budget input -min 0 {act_legal_i[10]}
ilo_budget input -min 0 {act_legal_i[11]}
ilo_budget input -min -5 {act_legal_i[12]}
ilo_budget input -min 0 {act_legal_i[13]}
ilo_budget input -min 5 {act_legal_i[14]}
ilo_budget input -min 0 {act_legal_i[15]}
ilo_budget input -min 10 {act_pick_i[0]}
ilo_budget input -min 10 {act_pick_i[1]}
ilo_budget input -min 15 {act_pick_i[2]}
ilo_budget input -min 15 {act_pick_i[3]}
ilo_budget input -min 10 {act_pick_i[4]}
ilo_budget input -min 10 {act_pick_i[5]}
ilo_budget input -min 5 {act_pick_i[6]}
ilo_budget input -min 10 {act_pick_i[7]}
ilo_budget input -min 10 {act_pick_i[8]}
ilo_budget input -min 10 {act_pick_i[9]}
ilo_budget input -min 10 {act_pick_i[10]}
ilo_budget input -min 10 {act_pick_i[11]}
ilo_budget input -min 10 {act_pick_i[12]}
ilo_budget input -min 10 {act_pick_i[13]}
ilo_budget input -min 15 {act_pick_i[14]}
ilo_budget input -min 50 {act_pick_i[15]}
ilo_budget input -min 45 {act_pick_i[16]}
ilo_budget input -min 45 {act_pick_i[17]}
ilo_budget input -min 45 {act_pick_i[18]}
ilo_budget input -min 45 {act_pick_i[19]}
ilo_budget input -min 35 {act_pick_i[20]}
ilo_budget input -min 20 {act_pick_i[21]}
ilo_budget input -min 100 {alert_i}
ilo_budget input -min -15 {bank_act_legal_i[0]}
ilo_budget input -min -10 {bank_act_legal_i[1]}
ilo_budget input -min -5 {bank_act_legal_i[2]}
ilo_budget input -min -5 {bank_act_legal_i[3]}
ilo_budget input -min -15 {bank_act_legal_i[4]}
ilo_budget input -min -10 {bank_act_legal_i[5]}
ilo_budget input -min -15 {bank_act_legal_i[6]}
ilo_budget input -min -5 {bank_act_legal_i[7]}
ilo_budget input -min -20 {bank_act_legal_i[8]}
ilo_budget input -min -15 {bank_act_legal_i[9]}
ilo_budget input -min -20 {bank_act_legal_i[10]}
ilo_budget input -min -15 {bank_act_legal_i[11]}
ilo_budget input -min -20 {bank_act_legal_i[12]}
ilo_budget input -min -15 {bank_act_legal_i[13]}
ilo_budget input -min -5 {bank_act_legal_i[14]}
ilo_budget input -min -5 {bank_act_legal_i[15]}
ilo_budget input -min -15 {bank_col_legal_i[0]}
ilo_budget input -min -5 {bank_col_legal_i[1]}
ilo_budget input -min -5 {bank_col_legal_i[2]}
ilo_budget input -min -10 {bank_col_legal_i[3]}
ilo_budget input -min -5 {bank_col_legal_i[4]}
ilo_budget input -min -15 {bank_col_legal_i[5]}
ilo_budget input -min -10 {bank_col_legal_i[6]}
ilo_budget input -min -10 {bank_col_legal_i[7]}
ilo_budget input -min -10 {bank_col_legal_i[8]}
ilo_budget input -min -10 {bank_col_legal_i[9]}
ilo_budget input -min -15 {bank_col_legal_i[10]}
ilo_budget input -min -5 {bank_col_legal_i[11]}
ilo_budget input -min -5 {bank_col_legal_i[12]}
ilo_budget input -min 0 {bank_col_legal_i[13]}
ilo_budget input -min -10 {bank_col_legal_i[14]}
ilo_budget input -min -10 {bank_col_legal_i[15]}
ilo_budget input -min -15 {bank_pre_legal_i[0]}
ilo_budget input -min -20 {bank_pre_legal_i[1]}
ilo_budget input -min -20 {bank_pre_legal_i[2]}
ilo_budget input -min -20 {bank_pre_legal_i[3]}
ilo_budget input -min -15 {bank_pre_legal_i[4]}
ilo_budget input -min -20 {bank_pre_legal_i[5]}
ilo_budget input -min -20 {bank_pre_legal_i[6]}
ilo_budget input -min -20 {bank_pre_legal_i[7]}
ilo_budget input -min -15 {bank_pre_legal_i[8]}
ilo_budget input -min -20 {bank_pre_legal_i[9]}
ilo_budget input -min -20 {bank_pre_legal_i[10]}
ilo_budget input -min -20 {bank_pre_legal_i[11]}
ilo_budget input -min -20 {bank_pre_legal_i[12]}
ilo_budget input -min -20 {bank_pre_legal_i[13]}
ilo_budget input -min -10 {bank_pre_legal_i[14]}
ilo_budget input -min -20 {bank_pre_legal_i[15]}
ilo_budget input -min 5 {bank_prea_legal_i}
ilo_budget input -min 0 {bank_settled_i}
ilo_budget input -min 0 {clear_legal_i}
ilo_budget input -min 10 {col_pick_i[0]}
ilo_budget input -min 20 {col_pick_i[1]}
ilo_budget input -min 20 {col_pick_i[2]}
ilo_budget input -min 20 {col_pick_i[3]}
ilo_budget input -min 20 {col_pick_i[4]}
ilo_budget input -min 20 {col_pick_i[5]}
ilo_budget input -min 10 {col_pick_i[7]}
ilo_budget input -min 15 {col_pick_i[8]}
ilo_budget input -min 15 {col_pick_i[9]}
ilo_budget input -min 15 {col_pick_i[10]}
ilo_budget input -min 15 {col_pick_i[11]}
ilo_budget input -min 15 {col_pick_i[12]}
ilo_budget input -min 10 {col_pick_i[13]}
ilo_budget input -min 15 {col_pick_i[14]}
ilo_budget input -min 15 {col_pick_i[15]}
ilo_budget input -min 15 {col_pick_i[16]}
ilo_budget input -min 15 {col_pick_i[17]}
ilo_budget input -min 15 {col_pick_i[18]}
ilo_budget input -min 15 {col_pick_i[19]}
ilo_budget input -min 15 {col_pick_i[20]}
ilo_budget input -min 15 {col_pick_i[21]}
ilo_budget input -min 15 {col_pick_i[22]}
ilo_budget input -min 20 {col_pick_i[23]}
ilo_budget input -min 20 {col_pick_i[24]}
ilo_budget input -min 20 {col_pick_i[25]}
ilo_budget input -min 20 {col_pick_i[26]}
ilo_budget input -min 20 {col_pick_i[27]}
ilo_budget input -min 20 {col_pick_i[28]}
ilo_budget input -min 10 {col_pick_i[30]}
ilo_budget input -min 5 {col_pick_i[31]}
ilo_budget input -min 5 {col_pick_i[32]}
ilo_budget input -min 5 {col_pick_i[33]}
ilo_budget input -min 45 {col_pick_i[49]}
ilo_budget input -min 45 {col_pick_i[50]}
ilo_budget input -min 45 {col_pick_i[51]}
ilo_budget input -min 45 {col_pick_i[52]}
ilo_budget input -min 45 {col_pick_i[53]}
ilo_budget input -min 50 {col_pick_i[54]}
ilo_budget input -min 25 {col_pick_i[55]}
ilo_budget input -min 15 {col_pick_i[56]}
ilo_budget input -min 35 {issue_hold_i}
ilo_budget input -min 25 {pre_pick_i[0]}
ilo_budget input -min 25 {pre_pick_i[1]}
ilo_budget input -min 20 {pre_pick_i[2]}
ilo_budget input -min 25 {pre_pick_i[3]}
ilo_budget input -min 35 {pre_pick_i[4]}
ilo_budget input -min 35 {pre_pick_i[5]}
ilo_budget input -min 5 {pre_pick_i[6]}
ilo_budget input -min -10 {quiet_legal_i}
ilo_budget input -min -10 {rd_legal_i[0]}
ilo_budget input -min -5 {rd_legal_i[1]}
ilo_budget input -min -5 {rd_legal_i[2]}
ilo_budget input -min 0 {rd_legal_i[3]}
ilo_budget input -min -10 {rd_legal_i[4]}
ilo_budget input -min 0 {rd_legal_i[5]}
ilo_budget input -min 5 {rd_legal_i[6]}
ilo_budget input -min 0 {rd_legal_i[7]}
ilo_budget input -min -15 {rd_legal_i[8]}
ilo_budget input -min -10 {rd_legal_i[9]}
ilo_budget input -min -10 {rd_legal_i[10]}
ilo_budget input -min -5 {rd_legal_i[11]}
ilo_budget input -min -10 {rd_legal_i[12]}
ilo_budget input -min 0 {rd_legal_i[13]}
ilo_budget input -min 0 {rd_legal_i[14]}
ilo_budget input -min 0 {rd_legal_i[15]}
ilo_budget input -min 5 {recovery_busy_i}
ilo_budget input -min 20 {ref_claim_i[0]}
ilo_budget input -min 20 {ref_claim_i[1]}
ilo_budget input -min 25 {ref_claim_i[2]}
ilo_budget input -min 20 {ref_claim_i[3]}
ilo_budget input -min 20 {ref_claim_i[4]}
ilo_budget input -min 20 {ref_claim_i[5]}
ilo_budget input -min 20 {ref_claim_i[6]}
ilo_budget input -min 20 {ref_claim_i[7]}
ilo_budget input -min 20 {ref_claim_i[8]}
ilo_budget input -min 20 {ref_claim_i[9]}
ilo_budget input -min 20 {ref_claim_i[10]}
ilo_budget input -min 20 {ref_claim_i[11]}
ilo_budget input -min 20 {ref_claim_i[12]}
ilo_budget input -min 20 {ref_claim_i[13]}
ilo_budget input -min 20 {ref_claim_i[14]}
ilo_budget input -min 20 {ref_claim_i[15]}
ilo_budget input -min 5 {ref_cmd_i[32]}
ilo_budget input -min 5 {ref_cmd_i[33]}
ilo_budget input -min 25 {ref_cmd_i[34]}
ilo_budget input -min 15 {ref_cmd_i[35]}
ilo_budget input -min 30 {ref_cmd_i[38]}
ilo_budget input -min 40 {ref_cmd_i[39]}
ilo_budget input -min 60 {ref_cmd_i[40]}
ilo_budget input -min 5 {ref_pre_i[32]}
ilo_budget input -min 10 {ref_pre_i[33]}
ilo_budget input -min 5 {ref_pre_i[34]}
ilo_budget input -min 10 {ref_pre_i[35]}
ilo_budget input -min 25 {ref_pre_i[38]}
ilo_budget input -min 35 {ref_pre_i[39]}
ilo_budget input -min 30 {ref_pre_urgent_i}
ilo_budget input -min 20 {ref_pre_valid_i}
ilo_budget input -min 25 {ref_urgent_i}
ilo_budget input -min 0 {ref_valid_i}
ilo_budget input -min 20 {ref_wait_i}
ilo_budget input -min -5 {refpb_legal_i[0]}
ilo_budget input -min 10 {refpb_legal_i[1]}
ilo_budget input -min 10 {refpb_legal_i[2]}
ilo_budget input -min 15 {refpb_legal_i[3]}
ilo_budget input -min 15 {refpb_legal_i[4]}
ilo_budget input -min 10 {refpb_legal_i[5]}
ilo_budget input -min 10 {refpb_legal_i[6]}
ilo_budget input -min 15 {refpb_legal_i[7]}
ilo_budget input -min 10 {refpb_legal_i[8]}
ilo_budget input -min 10 {refpb_legal_i[9]}
ilo_budget input -min 10 {refpb_legal_i[10]}
ilo_budget input -min 10 {refpb_legal_i[11]}
ilo_budget input -min 5 {refpb_legal_i[12]}
ilo_budget input -min 10 {refpb_legal_i[13]}
ilo_budget input -min 10 {refpb_legal_i[14]}
ilo_budget input -min 15 {refpb_legal_i[15]}
ilo_budget input -min 5 {rty_cmd_i[1]}
ilo_budget input -min 5 {rty_cmd_i[2]}
ilo_budget input -min 5 {rty_cmd_i[3]}
ilo_budget input -min 5 {rty_cmd_i[4]}
ilo_budget input -min 5 {rty_cmd_i[5]}
ilo_budget input -min 10 {rty_cmd_i[6]}
ilo_budget input -min 5 {rty_cmd_i[7]}
ilo_budget input -min 5 {rty_cmd_i[8]}
ilo_budget input -min 10 {rty_cmd_i[9]}
ilo_budget input -min 5 {rty_cmd_i[10]}
ilo_budget input -min 5 {rty_cmd_i[11]}
ilo_budget input -min 0 {rty_cmd_i[12]}
ilo_budget input -min -20 {rty_cmd_i[13]}
ilo_budget input -min -15 {rty_cmd_i[14]}
ilo_budget input -min -15 {rty_cmd_i[15]}
ilo_budget input -min -15 {rty_cmd_i[16]}
ilo_budget input -min -10 {rty_cmd_i[17]}
ilo_budget input -min -25 {rty_cmd_i[18]}
ilo_budget input -min -15 {rty_cmd_i[19]}
ilo_budget input -min -20 {rty_cmd_i[20]}
ilo_budget input -min -20 {rty_cmd_i[21]}
ilo_budget input -min -15 {rty_cmd_i[22]}
ilo_budget input -min -15 {rty_cmd_i[23]}
ilo_budget input -min -20 {rty_cmd_i[24]}
ilo_budget input -min -20 {rty_cmd_i[25]}
ilo_budget input -min -15 {rty_cmd_i[26]}
ilo_budget input -min -20 {rty_cmd_i[27]}
ilo_budget input -min -15 {rty_cmd_i[28]}
ilo_budget input -min -20 {rty_cmd_i[29]}
ilo_budget input -min -20 {rty_cmd_i[30]}
ilo_budget input -min -10 {rty_cmd_i[31]}
ilo_budget input -min -5 {rty_cmd_i[32]}
ilo_budget input -min -5 {rty_cmd_i[33]}
ilo_budget input -min -5 {rty_cmd_i[34]}
ilo_budget input -min -10 {rty_cmd_i[35]}
ilo_budget input -min 5 {rty_cmd_i[36]}
ilo_budget input -min 10 {rty_cmd_i[37]}
ilo_budget input -min 5 {rty_cmd_i[38]}
ilo_budget input -min 5 {rty_cmd_i[39]}
ilo_budget input -min 0 {rty_cmd_i[40]}
ilo_budget input -min 0 {rty_cmd_i[41]}
ilo_budget input -min -5 {rty_col_i[0]}
ilo_budget input -min -5 {rty_col_i[1]}
ilo_budget input -min -5 {rty_col_i[2]}
ilo_budget input -min -5 {rty_col_i[3]}
ilo_budget input -min -5 {rty_col_i[4]}
ilo_budget input -min -5 {rty_col_i[5]}
ilo_budget input -min -5 {rty_col_i[6]}
ilo_budget input -min -5 {rty_col_i[7]}
ilo_budget input -min -5 {rty_col_i[8]}
ilo_budget input -min -5 {rty_col_i[9]}
ilo_budget input -min -5 {rty_col_i[10]}
ilo_budget input -min -5 {rty_col_i[11]}
ilo_budget input -min -5 {rty_col_i[12]}
ilo_budget input -min -5 {rty_col_i[13]}
ilo_budget input -min -5 {rty_col_i[14]}
ilo_budget input -min -5 {rty_col_i[15]}
ilo_budget input -min -5 {rty_col_i[16]}
ilo_budget input -min -5 {rty_col_i[17]}
ilo_budget input -min -5 {rty_col_i[18]}
ilo_budget input -min -5 {rty_col_i[19]}
ilo_budget input -min -5 {rty_col_i[20]}
ilo_budget input -min -5 {rty_col_i[21]}
ilo_budget input -min -5 {rty_col_i[22]}
ilo_budget input -min -5 {rty_col_i[23]}
ilo_budget input -min -5 {rty_col_i[24]}
ilo_budget input -min -5 {rty_col_i[25]}
ilo_budget input -min -5 {rty_col_i[26]}
ilo_budget input -min -5 {rty_col_i[27]}
ilo_budget input -min -5 {rty_col_i[28]}
ilo_budget input -min -5 {rty_col_i[29]}
ilo_budget input -min -5 {rty_col_i[30]}
ilo_budget input -min 5 {rty_col_i[31]}
ilo_budget input -min 55 {rty_valid_i}
ilo_budget input -min 20 {seq_cmd_i[1]}
ilo_budget input -min 20 {seq_cmd_i[2]}
ilo_budget input -min 30 {seq_cmd_i[3]}
ilo_budget input -min 30 {seq_cmd_i[4]}
ilo_budget input -min 30 {seq_cmd_i[5]}
ilo_budget input -min 20 {seq_cmd_i[6]}
ilo_budget input -min 30 {seq_cmd_i[7]}
ilo_budget input -min 20 {seq_cmd_i[8]}
ilo_budget input -min 15 {seq_cmd_i[9]}
ilo_budget input -min 20 {seq_cmd_i[10]}
ilo_budget input -min 20 {seq_cmd_i[11]}
ilo_budget input -min 15 {seq_cmd_i[12]}
ilo_budget input -min 50 {seq_cmd_i[38]}
ilo_budget input -min 35 {seq_cmd_i[39]}
ilo_budget input -min 50 {seq_cmd_i[40]}
ilo_budget input -min 40 {seq_cmd_i[41]}
ilo_budget input -min 55 {seq_valid_i}
ilo_budget input -min 15 {win_room_i}
ilo_budget input -min -5 {wr_legal_i[0]}
ilo_budget input -min 0 {wr_legal_i[1]}
ilo_budget input -min 0 {wr_legal_i[2]}
ilo_budget input -min 5 {wr_legal_i[3]}
ilo_budget input -min -5 {wr_legal_i[4]}
ilo_budget input -min 5 {wr_legal_i[5]}
ilo_budget input -min 0 {wr_legal_i[6]}
ilo_budget input -min 5 {wr_legal_i[7]}
ilo_budget input -min -5 {wr_legal_i[8]}
ilo_budget input -min 5 {wr_legal_i[9]}
ilo_budget input -min 5 {wr_legal_i[10]}
ilo_budget input -min 10 {wr_legal_i[11]}
ilo_budget input -min 0 {wr_legal_i[12]}
ilo_budget input -min 15 {wr_legal_i[13]}
ilo_budget input -min 5 {wr_legal_i[14]}
ilo_budget input -min 10 {wr_legal_i[15]}
ilo_budget output -min 10 {act_gnt_o}
ilo_budget output -min 25 {block_o[0]}
ilo_budget output -min -20 {block_o[4]}
ilo_budget output -min -40 {block_o[5]}
ilo_budget output -min 10 {block_o[6]}
ilo_budget output -min -40 {col_gnt_o}
ilo_budget output -min -5 {col_issue_o[0]}
ilo_budget output -min -10 {col_issue_o[1]}
ilo_budget output -min -10 {col_issue_o[2]}
ilo_budget output -min -5 {col_issue_o[3]}
ilo_budget output -min -5 {col_issue_o[4]}
ilo_budget output -min -10 {col_issue_o[5]}
ilo_budget output -min -5 {col_issue_o[6]}
ilo_budget output -min -10 {col_issue_o[7]}
ilo_budget output -min -10 {col_issue_o[8]}
ilo_budget output -min -10 {col_issue_o[9]}
ilo_budget output -min -10 {col_issue_o[10]}
ilo_budget output -min -10 {col_issue_o[11]}
ilo_budget output -min -10 {col_issue_o[12]}
ilo_budget output -min -10 {col_issue_o[13]}
ilo_budget output -min -10 {col_issue_o[14]}
ilo_budget output -min -10 {col_issue_o[15]}
ilo_budget output -min -10 {col_issue_o[16]}
ilo_budget output -min -10 {col_issue_o[17]}
ilo_budget output -min -10 {col_issue_o[18]}
ilo_budget output -min -10 {col_issue_o[19]}
ilo_budget output -min -10 {col_issue_o[20]}
ilo_budget output -min -10 {col_issue_o[21]}
ilo_budget output -min -10 {col_issue_o[22]}
ilo_budget output -min -10 {col_issue_o[23]}
ilo_budget output -min -10 {col_issue_o[24]}
ilo_budget output -min -10 {col_issue_o[25]}
ilo_budget output -min -5 {col_issue_o[26]}
ilo_budget output -min -5 {col_issue_o[27]}
ilo_budget output -min -10 {col_issue_o[28]}
ilo_budget output -min -10 {col_issue_o[29]}
ilo_budget output -min -35 {col_issue_o[30]}
ilo_budget output -min -35 {col_issue_o[31]}
ilo_budget output -min -15 {pre_gnt_o}
ilo_budget output -min -35 {ref_gnt_o}
ilo_budget output -min -35 {ref_pre_gnt_o}
ilo_budget output -min -35 {rty_gnt_o}
ilo_budget output -min -40 {seq_gnt_o}
ilo_budget output -min -50 {slots_o[0]}
ilo_budget output -min -50 {slots_o[1]}
ilo_budget output -min -50 {slots_o[2]}
ilo_budget output -min -50 {slots_o[3]}
ilo_budget output -min -50 {slots_o[4]}
ilo_budget output -min -50 {slots_o[5]}
ilo_budget output -min -50 {slots_o[6]}
ilo_budget output -min -50 {slots_o[7]}
ilo_budget output -min -50 {slots_o[8]}
ilo_budget output -min -50 {slots_o[9]}
ilo_budget output -min -50 {slots_o[10]}
ilo_budget output -min -50 {slots_o[11]}
ilo_budget output -min -50 {slots_o[12]}
ilo_budget output -min -50 {slots_o[13]}
ilo_budget output -min -50 {slots_o[14]}
ilo_budget output -min -50 {slots_o[15]}
ilo_budget output -min -50 {slots_o[16]}
ilo_budget output -min -50 {slots_o[17]}
ilo_budget output -min -50 {slots_o[18]}
ilo_budget output -min -50 {slots_o[19]}
ilo_budget output -min -50 {slots_o[20]}
ilo_budget output -min -50 {slots_o[21]}
ilo_budget output -min -50 {slots_o[22]}
ilo_budget output -min -50 {slots_o[23]}
ilo_budget output -min -50 {slots_o[24]}
ilo_budget output -min -50 {slots_o[25]}
ilo_budget output -min -50 {slots_o[26]}
ilo_budget output -min -50 {slots_o[27]}
ilo_budget output -min -50 {slots_o[28]}
ilo_budget output -min -50 {slots_o[29]}
ilo_budget output -min -50 {slots_o[30]}
ilo_budget output -min -50 {slots_o[31]}
ilo_budget output -min -80 {slots_o[32]}
ilo_budget output -min -70 {slots_o[33]}
ilo_budget output -min -85 {slots_o[34]}
ilo_budget output -min -80 {slots_o[35]}
ilo_budget output -min -65 {slots_o[36]}
ilo_budget output -min -65 {slots_o[37]}
ilo_budget output -min -60 {slots_o[38]}
ilo_budget output -min -65 {slots_o[39]}
ilo_budget output -min -60 {slots_o[40]}
ilo_budget output -min -60 {slots_o[41]}
ilo_budget output -min -65 {slots_o[42]}
ilo_budget output -min -50 {slots_o[43]}
ilo_budget output -min -50 {slots_o[44]}
ilo_budget output -min -50 {slots_o[45]}
ilo_budget output -min -50 {slots_o[46]}
ilo_budget output -min -50 {slots_o[47]}
ilo_budget output -min -50 {slots_o[48]}
ilo_budget output -min -50 {slots_o[49]}
ilo_budget output -min -50 {slots_o[50]}
ilo_budget output -min -50 {slots_o[51]}
ilo_budget output -min -50 {slots_o[52]}
ilo_budget output -min -50 {slots_o[53]}
ilo_budget output -min -50 {slots_o[54]}
ilo_budget output -min -50 {slots_o[55]}
ilo_budget output -min -50 {slots_o[56]}
ilo_budget output -min -50 {slots_o[57]}
ilo_budget output -min -50 {slots_o[58]}
ilo_budget output -min -50 {slots_o[59]}
ilo_budget output -min -60 {slots_o[60]}
ilo_budget output -min -60 {slots_o[61]}
ilo_budget output -min -60 {slots_o[62]}
ilo_budget output -min -60 {slots_o[63]}
ilo_budget output -min -60 {slots_o[64]}
ilo_budget output -min -60 {slots_o[65]}
ilo_budget output -min -60 {slots_o[66]}
ilo_budget output -min -60 {slots_o[67]}
ilo_budget output -min -60 {slots_o[68]}
ilo_budget output -min -60 {slots_o[69]}
ilo_budget output -min -60 {slots_o[70]}
ilo_budget output -min -60 {slots_o[71]}
ilo_budget output -min -60 {slots_o[72]}
ilo_budget output -min -60 {slots_o[73]}
ilo_budget output -min -60 {slots_o[74]}
ilo_budget output -min -75 {slots_o[75]}
ilo_budget output -min -70 {slots_o[76]}
ilo_budget output -min -90 {slots_o[77]}
ilo_budget output -min -85 {slots_o[78]}
ilo_budget output -min -70 {slots_o[79]}
ilo_budget output -min -70 {slots_o[80]}
ilo_budget output -min -60 {slots_o[81]}
ilo_budget output -min -60 {slots_o[82]}
ilo_budget output -min -60 {slots_o[83]}
ilo_budget output -min -60 {slots_o[84]}
ilo_budget output -min -75 {slots_o[85]}
ilo_budget output -min -55 {slots_o[86]}
ilo_budget output -min -50 {slots_o[87]}
ilo_budget output -min -50 {slots_o[88]}
ilo_budget output -min -50 {slots_o[89]}
ilo_budget output -min -50 {slots_o[90]}
ilo_budget output -min -50 {slots_o[91]}
ilo_budget output -min -50 {slots_o[92]}
ilo_budget output -min -50 {slots_o[93]}
ilo_budget output -min -50 {slots_o[94]}
ilo_budget output -min -50 {slots_o[95]}
ilo_budget output -min -50 {slots_o[96]}
ilo_budget output -min -50 {slots_o[97]}
ilo_budget output -min -50 {slots_o[98]}
ilo_budget output -min -55 {slots_o[99]}
ilo_budget output -min -55 {slots_o[100]}
ilo_budget output -min -55 {slots_o[101]}
ilo_budget output -min -55 {slots_o[102]}
ilo_budget output -min -50 {slots_o[103]}
ilo_budget output -min -50 {slots_o[104]}
ilo_budget output -min -50 {slots_o[105]}
ilo_budget output -min -50 {slots_o[106]}
ilo_budget output -min -50 {slots_o[107]}
ilo_budget output -min -50 {slots_o[108]}
ilo_budget output -min -50 {slots_o[109]}
ilo_budget output -min -50 {slots_o[110]}
ilo_budget output -min -50 {slots_o[111]}
ilo_budget output -min -50 {slots_o[112]}
ilo_budget output -min -50 {slots_o[113]}
ilo_budget output -min -50 {slots_o[114]}
ilo_budget output -min -50 {slots_o[115]}
ilo_budget output -min -50 {slots_o[116]}
ilo_budget output -min -50 {slots_o[117]}
ilo_budget output -min -70 {slots_o[118]}
ilo_budget output -min -75 {slots_o[119]}
ilo_budget output -min -70 {slots_o[120]}
ilo_budget output -min -70 {slots_o[121]}
ilo_budget output -min -60 {slots_o[122]}
ilo_budget output -min -60 {slots_o[123]}
ilo_budget output -min -65 {slots_o[124]}
ilo_budget output -min -60 {slots_o[125]}
ilo_budget output -min -65 {slots_o[126]}
ilo_budget output -min -60 {slots_o[127]}
ilo_budget output -min -65 {slots_o[128]}
ilo_budget output -min -55 {slots_o[129]}
ilo_budget output -min -55 {slots_o[130]}
ilo_budget output -min -55 {slots_o[131]}
ilo_budget output -min -55 {slots_o[132]}
ilo_budget output -min -55 {slots_o[133]}
ilo_budget output -min -55 {slots_o[134]}
ilo_budget output -min -55 {slots_o[135]}
ilo_budget output -min -55 {slots_o[136]}
ilo_budget output -min -55 {slots_o[137]}
ilo_budget output -min -55 {slots_o[138]}
ilo_budget output -min -55 {slots_o[139]}
ilo_budget output -min -55 {slots_o[140]}
ilo_budget output -min -55 {slots_o[141]}
ilo_budget output -min -50 {slots_o[142]}
ilo_budget output -min -50 {slots_o[143]}
ilo_budget output -min -50 {slots_o[144]}
ilo_budget output -min -50 {slots_o[145]}
ilo_budget output -min -50 {slots_o[146]}
ilo_budget output -min -50 {slots_o[147]}
ilo_budget output -min -50 {slots_o[148]}
ilo_budget output -min -50 {slots_o[149]}
ilo_budget output -min -50 {slots_o[150]}
ilo_budget output -min -50 {slots_o[151]}
ilo_budget output -min -50 {slots_o[152]}
ilo_budget output -min -50 {slots_o[153]}
ilo_budget output -min -50 {slots_o[154]}
ilo_budget output -min -50 {slots_o[155]}
ilo_budget output -min -50 {slots_o[156]}
ilo_budget output -min -50 {slots_o[157]}
ilo_budget output -min -50 {slots_o[158]}
ilo_budget output -min -50 {slots_o[159]}
ilo_budget output -min -50 {slots_o[160]}
ilo_budget output -min -80 {slots_o[161]}
ilo_budget output -min -75 {slots_o[162]}
ilo_budget output -min -70 {slots_o[163]}
ilo_budget output -min -75 {slots_o[164]}
ilo_budget output -min -70 {slots_o[165]}
ilo_budget output -min -65 {slots_o[166]}
ilo_budget output -min -60 {slots_o[167]}
ilo_budget output -min -65 {slots_o[168]}
ilo_budget output -min -65 {slots_o[169]}
ilo_budget output -min -60 {slots_o[170]}
ilo_budget output -min -65 {slots_o[171]}
