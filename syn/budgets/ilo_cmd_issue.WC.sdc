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
ilo_budget input -max 1245 {act_legal_i[0]}
ilo_budget input -max 1265 {act_legal_i[1]}
ilo_budget input -max 1275 {act_legal_i[2]}
ilo_budget input -max 1255 {act_legal_i[3]}
ilo_budget input -max 1230 {act_legal_i[4]}
ilo_budget input -max 1255 {act_legal_i[5]}
ilo_budget input -max 1170 {act_legal_i[6]}
ilo_budget input -max 1265 {act_legal_i[7]}
ilo_budget input -max 1260 {act_legal_i[8]}
ilo_budget input -max 1225 {act_legal_i[9]}
ilo_budget input -max 1160 {act_legal_i[10]}
ilo_budget input -max 1225 {act_legal_i[11]}
ilo_budget input -max 1240 {act_legal_i[12]}
ilo_budget input -max 1165 {act_legal_i[13]}
ilo_budget input -max 1220 {act_legal_i[14]}
ilo_budget input -max 1165 {act_legal_i[15]}
ilo_budget input -max 1995 {act_pick_i[0]}
ilo_budget input -max 1995 {act_pick_i[1]}
ilo_budget input -max 1985 {act_pick_i[2]}
ilo_budget input -max 1985 {act_pick_i[3]}
ilo_budget input -max 1995 {act_pick_i[4]}
ilo_budget input -max 2000 {act_pick_i[5]}
ilo_budget input -max 1985 {act_pick_i[6]}
ilo_budget input -max 1985 {act_pick_i[7]}
ilo_budget input -max 2000 {act_pick_i[8]}
ilo_budget input -max 2000 {act_pick_i[9]}
ilo_budget input -max 1995 {act_pick_i[10]}
ilo_budget input -max 2000 {act_pick_i[11]}
ilo_budget input -max 2000 {act_pick_i[12]}
ilo_budget input -max 2000 {act_pick_i[13]}
ilo_budget input -max 2000 {act_pick_i[14]}
ilo_budget input -max 1745 {act_pick_i[15]}
ilo_budget input -max 1745 {act_pick_i[16]}
ilo_budget input -max 1740 {act_pick_i[17]}
ilo_budget input -max 1740 {act_pick_i[18]}
ilo_budget input -max 1755 {act_pick_i[19]}
ilo_budget input -max 1745 {act_pick_i[20]}
ilo_budget input -max 1690 {act_pick_i[21]}
ilo_budget input -max 1040 {alert_i}
ilo_budget input -max 900 {clear_legal_i}
ilo_budget input -max 2265 {col_pick_i[0]}
ilo_budget input -max 2265 {col_pick_i[1]}
ilo_budget input -max 2265 {col_pick_i[2]}
ilo_budget input -max 2265 {col_pick_i[3]}
ilo_budget input -max 2265 {col_pick_i[4]}
ilo_budget input -max 2265 {col_pick_i[5]}
ilo_budget input -max 2270 {col_pick_i[7]}
ilo_budget input -max 2270 {col_pick_i[8]}
ilo_budget input -max 2270 {col_pick_i[9]}
ilo_budget input -max 2270 {col_pick_i[10]}
ilo_budget input -max 2270 {col_pick_i[11]}
ilo_budget input -max 2270 {col_pick_i[12]}
ilo_budget input -max 2270 {col_pick_i[13]}
ilo_budget input -max 2270 {col_pick_i[14]}
ilo_budget input -max 2270 {col_pick_i[15]}
ilo_budget input -max 2270 {col_pick_i[16]}
ilo_budget input -max 2270 {col_pick_i[17]}
ilo_budget input -max 2270 {col_pick_i[18]}
ilo_budget input -max 2270 {col_pick_i[19]}
ilo_budget input -max 2270 {col_pick_i[20]}
ilo_budget input -max 2285 {col_pick_i[21]}
ilo_budget input -max 2285 {col_pick_i[22]}
ilo_budget input -max 2270 {col_pick_i[23]}
ilo_budget input -max 2270 {col_pick_i[24]}
ilo_budget input -max 2270 {col_pick_i[25]}
ilo_budget input -max 2270 {col_pick_i[26]}
ilo_budget input -max 2270 {col_pick_i[27]}
ilo_budget input -max 2270 {col_pick_i[28]}
ilo_budget input -max 2030 {col_pick_i[30]}
ilo_budget input -max 2030 {col_pick_i[31]}
ilo_budget input -max 2030 {col_pick_i[32]}
ilo_budget input -max 2030 {col_pick_i[33]}
ilo_budget input -max 1730 {col_pick_i[49]}
ilo_budget input -max 1730 {col_pick_i[50]}
ilo_budget input -max 1750 {col_pick_i[51]}
ilo_budget input -max 1750 {col_pick_i[52]}
ilo_budget input -max 1730 {col_pick_i[53]}
ilo_budget input -max 1730 {col_pick_i[54]}
ilo_budget input -max 2080 {col_pick_i[55]}
ilo_budget input -max 1655 {col_pick_i[56]}
ilo_budget input -max 450 {issue_hold_i}
ilo_budget input -max 1320 {mrw_legal_i}
ilo_budget input -max 1225 {pre_legal_i[0]}
ilo_budget input -max 1210 {pre_legal_i[1]}
ilo_budget input -max 1270 {pre_legal_i[2]}
ilo_budget input -max 1190 {pre_legal_i[3]}
ilo_budget input -max 1210 {pre_legal_i[4]}
ilo_budget input -max 1255 {pre_legal_i[5]}
ilo_budget input -max 1180 {pre_legal_i[6]}
ilo_budget input -max 1250 {pre_legal_i[7]}
ilo_budget input -max 1260 {pre_legal_i[8]}
ilo_budget input -max 1240 {pre_legal_i[9]}
ilo_budget input -max 1175 {pre_legal_i[10]}
ilo_budget input -max 1170 {pre_legal_i[11]}
ilo_budget input -max 1190 {pre_legal_i[12]}
ilo_budget input -max 1165 {pre_legal_i[13]}
ilo_budget input -max 1180 {pre_legal_i[14]}
ilo_budget input -max 1170 {pre_legal_i[15]}
ilo_budget input -max 1780 {pre_pick_i[0]}
ilo_budget input -max 1775 {pre_pick_i[1]}
ilo_budget input -max 1785 {pre_pick_i[2]}
ilo_budget input -max 1785 {pre_pick_i[3]}
ilo_budget input -max 1770 {pre_pick_i[4]}
ilo_budget input -max 1770 {pre_pick_i[5]}
ilo_budget input -max 1790 {pre_pick_i[6]}
ilo_budget input -max 1365 {prea_legal_i}
ilo_budget input -max 1215 {rd_legal_i[0]}
ilo_budget input -max 1280 {rd_legal_i[1]}
ilo_budget input -max 1255 {rd_legal_i[2]}
ilo_budget input -max 1235 {rd_legal_i[3]}
ilo_budget input -max 1255 {rd_legal_i[4]}
ilo_budget input -max 1280 {rd_legal_i[5]}
ilo_budget input -max 1205 {rd_legal_i[6]}
ilo_budget input -max 1310 {rd_legal_i[7]}
ilo_budget input -max 1215 {rd_legal_i[8]}
ilo_budget input -max 1255 {rd_legal_i[9]}
ilo_budget input -max 1225 {rd_legal_i[10]}
ilo_budget input -max 1200 {rd_legal_i[11]}
ilo_budget input -max 1270 {rd_legal_i[12]}
ilo_budget input -max 1130 {rd_legal_i[13]}
ilo_budget input -max 1240 {rd_legal_i[14]}
ilo_budget input -max 1190 {rd_legal_i[15]}
ilo_budget input -max 635 {recovery_busy_i}
ilo_budget input -max 2285 {ref_claim_i[0]}
ilo_budget input -max 2310 {ref_claim_i[1]}
ilo_budget input -max 2285 {ref_claim_i[2]}
ilo_budget input -max 2310 {ref_claim_i[3]}
ilo_budget input -max 2310 {ref_claim_i[4]}
ilo_budget input -max 2310 {ref_claim_i[5]}
ilo_budget input -max 2310 {ref_claim_i[6]}
ilo_budget input -max 2310 {ref_claim_i[7]}
ilo_budget input -max 2310 {ref_claim_i[8]}
ilo_budget input -max 2310 {ref_claim_i[9]}
ilo_budget input -max 2310 {ref_claim_i[10]}
ilo_budget input -max 2310 {ref_claim_i[11]}
ilo_budget input -max 2310 {ref_claim_i[12]}
ilo_budget input -max 2285 {ref_claim_i[13]}
ilo_budget input -max 2310 {ref_claim_i[14]}
ilo_budget input -max 2285 {ref_claim_i[15]}
ilo_budget input -max 220 {ref_cmd_i[32]}
ilo_budget input -max 240 {ref_cmd_i[33]}
ilo_budget input -max 220 {ref_cmd_i[34]}
ilo_budget input -max 220 {ref_cmd_i[35]}
ilo_budget input -max 225 {ref_cmd_i[38]}
ilo_budget input -max 235 {ref_cmd_i[39]}
ilo_budget input -max 300 {ref_cmd_i[40]}
ilo_budget input -max 220 {ref_pre_i[32]}
ilo_budget input -max 220 {ref_pre_i[33]}
ilo_budget input -max 220 {ref_pre_i[34]}
ilo_budget input -max 220 {ref_pre_i[35]}
ilo_budget input -max 220 {ref_pre_i[38]}
ilo_budget input -max 255 {ref_pre_i[39]}
ilo_budget input -max 280 {ref_pre_urgent_i}
ilo_budget input -max 1545 {ref_pre_valid_i}
ilo_budget input -max 295 {ref_urgent_i}
ilo_budget input -max 1665 {ref_valid_i}
ilo_budget input -max 1350 {refab_legal_i}
ilo_budget input -max 1235 {refpb_legal_i[0]}
ilo_budget input -max 1260 {refpb_legal_i[1]}
ilo_budget input -max 1270 {refpb_legal_i[2]}
ilo_budget input -max 1250 {refpb_legal_i[3]}
ilo_budget input -max 1230 {refpb_legal_i[4]}
ilo_budget input -max 1250 {refpb_legal_i[5]}
ilo_budget input -max 1170 {refpb_legal_i[6]}
ilo_budget input -max 1235 {refpb_legal_i[7]}
ilo_budget input -max 1260 {refpb_legal_i[8]}
ilo_budget input -max 1235 {refpb_legal_i[9]}
ilo_budget input -max 1170 {refpb_legal_i[10]}
ilo_budget input -max 1235 {refpb_legal_i[11]}
ilo_budget input -max 1235 {refpb_legal_i[12]}
ilo_budget input -max 1155 {refpb_legal_i[13]}
ilo_budget input -max 1215 {refpb_legal_i[14]}
ilo_budget input -max 1160 {refpb_legal_i[15]}
ilo_budget input -max 1515 {rty_cmd_i[1]}
ilo_budget input -max 1535 {rty_cmd_i[2]}
ilo_budget input -max 1555 {rty_cmd_i[3]}
ilo_budget input -max 1550 {rty_cmd_i[4]}
ilo_budget input -max 1550 {rty_cmd_i[5]}
ilo_budget input -max 1530 {rty_cmd_i[6]}
ilo_budget input -max 1555 {rty_cmd_i[7]}
ilo_budget input -max 1550 {rty_cmd_i[8]}
ilo_budget input -max 1505 {rty_cmd_i[9]}
ilo_budget input -max 1505 {rty_cmd_i[10]}
ilo_budget input -max 1515 {rty_cmd_i[11]}
ilo_budget input -max 1510 {rty_cmd_i[12]}
ilo_budget input -max 1930 {rty_cmd_i[13]}
ilo_budget input -max 1930 {rty_cmd_i[14]}
ilo_budget input -max 1930 {rty_cmd_i[15]}
ilo_budget input -max 1930 {rty_cmd_i[16]}
ilo_budget input -max 1885 {rty_cmd_i[17]}
ilo_budget input -max 1895 {rty_cmd_i[18]}
ilo_budget input -max 1890 {rty_cmd_i[19]}
ilo_budget input -max 1895 {rty_cmd_i[20]}
ilo_budget input -max 1870 {rty_cmd_i[21]}
ilo_budget input -max 1870 {rty_cmd_i[22]}
ilo_budget input -max 1880 {rty_cmd_i[23]}
ilo_budget input -max 1880 {rty_cmd_i[24]}
ilo_budget input -max 1920 {rty_cmd_i[25]}
ilo_budget input -max 1905 {rty_cmd_i[26]}
ilo_budget input -max 1905 {rty_cmd_i[27]}
ilo_budget input -max 1915 {rty_cmd_i[28]}
ilo_budget input -max 1950 {rty_cmd_i[29]}
ilo_budget input -max 1945 {rty_cmd_i[30]}
ilo_budget input -max 1920 {rty_cmd_i[31]}
ilo_budget input -max 1430 {rty_cmd_i[32]}
ilo_budget input -max 1435 {rty_cmd_i[33]}
ilo_budget input -max 1440 {rty_cmd_i[34]}
ilo_budget input -max 1445 {rty_cmd_i[35]}
ilo_budget input -max 1560 {rty_cmd_i[36]}
ilo_budget input -max 1585 {rty_cmd_i[37]}
ilo_budget input -max 1415 {rty_cmd_i[38]}
ilo_budget input -max 1440 {rty_cmd_i[39]}
ilo_budget input -max 1505 {rty_cmd_i[40]}
ilo_budget input -max 1480 {rty_cmd_i[41]}
ilo_budget input -max 2260 {rty_col_i[0]}
ilo_budget input -max 2260 {rty_col_i[1]}
ilo_budget input -max 2260 {rty_col_i[2]}
ilo_budget input -max 2260 {rty_col_i[3]}
ilo_budget input -max 2260 {rty_col_i[4]}
ilo_budget input -max 2260 {rty_col_i[5]}
ilo_budget input -max 2260 {rty_col_i[6]}
ilo_budget input -max 2260 {rty_col_i[7]}
ilo_budget input -max 2260 {rty_col_i[8]}
ilo_budget input -max 2260 {rty_col_i[9]}
ilo_budget input -max 2260 {rty_col_i[10]}
ilo_budget input -max 2260 {rty_col_i[11]}
ilo_budget input -max 2260 {rty_col_i[12]}
ilo_budget input -max 2260 {rty_col_i[13]}
ilo_budget input -max 2260 {rty_col_i[14]}
ilo_budget input -max 2260 {rty_col_i[15]}
ilo_budget input -max 2260 {rty_col_i[16]}
ilo_budget input -max 2260 {rty_col_i[17]}
ilo_budget input -max 2260 {rty_col_i[18]}
ilo_budget input -max 2260 {rty_col_i[19]}
ilo_budget input -max 2260 {rty_col_i[20]}
ilo_budget input -max 2260 {rty_col_i[21]}
ilo_budget input -max 2260 {rty_col_i[22]}
ilo_budget input -max 2260 {rty_col_i[23]}
ilo_budget input -max 2260 {rty_col_i[24]}
ilo_budget input -max 2260 {rty_col_i[25]}
ilo_budget input -max 2260 {rty_col_i[26]}
ilo_budget input -max 2260 {rty_col_i[27]}
ilo_budget input -max 2260 {rty_col_i[28]}
ilo_budget input -max 2260 {rty_col_i[29]}
ilo_budget input -max 2260 {rty_col_i[30]}
ilo_budget input -max 2285 {rty_col_i[31]}
ilo_budget input -max 1265 {rty_valid_i}
ilo_budget input -max 915 {seq_cmd_i[1]}
ilo_budget input -max 920 {seq_cmd_i[2]}
ilo_budget input -max 920 {seq_cmd_i[3]}
ilo_budget input -max 920 {seq_cmd_i[4]}
ilo_budget input -max 925 {seq_cmd_i[5]}
ilo_budget input -max 925 {seq_cmd_i[6]}
ilo_budget input -max 925 {seq_cmd_i[7]}
ilo_budget input -max 925 {seq_cmd_i[8]}
ilo_budget input -max 905 {seq_cmd_i[9]}
ilo_budget input -max 905 {seq_cmd_i[10]}
ilo_budget input -max 910 {seq_cmd_i[11]}
ilo_budget input -max 905 {seq_cmd_i[12]}
ilo_budget input -max 560 {seq_cmd_i[38]}
ilo_budget input -max 550 {seq_cmd_i[39]}
ilo_budget input -max 440 {seq_cmd_i[40]}
ilo_budget input -max 620 {seq_cmd_i[41]}
ilo_budget input -max 705 {seq_valid_i}
ilo_budget input -max 240 {win_room_i}
ilo_budget input -max 1220 {wr_legal_i[0]}
ilo_budget input -max 1295 {wr_legal_i[1]}
ilo_budget input -max 1245 {wr_legal_i[2]}
ilo_budget input -max 1255 {wr_legal_i[3]}
ilo_budget input -max 1225 {wr_legal_i[4]}
ilo_budget input -max 1280 {wr_legal_i[5]}
ilo_budget input -max 1200 {wr_legal_i[6]}
ilo_budget input -max 1310 {wr_legal_i[7]}
ilo_budget input -max 1195 {wr_legal_i[8]}
ilo_budget input -max 1235 {wr_legal_i[9]}
ilo_budget input -max 1185 {wr_legal_i[10]}
ilo_budget input -max 1195 {wr_legal_i[11]}
ilo_budget input -max 1245 {wr_legal_i[12]}
ilo_budget input -max 1115 {wr_legal_i[13]}
ilo_budget input -max 1230 {wr_legal_i[14]}
ilo_budget input -max 1185 {wr_legal_i[15]}
ilo_budget output -max 125 {act_gnt_o}
ilo_budget output -max 2185 {block_o[0]}
ilo_budget output -max 2065 {block_o[4]}
ilo_budget output -max 1955 {block_o[5]}
ilo_budget output -max 2095 {block_o[6]}
ilo_budget output -max 530 {col_gnt_o}
ilo_budget output -max 1545 {col_issue_o[0]}
ilo_budget output -max 1990 {col_issue_o[1]}
ilo_budget output -max 1990 {col_issue_o[2]}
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
ilo_budget output -max 1870 {col_issue_o[24]}
ilo_budget output -max 1845 {col_issue_o[25]}
ilo_budget output -max 1885 {col_issue_o[26]}
ilo_budget output -max 1730 {col_issue_o[27]}
ilo_budget output -max 1690 {col_issue_o[28]}
ilo_budget output -max 1890 {col_issue_o[29]}
ilo_budget output -max 2210 {col_issue_o[30]}
ilo_budget output -max 2210 {col_issue_o[31]}
ilo_budget output -max 60 {col_now_o[0]}
ilo_budget output -max 60 {col_now_o[1]}
ilo_budget output -max 60 {col_now_o[2]}
ilo_budget output -max 60 {col_now_o[3]}
ilo_budget output -max 60 {col_now_o[4]}
ilo_budget output -max 60 {col_now_o[5]}
ilo_budget output -max 60 {col_now_o[6]}
ilo_budget output -max 60 {col_now_o[7]}
ilo_budget output -max 60 {col_now_o[8]}
ilo_budget output -max 60 {col_now_o[9]}
ilo_budget output -max 60 {col_now_o[10]}
ilo_budget output -max 60 {col_now_o[11]}
ilo_budget output -max 60 {col_now_o[12]}
ilo_budget output -max 60 {col_now_o[13]}
ilo_budget output -max 60 {col_now_o[14]}
ilo_budget output -max 60 {col_now_o[15]}
ilo_budget output -max 60 {col_now_o[16]}
ilo_budget output -max 60 {col_now_o[17]}
ilo_budget output -max 60 {col_now_o[18]}
ilo_budget output -max 60 {col_now_o[19]}
ilo_budget output -max 60 {col_now_o[20]}
ilo_budget output -max 60 {col_now_o[21]}
ilo_budget output -max 60 {col_now_o[22]}
ilo_budget output -max 60 {col_now_o[23]}
ilo_budget output -max 60 {col_now_o[24]}
ilo_budget output -max 60 {col_now_o[25]}
ilo_budget output -max 60 {col_now_o[26]}
ilo_budget output -max 60 {col_now_o[27]}
ilo_budget output -max 60 {col_now_o[28]}
ilo_budget output -max 60 {col_now_o[29]}
ilo_budget output -max 60 {col_now_o[30]}
ilo_budget output -max 60 {col_now_o[31]}
ilo_budget output -max 270 {pre_gnt_o}
ilo_budget output -max 160 {ref_gnt_o}
ilo_budget output -max 155 {ref_pre_gnt_o}
ilo_budget output -max 495 {rty_gnt_o}
ilo_budget output -max 405 {seq_gnt_o}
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
ilo_budget output -max 2105 {slots_o[32]}
ilo_budget output -max 2105 {slots_o[33]}
ilo_budget output -max 2100 {slots_o[34]}
ilo_budget output -max 2125 {slots_o[35]}
ilo_budget output -max 2160 {slots_o[36]}
ilo_budget output -max 2160 {slots_o[37]}
ilo_budget output -max 2165 {slots_o[38]}
ilo_budget output -max 2155 {slots_o[39]}
ilo_budget output -max 2170 {slots_o[40]}
ilo_budget output -max 2170 {slots_o[41]}
ilo_budget output -max 2165 {slots_o[42]}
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
ilo_budget output -max 2185 {slots_o[60]}
ilo_budget output -max 2185 {slots_o[61]}
ilo_budget output -max 2180 {slots_o[62]}
ilo_budget output -max 2185 {slots_o[63]}
ilo_budget output -max 2180 {slots_o[64]}
ilo_budget output -max 2180 {slots_o[65]}
ilo_budget output -max 2180 {slots_o[66]}
ilo_budget output -max 2180 {slots_o[67]}
ilo_budget output -max 2180 {slots_o[68]}
ilo_budget output -max 2180 {slots_o[69]}
ilo_budget output -max 2185 {slots_o[70]}
ilo_budget output -max 2185 {slots_o[71]}
ilo_budget output -max 2185 {slots_o[72]}
ilo_budget output -max 2180 {slots_o[73]}
ilo_budget output -max 2180 {slots_o[74]}
ilo_budget output -max 2095 {slots_o[75]}
ilo_budget output -max 2110 {slots_o[76]}
ilo_budget output -max 2075 {slots_o[77]}
ilo_budget output -max 2070 {slots_o[78]}
ilo_budget output -max 2145 {slots_o[79]}
ilo_budget output -max 2140 {slots_o[80]}
ilo_budget output -max 2175 {slots_o[81]}
ilo_budget output -max 2175 {slots_o[82]}
ilo_budget output -max 2180 {slots_o[83]}
ilo_budget output -max 2180 {slots_o[84]}
ilo_budget output -max 2130 {slots_o[85]}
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
ilo_budget output -max 2135 {slots_o[119]}
ilo_budget output -max 2115 {slots_o[120]}
ilo_budget output -max 2125 {slots_o[121]}
ilo_budget output -max 2175 {slots_o[122]}
ilo_budget output -max 2175 {slots_o[123]}
ilo_budget output -max 2150 {slots_o[124]}
ilo_budget output -max 2170 {slots_o[125]}
ilo_budget output -max 2145 {slots_o[126]}
ilo_budget output -max 2175 {slots_o[127]}
ilo_budget output -max 2150 {slots_o[128]}
ilo_budget output -max 2155 {slots_o[129]}
ilo_budget output -max 2150 {slots_o[130]}
ilo_budget output -max 2120 {slots_o[131]}
ilo_budget output -max 2120 {slots_o[132]}
ilo_budget output -max 2120 {slots_o[133]}
ilo_budget output -max 2145 {slots_o[134]}
ilo_budget output -max 2120 {slots_o[135]}
ilo_budget output -max 2120 {slots_o[136]}
ilo_budget output -max 2120 {slots_o[137]}
ilo_budget output -max 2150 {slots_o[138]}
ilo_budget output -max 2150 {slots_o[139]}
ilo_budget output -max 2150 {slots_o[140]}
ilo_budget output -max 2150 {slots_o[141]}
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
ilo_budget output -max 2135 {slots_o[161]}
ilo_budget output -max 2140 {slots_o[162]}
ilo_budget output -max 2150 {slots_o[163]}
ilo_budget output -max 2125 {slots_o[164]}
ilo_budget output -max 2170 {slots_o[165]}
ilo_budget output -max 2165 {slots_o[166]}
ilo_budget output -max 2165 {slots_o[167]}
ilo_budget output -max 2150 {slots_o[168]}
ilo_budget output -max 2160 {slots_o[169]}
ilo_budget output -max 2175 {slots_o[170]}
ilo_budget output -max 2165 {slots_o[171]}
