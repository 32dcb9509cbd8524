# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -max port budgets of ilo_cmd_issue from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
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
ilo_budget input -max 1005 {act_legal_i[0]}
ilo_budget input -max 1055 {act_legal_i[1]}
ilo_budget input -max 1050 {act_legal_i[2]}
ilo_budget input -max 1060 {act_legal_i[3]}
ilo_budget input -max 1030 {act_legal_i[4]}
ilo_budget input -max 1065 {act_legal_i[5]}
ilo_budget input -max 1070 {act_legal_i[6]}
ilo_budget input -max 1065 {act_legal_i[7]}
ilo_budget input -max 980 {act_legal_i[8]}
ilo_budget input -max 1060 {act_legal_i[9]}
ilo_budget input -max 1055 {act_legal_i[10]}
ilo_budget input -max 1050 {act_legal_i[11]}
ilo_budget input -max 1020 {act_legal_i[12]}
ilo_budget input -max 1065 {act_legal_i[13]}
ilo_budget input -max 1060 {act_legal_i[14]}
ilo_budget input -max 1050 {act_legal_i[15]}
ilo_budget input -max 2020 {act_pick_i[0]}
ilo_budget input -max 2020 {act_pick_i[1]}
ilo_budget input -max 2020 {act_pick_i[2]}
ilo_budget input -max 2025 {act_pick_i[3]}
ilo_budget input -max 2020 {act_pick_i[4]}
ilo_budget input -max 2020 {act_pick_i[5]}
ilo_budget input -max 2020 {act_pick_i[6]}
ilo_budget input -max 2020 {act_pick_i[7]}
ilo_budget input -max 2020 {act_pick_i[8]}
ilo_budget input -max 2025 {act_pick_i[9]}
ilo_budget input -max 2020 {act_pick_i[10]}
ilo_budget input -max 2020 {act_pick_i[11]}
ilo_budget input -max 2025 {act_pick_i[12]}
ilo_budget input -max 2025 {act_pick_i[13]}
ilo_budget input -max 2020 {act_pick_i[14]}
ilo_budget input -max 1755 {act_pick_i[15]}
ilo_budget input -max 1770 {act_pick_i[16]}
ilo_budget input -max 1780 {act_pick_i[17]}
ilo_budget input -max 1755 {act_pick_i[18]}
ilo_budget input -max 1760 {act_pick_i[19]}
ilo_budget input -max 1740 {act_pick_i[20]}
ilo_budget input -max 1770 {act_pick_i[21]}
ilo_budget input -max 1040 {alert_i}
ilo_budget input -max 1165 {bank_act_legal_i[0]}
ilo_budget input -max 1205 {bank_act_legal_i[1]}
ilo_budget input -max 1210 {bank_act_legal_i[2]}
ilo_budget input -max 1215 {bank_act_legal_i[3]}
ilo_budget input -max 1125 {bank_act_legal_i[4]}
ilo_budget input -max 1130 {bank_act_legal_i[5]}
ilo_budget input -max 1155 {bank_act_legal_i[6]}
ilo_budget input -max 1145 {bank_act_legal_i[7]}
ilo_budget input -max 1145 {bank_act_legal_i[8]}
ilo_budget input -max 1180 {bank_act_legal_i[9]}
ilo_budget input -max 1195 {bank_act_legal_i[10]}
ilo_budget input -max 1195 {bank_act_legal_i[11]}
ilo_budget input -max 1130 {bank_act_legal_i[12]}
ilo_budget input -max 1130 {bank_act_legal_i[13]}
ilo_budget input -max 1100 {bank_act_legal_i[14]}
ilo_budget input -max 1135 {bank_act_legal_i[15]}
ilo_budget input -max 1160 {bank_col_legal_i[0]}
ilo_budget input -max 1215 {bank_col_legal_i[1]}
ilo_budget input -max 1205 {bank_col_legal_i[2]}
ilo_budget input -max 1175 {bank_col_legal_i[3]}
ilo_budget input -max 1175 {bank_col_legal_i[4]}
ilo_budget input -max 1165 {bank_col_legal_i[5]}
ilo_budget input -max 1140 {bank_col_legal_i[6]}
ilo_budget input -max 1130 {bank_col_legal_i[7]}
ilo_budget input -max 1205 {bank_col_legal_i[8]}
ilo_budget input -max 1160 {bank_col_legal_i[9]}
ilo_budget input -max 1180 {bank_col_legal_i[10]}
ilo_budget input -max 1210 {bank_col_legal_i[11]}
ilo_budget input -max 1215 {bank_col_legal_i[12]}
ilo_budget input -max 1130 {bank_col_legal_i[13]}
ilo_budget input -max 1140 {bank_col_legal_i[14]}
ilo_budget input -max 1175 {bank_col_legal_i[15]}
ilo_budget input -max 1145 {bank_pre_legal_i[0]}
ilo_budget input -max 1145 {bank_pre_legal_i[1]}
ilo_budget input -max 1140 {bank_pre_legal_i[2]}
ilo_budget input -max 1170 {bank_pre_legal_i[3]}
ilo_budget input -max 1115 {bank_pre_legal_i[4]}
ilo_budget input -max 1135 {bank_pre_legal_i[5]}
ilo_budget input -max 1105 {bank_pre_legal_i[6]}
ilo_budget input -max 1085 {bank_pre_legal_i[7]}
ilo_budget input -max 1180 {bank_pre_legal_i[8]}
ilo_budget input -max 1135 {bank_pre_legal_i[9]}
ilo_budget input -max 1130 {bank_pre_legal_i[10]}
ilo_budget input -max 1140 {bank_pre_legal_i[11]}
ilo_budget input -max 1145 {bank_pre_legal_i[12]}
ilo_budget input -max 1090 {bank_pre_legal_i[13]}
ilo_budget input -max 1105 {bank_pre_legal_i[14]}
ilo_budget input -max 1120 {bank_pre_legal_i[15]}
ilo_budget input -max 1280 {bank_prea_legal_i}
ilo_budget input -max 1275 {bank_settled_i}
ilo_budget input -max 830 {clear_legal_i}
ilo_budget input -max 2265 {col_pick_i[0]}
ilo_budget input -max 2265 {col_pick_i[1]}
ilo_budget input -max 2265 {col_pick_i[2]}
ilo_budget input -max 2265 {col_pick_i[3]}
ilo_budget input -max 2265 {col_pick_i[4]}
ilo_budget input -max 2265 {col_pick_i[5]}
ilo_budget input -max 2275 {col_pick_i[7]}
ilo_budget input -max 2275 {col_pick_i[8]}
ilo_budget input -max 2275 {col_pick_i[9]}
ilo_budget input -max 2275 {col_pick_i[10]}
ilo_budget input -max 2275 {col_pick_i[11]}
ilo_budget input -max 2275 {col_pick_i[12]}
ilo_budget input -max 2275 {col_pick_i[13]}
ilo_budget input -max 2275 {col_pick_i[14]}
ilo_budget input -max 2275 {col_pick_i[15]}
ilo_budget input -max 2275 {col_pick_i[16]}
ilo_budget input -max 2275 {col_pick_i[17]}
ilo_budget input -max 2275 {col_pick_i[18]}
ilo_budget input -max 2275 {col_pick_i[19]}
ilo_budget input -max 2275 {col_pick_i[20]}
ilo_budget input -max 2285 {col_pick_i[21]}
ilo_budget input -max 2285 {col_pick_i[22]}
ilo_budget input -max 2275 {col_pick_i[23]}
ilo_budget input -max 2275 {col_pick_i[24]}
ilo_budget input -max 2275 {col_pick_i[25]}
ilo_budget input -max 2275 {col_pick_i[26]}
ilo_budget input -max 2275 {col_pick_i[27]}
ilo_budget input -max 2275 {col_pick_i[28]}
ilo_budget input -max 2045 {col_pick_i[30]}
ilo_budget input -max 2045 {col_pick_i[31]}
ilo_budget input -max 2045 {col_pick_i[32]}
ilo_budget input -max 2045 {col_pick_i[33]}
ilo_budget input -max 1710 {col_pick_i[49]}
ilo_budget input -max 1690 {col_pick_i[50]}
ilo_budget input -max 1695 {col_pick_i[51]}
ilo_budget input -max 1700 {col_pick_i[52]}
ilo_budget input -max 1710 {col_pick_i[53]}
ilo_budget input -max 1710 {col_pick_i[54]}
ilo_budget input -max 2085 {col_pick_i[55]}
ilo_budget input -max 1715 {col_pick_i[56]}
ilo_budget input -max 395 {issue_hold_i}
ilo_budget input -max 1695 {pre_pick_i[0]}
ilo_budget input -max 1695 {pre_pick_i[1]}
ilo_budget input -max 1690 {pre_pick_i[2]}
ilo_budget input -max 1695 {pre_pick_i[3]}
ilo_budget input -max 1675 {pre_pick_i[4]}
ilo_budget input -max 1695 {pre_pick_i[5]}
ilo_budget input -max 1745 {pre_pick_i[6]}
ilo_budget input -max 835 {quiet_legal_i}
ilo_budget input -max 965 {rd_legal_i[0]}
ilo_budget input -max 1010 {rd_legal_i[1]}
ilo_budget input -max 995 {rd_legal_i[2]}
ilo_budget input -max 1015 {rd_legal_i[3]}
ilo_budget input -max 980 {rd_legal_i[4]}
ilo_budget input -max 1020 {rd_legal_i[5]}
ilo_budget input -max 1015 {rd_legal_i[6]}
ilo_budget input -max 1000 {rd_legal_i[7]}
ilo_budget input -max 960 {rd_legal_i[8]}
ilo_budget input -max 995 {rd_legal_i[9]}
ilo_budget input -max 995 {rd_legal_i[10]}
ilo_budget input -max 1015 {rd_legal_i[11]}
ilo_budget input -max 965 {rd_legal_i[12]}
ilo_budget input -max 1015 {rd_legal_i[13]}
ilo_budget input -max 1005 {rd_legal_i[14]}
ilo_budget input -max 1005 {rd_legal_i[15]}
ilo_budget input -max 305 {recovery_busy_i}
ilo_budget input -max 2285 {ref_claim_i[0]}
ilo_budget input -max 2285 {ref_claim_i[1]}
ilo_budget input -max 2290 {ref_claim_i[2]}
ilo_budget input -max 2295 {ref_claim_i[3]}
ilo_budget input -max 2295 {ref_claim_i[4]}
ilo_budget input -max 2295 {ref_claim_i[5]}
ilo_budget input -max 2295 {ref_claim_i[6]}
ilo_budget input -max 2295 {ref_claim_i[7]}
ilo_budget input -max 2295 {ref_claim_i[8]}
ilo_budget input -max 2295 {ref_claim_i[9]}
ilo_budget input -max 2290 {ref_claim_i[10]}
ilo_budget input -max 2295 {ref_claim_i[11]}
ilo_budget input -max 2295 {ref_claim_i[12]}
ilo_budget input -max 2285 {ref_claim_i[13]}
ilo_budget input -max 2295 {ref_claim_i[14]}
ilo_budget input -max 2285 {ref_claim_i[15]}
ilo_budget input -max 225 {ref_cmd_i[32]}
ilo_budget input -max 230 {ref_cmd_i[33]}
ilo_budget input -max 240 {ref_cmd_i[34]}
ilo_budget input -max 220 {ref_cmd_i[35]}
ilo_budget input -max 225 {ref_cmd_i[38]}
ilo_budget input -max 270 {ref_cmd_i[39]}
ilo_budget input -max 385 {ref_cmd_i[40]}
ilo_budget input -max 220 {ref_pre_i[32]}
ilo_budget input -max 220 {ref_pre_i[33]}
ilo_budget input -max 225 {ref_pre_i[34]}
ilo_budget input -max 220 {ref_pre_i[35]}
ilo_budget input -max 220 {ref_pre_i[38]}
ilo_budget input -max 255 {ref_pre_i[39]}
ilo_budget input -max 235 {ref_pre_urgent_i}
ilo_budget input -max 845 {ref_pre_valid_i}
ilo_budget input -max 255 {ref_urgent_i}
ilo_budget input -max 875 {ref_valid_i}
ilo_budget input -max 1520 {ref_wait_i}
ilo_budget input -max 1000 {refpb_legal_i[0]}
ilo_budget input -max 1075 {refpb_legal_i[1]}
ilo_budget input -max 1085 {refpb_legal_i[2]}
ilo_budget input -max 1095 {refpb_legal_i[3]}
ilo_budget input -max 1065 {refpb_legal_i[4]}
ilo_budget input -max 1070 {refpb_legal_i[5]}
ilo_budget input -max 1070 {refpb_legal_i[6]}
ilo_budget input -max 1075 {refpb_legal_i[7]}
ilo_budget input -max 1080 {refpb_legal_i[8]}
ilo_budget input -max 1075 {refpb_legal_i[9]}
ilo_budget input -max 1080 {refpb_legal_i[10]}
ilo_budget input -max 1100 {refpb_legal_i[11]}
ilo_budget input -max 1070 {refpb_legal_i[12]}
ilo_budget input -max 1070 {refpb_legal_i[13]}
ilo_budget input -max 1070 {refpb_legal_i[14]}
ilo_budget input -max 1085 {refpb_legal_i[15]}
ilo_budget input -max 1280 {rty_cmd_i[1]}
ilo_budget input -max 1270 {rty_cmd_i[2]}
ilo_budget input -max 1275 {rty_cmd_i[3]}
ilo_budget input -max 1275 {rty_cmd_i[4]}
ilo_budget input -max 1300 {rty_cmd_i[5]}
ilo_budget input -max 1300 {rty_cmd_i[6]}
ilo_budget input -max 1300 {rty_cmd_i[7]}
ilo_budget input -max 1300 {rty_cmd_i[8]}
ilo_budget input -max 1265 {rty_cmd_i[9]}
ilo_budget input -max 1265 {rty_cmd_i[10]}
ilo_budget input -max 1270 {rty_cmd_i[11]}
ilo_budget input -max 1295 {rty_cmd_i[12]}
ilo_budget input -max 1755 {rty_cmd_i[13]}
ilo_budget input -max 1750 {rty_cmd_i[14]}
ilo_budget input -max 1745 {rty_cmd_i[15]}
ilo_budget input -max 1745 {rty_cmd_i[16]}
ilo_budget input -max 1655 {rty_cmd_i[17]}
ilo_budget input -max 1635 {rty_cmd_i[18]}
ilo_budget input -max 1645 {rty_cmd_i[19]}
ilo_budget input -max 1630 {rty_cmd_i[20]}
ilo_budget input -max 1660 {rty_cmd_i[21]}
ilo_budget input -max 1635 {rty_cmd_i[22]}
ilo_budget input -max 1640 {rty_cmd_i[23]}
ilo_budget input -max 1640 {rty_cmd_i[24]}
ilo_budget input -max 1740 {rty_cmd_i[25]}
ilo_budget input -max 1725 {rty_cmd_i[26]}
ilo_budget input -max 1740 {rty_cmd_i[27]}
ilo_budget input -max 1745 {rty_cmd_i[28]}
ilo_budget input -max 1735 {rty_cmd_i[29]}
ilo_budget input -max 1725 {rty_cmd_i[30]}
ilo_budget input -max 1740 {rty_cmd_i[31]}
ilo_budget input -max 1170 {rty_cmd_i[32]}
ilo_budget input -max 1175 {rty_cmd_i[33]}
ilo_budget input -max 1175 {rty_cmd_i[34]}
ilo_budget input -max 1165 {rty_cmd_i[35]}
ilo_budget input -max 1305 {rty_cmd_i[36]}
ilo_budget input -max 1305 {rty_cmd_i[37]}
ilo_budget input -max 1155 {rty_cmd_i[38]}
ilo_budget input -max 1175 {rty_cmd_i[39]}
ilo_budget input -max 1240 {rty_cmd_i[40]}
ilo_budget input -max 1220 {rty_cmd_i[41]}
ilo_budget input -max 2255 {rty_col_i[0]}
ilo_budget input -max 2255 {rty_col_i[1]}
ilo_budget input -max 2255 {rty_col_i[2]}
ilo_budget input -max 2255 {rty_col_i[3]}
ilo_budget input -max 2255 {rty_col_i[4]}
ilo_budget input -max 2255 {rty_col_i[5]}
ilo_budget input -max 2255 {rty_col_i[6]}
ilo_budget input -max 2255 {rty_col_i[7]}
ilo_budget input -max 2255 {rty_col_i[8]}
ilo_budget input -max 2255 {rty_col_i[9]}
ilo_budget input -max 2255 {rty_col_i[10]}
ilo_budget input -max 2255 {rty_col_i[11]}
ilo_budget input -max 2255 {rty_col_i[12]}
ilo_budget input -max 2255 {rty_col_i[13]}
ilo_budget input -max 2255 {rty_col_i[14]}
ilo_budget input -max 2255 {rty_col_i[15]}
ilo_budget input -max 2255 {rty_col_i[16]}
ilo_budget input -max 2255 {rty_col_i[17]}
ilo_budget input -max 2255 {rty_col_i[18]}
ilo_budget input -max 2255 {rty_col_i[19]}
ilo_budget input -max 2255 {rty_col_i[20]}
ilo_budget input -max 2255 {rty_col_i[21]}
ilo_budget input -max 2255 {rty_col_i[22]}
ilo_budget input -max 2255 {rty_col_i[23]}
ilo_budget input -max 2255 {rty_col_i[24]}
ilo_budget input -max 2255 {rty_col_i[25]}
ilo_budget input -max 2255 {rty_col_i[26]}
ilo_budget input -max 2255 {rty_col_i[27]}
ilo_budget input -max 2255 {rty_col_i[28]}
ilo_budget input -max 2255 {rty_col_i[29]}
ilo_budget input -max 2255 {rty_col_i[30]}
ilo_budget input -max 2280 {rty_col_i[31]}
ilo_budget input -max 1320 {rty_valid_i}
ilo_budget input -max 885 {seq_cmd_i[1]}
ilo_budget input -max 895 {seq_cmd_i[2]}
ilo_budget input -max 900 {seq_cmd_i[3]}
ilo_budget input -max 900 {seq_cmd_i[4]}
ilo_budget input -max 925 {seq_cmd_i[5]}
ilo_budget input -max 925 {seq_cmd_i[6]}
ilo_budget input -max 925 {seq_cmd_i[7]}
ilo_budget input -max 925 {seq_cmd_i[8]}
ilo_budget input -max 875 {seq_cmd_i[9]}
ilo_budget input -max 880 {seq_cmd_i[10]}
ilo_budget input -max 910 {seq_cmd_i[11]}
ilo_budget input -max 900 {seq_cmd_i[12]}
ilo_budget input -max 535 {seq_cmd_i[38]}
ilo_budget input -max 525 {seq_cmd_i[39]}
ilo_budget input -max 435 {seq_cmd_i[40]}
ilo_budget input -max 540 {seq_cmd_i[41]}
ilo_budget input -max 695 {seq_valid_i}
ilo_budget input -max 235 {win_room_i}
ilo_budget input -max 995 {wr_legal_i[0]}
ilo_budget input -max 1055 {wr_legal_i[1]}
ilo_budget input -max 1025 {wr_legal_i[2]}
ilo_budget input -max 1050 {wr_legal_i[3]}
ilo_budget input -max 1015 {wr_legal_i[4]}
ilo_budget input -max 1055 {wr_legal_i[5]}
ilo_budget input -max 1050 {wr_legal_i[6]}
ilo_budget input -max 1045 {wr_legal_i[7]}
ilo_budget input -max 1000 {wr_legal_i[8]}
ilo_budget input -max 1045 {wr_legal_i[9]}
ilo_budget input -max 1030 {wr_legal_i[10]}
ilo_budget input -max 1055 {wr_legal_i[11]}
ilo_budget input -max 970 {wr_legal_i[12]}
ilo_budget input -max 995 {wr_legal_i[13]}
ilo_budget input -max 1000 {wr_legal_i[14]}
ilo_budget input -max 995 {wr_legal_i[15]}
ilo_budget output -max 120 {act_gnt_o}
ilo_budget output -max 2180 {block_o[0]}
ilo_budget output -max 2075 {block_o[4]}
ilo_budget output -max 1935 {block_o[5]}
ilo_budget output -max 2120 {block_o[6]}
ilo_budget output -max 480 {col_gnt_o}
ilo_budget output -max 1545 {col_issue_o[0]}
ilo_budget output -max 1995 {col_issue_o[1]}
ilo_budget output -max 1995 {col_issue_o[2]}
ilo_budget output -max 1990 {col_issue_o[3]}
ilo_budget output -max 1990 {col_issue_o[4]}
ilo_budget output -max 1990 {col_issue_o[5]}
ilo_budget output -max 1990 {col_issue_o[6]}
ilo_budget output -max 1520 {col_issue_o[7]}
ilo_budget output -max 1520 {col_issue_o[8]}
ilo_budget output -max 1520 {col_issue_o[9]}
ilo_budget output -max 1520 {col_issue_o[10]}
ilo_budget output -max 1520 {col_issue_o[11]}
ilo_budget output -max 1520 {col_issue_o[12]}
ilo_budget output -max 1520 {col_issue_o[13]}
ilo_budget output -max 1520 {col_issue_o[14]}
ilo_budget output -max 1520 {col_issue_o[15]}
ilo_budget output -max 1520 {col_issue_o[16]}
ilo_budget output -max 1520 {col_issue_o[17]}
ilo_budget output -max 1520 {col_issue_o[18]}
ilo_budget output -max 1520 {col_issue_o[19]}
ilo_budget output -max 1520 {col_issue_o[20]}
ilo_budget output -max 1520 {col_issue_o[21]}
ilo_budget output -max 1520 {col_issue_o[22]}
ilo_budget output -max 1740 {col_issue_o[23]}
ilo_budget output -max 1875 {col_issue_o[24]}
ilo_budget output -max 1845 {col_issue_o[25]}
ilo_budget output -max 1885 {col_issue_o[26]}
ilo_budget output -max 1740 {col_issue_o[27]}
ilo_budget output -max 1685 {col_issue_o[28]}
ilo_budget output -max 1890 {col_issue_o[29]}
ilo_budget output -max 2215 {col_issue_o[30]}
ilo_budget output -max 2215 {col_issue_o[31]}
ilo_budget output -max 490 {pre_gnt_o}
ilo_budget output -max 170 {ref_gnt_o}
ilo_budget output -max 145 {ref_pre_gnt_o}
ilo_budget output -max 330 {rty_gnt_o}
ilo_budget output -max 400 {seq_gnt_o}
ilo_budget output -max 1025 {slots_o[0]}
ilo_budget output -max 1025 {slots_o[1]}
ilo_budget output -max 1025 {slots_o[2]}
ilo_budget output -max 1025 {slots_o[3]}
ilo_budget output -max 1025 {slots_o[4]}
ilo_budget output -max 1025 {slots_o[5]}
ilo_budget output -max 1025 {slots_o[6]}
ilo_budget output -max 1025 {slots_o[7]}
ilo_budget output -max 1025 {slots_o[8]}
ilo_budget output -max 1025 {slots_o[9]}
ilo_budget output -max 1025 {slots_o[10]}
ilo_budget output -max 1025 {slots_o[11]}
ilo_budget output -max 1025 {slots_o[12]}
ilo_budget output -max 1025 {slots_o[13]}
ilo_budget output -max 1025 {slots_o[14]}
ilo_budget output -max 1025 {slots_o[15]}
ilo_budget output -max 1025 {slots_o[16]}
ilo_budget output -max 1025 {slots_o[17]}
ilo_budget output -max 1025 {slots_o[18]}
ilo_budget output -max 1025 {slots_o[19]}
ilo_budget output -max 1025 {slots_o[20]}
ilo_budget output -max 1025 {slots_o[21]}
ilo_budget output -max 1025 {slots_o[22]}
ilo_budget output -max 1025 {slots_o[23]}
ilo_budget output -max 1025 {slots_o[24]}
ilo_budget output -max 1025 {slots_o[25]}
ilo_budget output -max 1025 {slots_o[26]}
ilo_budget output -max 1025 {slots_o[27]}
ilo_budget output -max 1025 {slots_o[28]}
ilo_budget output -max 1025 {slots_o[29]}
ilo_budget output -max 1025 {slots_o[30]}
ilo_budget output -max 1025 {slots_o[31]}
ilo_budget output -max 2090 {slots_o[32]}
ilo_budget output -max 2130 {slots_o[33]}
ilo_budget output -max 2085 {slots_o[34]}
ilo_budget output -max 2100 {slots_o[35]}
ilo_budget output -max 2160 {slots_o[36]}
ilo_budget output -max 2165 {slots_o[37]}
ilo_budget output -max 2170 {slots_o[38]}
ilo_budget output -max 2155 {slots_o[39]}
ilo_budget output -max 2170 {slots_o[40]}
ilo_budget output -max 2170 {slots_o[41]}
ilo_budget output -max 2160 {slots_o[42]}
ilo_budget output -max 1025 {slots_o[43]}
ilo_budget output -max 1025 {slots_o[44]}
ilo_budget output -max 1025 {slots_o[45]}
ilo_budget output -max 1025 {slots_o[46]}
ilo_budget output -max 1025 {slots_o[47]}
ilo_budget output -max 1025 {slots_o[48]}
ilo_budget output -max 1025 {slots_o[49]}
ilo_budget output -max 1025 {slots_o[50]}
ilo_budget output -max 1025 {slots_o[51]}
ilo_budget output -max 1025 {slots_o[52]}
ilo_budget output -max 1025 {slots_o[53]}
ilo_budget output -max 1025 {slots_o[54]}
ilo_budget output -max 1025 {slots_o[55]}
ilo_budget output -max 1025 {slots_o[56]}
ilo_budget output -max 1025 {slots_o[57]}
ilo_budget output -max 1025 {slots_o[58]}
ilo_budget output -max 1025 {slots_o[59]}
ilo_budget output -max 2180 {slots_o[60]}
ilo_budget output -max 2180 {slots_o[61]}
ilo_budget output -max 2180 {slots_o[62]}
ilo_budget output -max 2180 {slots_o[63]}
ilo_budget output -max 2180 {slots_o[64]}
ilo_budget output -max 2185 {slots_o[65]}
ilo_budget output -max 2180 {slots_o[66]}
ilo_budget output -max 2185 {slots_o[67]}
ilo_budget output -max 2175 {slots_o[68]}
ilo_budget output -max 2180 {slots_o[69]}
ilo_budget output -max 2180 {slots_o[70]}
ilo_budget output -max 2180 {slots_o[71]}
ilo_budget output -max 2180 {slots_o[72]}
ilo_budget output -max 2175 {slots_o[73]}
ilo_budget output -max 2175 {slots_o[74]}
ilo_budget output -max 2120 {slots_o[75]}
ilo_budget output -max 2140 {slots_o[76]}
ilo_budget output -max 2055 {slots_o[77]}
ilo_budget output -max 2080 {slots_o[78]}
ilo_budget output -max 2140 {slots_o[79]}
ilo_budget output -max 2140 {slots_o[80]}
ilo_budget output -max 2170 {slots_o[81]}
ilo_budget output -max 2170 {slots_o[82]}
ilo_budget output -max 2180 {slots_o[83]}
ilo_budget output -max 2175 {slots_o[84]}
ilo_budget output -max 2125 {slots_o[85]}
ilo_budget output -max 2155 {slots_o[86]}
ilo_budget output -max 1025 {slots_o[87]}
ilo_budget output -max 1025 {slots_o[88]}
ilo_budget output -max 1025 {slots_o[89]}
ilo_budget output -max 1025 {slots_o[90]}
ilo_budget output -max 1025 {slots_o[91]}
ilo_budget output -max 1025 {slots_o[92]}
ilo_budget output -max 1025 {slots_o[93]}
ilo_budget output -max 1025 {slots_o[94]}
ilo_budget output -max 1025 {slots_o[95]}
ilo_budget output -max 1025 {slots_o[96]}
ilo_budget output -max 1025 {slots_o[97]}
ilo_budget output -max 1025 {slots_o[98]}
ilo_budget output -max 2150 {slots_o[99]}
ilo_budget output -max 2150 {slots_o[100]}
ilo_budget output -max 2150 {slots_o[101]}
ilo_budget output -max 2150 {slots_o[102]}
ilo_budget output -max 1025 {slots_o[103]}
ilo_budget output -max 1025 {slots_o[104]}
ilo_budget output -max 1025 {slots_o[105]}
ilo_budget output -max 1025 {slots_o[106]}
ilo_budget output -max 1025 {slots_o[107]}
ilo_budget output -max 1025 {slots_o[108]}
ilo_budget output -max 1025 {slots_o[109]}
ilo_budget output -max 1025 {slots_o[110]}
ilo_budget output -max 1025 {slots_o[111]}
ilo_budget output -max 1025 {slots_o[112]}
ilo_budget output -max 1025 {slots_o[113]}
ilo_budget output -max 1025 {slots_o[114]}
ilo_budget output -max 1025 {slots_o[115]}
ilo_budget output -max 1025 {slots_o[116]}
ilo_budget output -max 1025 {slots_o[117]}
ilo_budget output -max 2135 {slots_o[118]}
ilo_budget output -max 2125 {slots_o[119]}
ilo_budget output -max 2135 {slots_o[120]}
ilo_budget output -max 2140 {slots_o[121]}
ilo_budget output -max 2175 {slots_o[122]}
ilo_budget output -max 2175 {slots_o[123]}
ilo_budget output -max 2150 {slots_o[124]}
ilo_budget output -max 2170 {slots_o[125]}
ilo_budget output -max 2170 {slots_o[126]}
ilo_budget output -max 2185 {slots_o[127]}
ilo_budget output -max 2155 {slots_o[128]}
ilo_budget output -max 2155 {slots_o[129]}
ilo_budget output -max 2150 {slots_o[130]}
ilo_budget output -max 2145 {slots_o[131]}
ilo_budget output -max 2150 {slots_o[132]}
ilo_budget output -max 2150 {slots_o[133]}
ilo_budget output -max 2150 {slots_o[134]}
ilo_budget output -max 2120 {slots_o[135]}
ilo_budget output -max 2150 {slots_o[136]}
ilo_budget output -max 2150 {slots_o[137]}
ilo_budget output -max 2150 {slots_o[138]}
ilo_budget output -max 2120 {slots_o[139]}
ilo_budget output -max 2120 {slots_o[140]}
ilo_budget output -max 2145 {slots_o[141]}
ilo_budget output -max 1025 {slots_o[142]}
ilo_budget output -max 1025 {slots_o[143]}
ilo_budget output -max 1025 {slots_o[144]}
ilo_budget output -max 1025 {slots_o[145]}
ilo_budget output -max 1025 {slots_o[146]}
ilo_budget output -max 1025 {slots_o[147]}
ilo_budget output -max 1025 {slots_o[148]}
ilo_budget output -max 1025 {slots_o[149]}
ilo_budget output -max 1025 {slots_o[150]}
ilo_budget output -max 1025 {slots_o[151]}
ilo_budget output -max 1025 {slots_o[152]}
ilo_budget output -max 1025 {slots_o[153]}
ilo_budget output -max 1025 {slots_o[154]}
ilo_budget output -max 1025 {slots_o[155]}
ilo_budget output -max 1025 {slots_o[156]}
ilo_budget output -max 1025 {slots_o[157]}
ilo_budget output -max 1025 {slots_o[158]}
ilo_budget output -max 1025 {slots_o[159]}
ilo_budget output -max 1025 {slots_o[160]}
ilo_budget output -max 2100 {slots_o[161]}
ilo_budget output -max 2115 {slots_o[162]}
ilo_budget output -max 2130 {slots_o[163]}
ilo_budget output -max 2115 {slots_o[164]}
ilo_budget output -max 2145 {slots_o[165]}
ilo_budget output -max 2160 {slots_o[166]}
ilo_budget output -max 2175 {slots_o[167]}
ilo_budget output -max 2150 {slots_o[168]}
ilo_budget output -max 2145 {slots_o[169]}
ilo_budget output -max 2185 {slots_o[170]}
ilo_budget output -max 2160 {slots_o[171]}
