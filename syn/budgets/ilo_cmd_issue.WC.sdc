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
ilo_budget input -max 1185 {act_legal_i[0]}
ilo_budget input -max 1255 {act_legal_i[1]}
ilo_budget input -max 1265 {act_legal_i[2]}
ilo_budget input -max 1245 {act_legal_i[3]}
ilo_budget input -max 1230 {act_legal_i[4]}
ilo_budget input -max 1260 {act_legal_i[5]}
ilo_budget input -max 1210 {act_legal_i[6]}
ilo_budget input -max 1170 {act_legal_i[7]}
ilo_budget input -max 1215 {act_legal_i[8]}
ilo_budget input -max 1190 {act_legal_i[9]}
ilo_budget input -max 1175 {act_legal_i[10]}
ilo_budget input -max 1190 {act_legal_i[11]}
ilo_budget input -max 1160 {act_legal_i[12]}
ilo_budget input -max 1155 {act_legal_i[13]}
ilo_budget input -max 1205 {act_legal_i[14]}
ilo_budget input -max 1165 {act_legal_i[15]}
ilo_budget input -max 1995 {act_pick_i[0]}
ilo_budget input -max 1995 {act_pick_i[1]}
ilo_budget input -max 1990 {act_pick_i[2]}
ilo_budget input -max 1990 {act_pick_i[3]}
ilo_budget input -max 1995 {act_pick_i[4]}
ilo_budget input -max 1995 {act_pick_i[5]}
ilo_budget input -max 1990 {act_pick_i[6]}
ilo_budget input -max 1990 {act_pick_i[7]}
ilo_budget input -max 1995 {act_pick_i[8]}
ilo_budget input -max 1995 {act_pick_i[9]}
ilo_budget input -max 1995 {act_pick_i[10]}
ilo_budget input -max 1995 {act_pick_i[11]}
ilo_budget input -max 1985 {act_pick_i[12]}
ilo_budget input -max 1985 {act_pick_i[13]}
ilo_budget input -max 1985 {act_pick_i[14]}
ilo_budget input -max 1735 {act_pick_i[15]}
ilo_budget input -max 1730 {act_pick_i[16]}
ilo_budget input -max 1730 {act_pick_i[17]}
ilo_budget input -max 1730 {act_pick_i[18]}
ilo_budget input -max 1755 {act_pick_i[19]}
ilo_budget input -max 1735 {act_pick_i[20]}
ilo_budget input -max 1695 {act_pick_i[21]}
ilo_budget input -max 1040 {alert_i}
ilo_budget input -max 875 {clear_legal_i}
ilo_budget input -max 2270 {col_pick_i[0]}
ilo_budget input -max 2270 {col_pick_i[1]}
ilo_budget input -max 2270 {col_pick_i[2]}
ilo_budget input -max 2270 {col_pick_i[3]}
ilo_budget input -max 2270 {col_pick_i[4]}
ilo_budget input -max 2270 {col_pick_i[5]}
ilo_budget input -max 2265 {col_pick_i[7]}
ilo_budget input -max 2265 {col_pick_i[8]}
ilo_budget input -max 2265 {col_pick_i[9]}
ilo_budget input -max 2265 {col_pick_i[10]}
ilo_budget input -max 2265 {col_pick_i[11]}
ilo_budget input -max 2265 {col_pick_i[12]}
ilo_budget input -max 2265 {col_pick_i[13]}
ilo_budget input -max 2265 {col_pick_i[14]}
ilo_budget input -max 2265 {col_pick_i[15]}
ilo_budget input -max 2265 {col_pick_i[16]}
ilo_budget input -max 2265 {col_pick_i[17]}
ilo_budget input -max 2265 {col_pick_i[18]}
ilo_budget input -max 2265 {col_pick_i[19]}
ilo_budget input -max 2265 {col_pick_i[20]}
ilo_budget input -max 2285 {col_pick_i[21]}
ilo_budget input -max 2285 {col_pick_i[22]}
ilo_budget input -max 2265 {col_pick_i[23]}
ilo_budget input -max 2265 {col_pick_i[24]}
ilo_budget input -max 2265 {col_pick_i[25]}
ilo_budget input -max 2265 {col_pick_i[26]}
ilo_budget input -max 2265 {col_pick_i[27]}
ilo_budget input -max 2265 {col_pick_i[28]}
ilo_budget input -max 2030 {col_pick_i[30]}
ilo_budget input -max 2025 {col_pick_i[31]}
ilo_budget input -max 2025 {col_pick_i[32]}
ilo_budget input -max 2025 {col_pick_i[33]}
ilo_budget input -max 1770 {col_pick_i[49]}
ilo_budget input -max 1765 {col_pick_i[50]}
ilo_budget input -max 1755 {col_pick_i[51]}
ilo_budget input -max 1765 {col_pick_i[52]}
ilo_budget input -max 1750 {col_pick_i[53]}
ilo_budget input -max 1760 {col_pick_i[54]}
ilo_budget input -max 2080 {col_pick_i[55]}
ilo_budget input -max 1680 {col_pick_i[56]}
ilo_budget input -max 455 {issue_hold_i}
ilo_budget input -max 1365 {mrw_legal_i}
ilo_budget input -max 1190 {pre_legal_i[0]}
ilo_budget input -max 1205 {pre_legal_i[1]}
ilo_budget input -max 1250 {pre_legal_i[2]}
ilo_budget input -max 1205 {pre_legal_i[3]}
ilo_budget input -max 1180 {pre_legal_i[4]}
ilo_budget input -max 1240 {pre_legal_i[5]}
ilo_budget input -max 1210 {pre_legal_i[6]}
ilo_budget input -max 1185 {pre_legal_i[7]}
ilo_budget input -max 1175 {pre_legal_i[8]}
ilo_budget input -max 1175 {pre_legal_i[9]}
ilo_budget input -max 1155 {pre_legal_i[10]}
ilo_budget input -max 1145 {pre_legal_i[11]}
ilo_budget input -max 1155 {pre_legal_i[12]}
ilo_budget input -max 1160 {pre_legal_i[13]}
ilo_budget input -max 1195 {pre_legal_i[14]}
ilo_budget input -max 1145 {pre_legal_i[15]}
ilo_budget input -max 1790 {pre_pick_i[0]}
ilo_budget input -max 1795 {pre_pick_i[1]}
ilo_budget input -max 1775 {pre_pick_i[2]}
ilo_budget input -max 1770 {pre_pick_i[3]}
ilo_budget input -max 1790 {pre_pick_i[4]}
ilo_budget input -max 1770 {pre_pick_i[5]}
ilo_budget input -max 1805 {pre_pick_i[6]}
ilo_budget input -max 1360 {prea_legal_i}
ilo_budget input -max 1160 {rd_legal_i[0]}
ilo_budget input -max 1280 {rd_legal_i[1]}
ilo_budget input -max 1225 {rd_legal_i[2]}
ilo_budget input -max 1245 {rd_legal_i[3]}
ilo_budget input -max 1135 {rd_legal_i[4]}
ilo_budget input -max 1200 {rd_legal_i[5]}
ilo_budget input -max 1215 {rd_legal_i[6]}
ilo_budget input -max 1205 {rd_legal_i[7]}
ilo_budget input -max 1215 {rd_legal_i[8]}
ilo_budget input -max 1165 {rd_legal_i[9]}
ilo_budget input -max 1105 {rd_legal_i[10]}
ilo_budget input -max 1165 {rd_legal_i[11]}
ilo_budget input -max 1150 {rd_legal_i[12]}
ilo_budget input -max 1210 {rd_legal_i[13]}
ilo_budget input -max 1210 {rd_legal_i[14]}
ilo_budget input -max 1205 {rd_legal_i[15]}
ilo_budget input -max 635 {recovery_busy_i}
ilo_budget input -max 2295 {ref_claim_i[0]}
ilo_budget input -max 2305 {ref_claim_i[1]}
ilo_budget input -max 2285 {ref_claim_i[2]}
ilo_budget input -max 2310 {ref_claim_i[3]}
ilo_budget input -max 2310 {ref_claim_i[4]}
ilo_budget input -max 2310 {ref_claim_i[5]}
ilo_budget input -max 2310 {ref_claim_i[6]}
ilo_budget input -max 2310 {ref_claim_i[7]}
ilo_budget input -max 2310 {ref_claim_i[8]}
ilo_budget input -max 2305 {ref_claim_i[9]}
ilo_budget input -max 2310 {ref_claim_i[10]}
ilo_budget input -max 2310 {ref_claim_i[11]}
ilo_budget input -max 2300 {ref_claim_i[12]}
ilo_budget input -max 2285 {ref_claim_i[13]}
ilo_budget input -max 2285 {ref_claim_i[14]}
ilo_budget input -max 2285 {ref_claim_i[15]}
ilo_budget input -max 235 {ref_cmd_i[32]}
ilo_budget input -max 220 {ref_cmd_i[33]}
ilo_budget input -max 220 {ref_cmd_i[34]}
ilo_budget input -max 220 {ref_cmd_i[35]}
ilo_budget input -max 225 {ref_cmd_i[38]}
ilo_budget input -max 265 {ref_cmd_i[39]}
ilo_budget input -max 345 {ref_cmd_i[40]}
ilo_budget input -max 220 {ref_pre_i[32]}
ilo_budget input -max 220 {ref_pre_i[33]}
ilo_budget input -max 220 {ref_pre_i[34]}
ilo_budget input -max 220 {ref_pre_i[35]}
ilo_budget input -max 220 {ref_pre_i[38]}
ilo_budget input -max 255 {ref_pre_i[39]}
ilo_budget input -max 260 {ref_pre_urgent_i}
ilo_budget input -max 1510 {ref_pre_valid_i}
ilo_budget input -max 325 {ref_urgent_i}
ilo_budget input -max 1670 {ref_valid_i}
ilo_budget input -max 1355 {refab_legal_i}
ilo_budget input -max 1220 {refpb_legal_i[0]}
ilo_budget input -max 1285 {refpb_legal_i[1]}
ilo_budget input -max 1280 {refpb_legal_i[2]}
ilo_budget input -max 1270 {refpb_legal_i[3]}
ilo_budget input -max 1250 {refpb_legal_i[4]}
ilo_budget input -max 1285 {refpb_legal_i[5]}
ilo_budget input -max 1230 {refpb_legal_i[6]}
ilo_budget input -max 1140 {refpb_legal_i[7]}
ilo_budget input -max 1240 {refpb_legal_i[8]}
ilo_budget input -max 1190 {refpb_legal_i[9]}
ilo_budget input -max 1185 {refpb_legal_i[10]}
ilo_budget input -max 1200 {refpb_legal_i[11]}
ilo_budget input -max 1175 {refpb_legal_i[12]}
ilo_budget input -max 1155 {refpb_legal_i[13]}
ilo_budget input -max 1200 {refpb_legal_i[14]}
ilo_budget input -max 1195 {refpb_legal_i[15]}
ilo_budget input -max 1495 {rty_cmd_i[1]}
ilo_budget input -max 1445 {rty_cmd_i[2]}
ilo_budget input -max 1485 {rty_cmd_i[3]}
ilo_budget input -max 1480 {rty_cmd_i[4]}
ilo_budget input -max 1480 {rty_cmd_i[5]}
ilo_budget input -max 1455 {rty_cmd_i[6]}
ilo_budget input -max 1485 {rty_cmd_i[7]}
ilo_budget input -max 1480 {rty_cmd_i[8]}
ilo_budget input -max 1505 {rty_cmd_i[9]}
ilo_budget input -max 1500 {rty_cmd_i[10]}
ilo_budget input -max 1505 {rty_cmd_i[11]}
ilo_budget input -max 1505 {rty_cmd_i[12]}
ilo_budget input -max 1935 {rty_cmd_i[13]}
ilo_budget input -max 1935 {rty_cmd_i[14]}
ilo_budget input -max 1935 {rty_cmd_i[15]}
ilo_budget input -max 1925 {rty_cmd_i[16]}
ilo_budget input -max 1875 {rty_cmd_i[17]}
ilo_budget input -max 1870 {rty_cmd_i[18]}
ilo_budget input -max 1890 {rty_cmd_i[19]}
ilo_budget input -max 1885 {rty_cmd_i[20]}
ilo_budget input -max 1890 {rty_cmd_i[21]}
ilo_budget input -max 1890 {rty_cmd_i[22]}
ilo_budget input -max 1890 {rty_cmd_i[23]}
ilo_budget input -max 1890 {rty_cmd_i[24]}
ilo_budget input -max 1915 {rty_cmd_i[25]}
ilo_budget input -max 1915 {rty_cmd_i[26]}
ilo_budget input -max 1915 {rty_cmd_i[27]}
ilo_budget input -max 1915 {rty_cmd_i[28]}
ilo_budget input -max 1890 {rty_cmd_i[29]}
ilo_budget input -max 1890 {rty_cmd_i[30]}
ilo_budget input -max 1925 {rty_cmd_i[31]}
ilo_budget input -max 1405 {rty_cmd_i[32]}
ilo_budget input -max 1410 {rty_cmd_i[33]}
ilo_budget input -max 1410 {rty_cmd_i[34]}
ilo_budget input -max 1420 {rty_cmd_i[35]}
ilo_budget input -max 1525 {rty_cmd_i[36]}
ilo_budget input -max 1505 {rty_cmd_i[37]}
ilo_budget input -max 1400 {rty_cmd_i[38]}
ilo_budget input -max 1395 {rty_cmd_i[39]}
ilo_budget input -max 1465 {rty_cmd_i[40]}
ilo_budget input -max 1435 {rty_cmd_i[41]}
ilo_budget input -max 2235 {rty_col_i[0]}
ilo_budget input -max 2235 {rty_col_i[1]}
ilo_budget input -max 2235 {rty_col_i[2]}
ilo_budget input -max 2235 {rty_col_i[3]}
ilo_budget input -max 2235 {rty_col_i[4]}
ilo_budget input -max 2235 {rty_col_i[5]}
ilo_budget input -max 2235 {rty_col_i[6]}
ilo_budget input -max 2235 {rty_col_i[7]}
ilo_budget input -max 2235 {rty_col_i[8]}
ilo_budget input -max 2235 {rty_col_i[9]}
ilo_budget input -max 2235 {rty_col_i[10]}
ilo_budget input -max 2235 {rty_col_i[11]}
ilo_budget input -max 2235 {rty_col_i[12]}
ilo_budget input -max 2235 {rty_col_i[13]}
ilo_budget input -max 2235 {rty_col_i[14]}
ilo_budget input -max 2235 {rty_col_i[15]}
ilo_budget input -max 2235 {rty_col_i[16]}
ilo_budget input -max 2235 {rty_col_i[17]}
ilo_budget input -max 2235 {rty_col_i[18]}
ilo_budget input -max 2235 {rty_col_i[19]}
ilo_budget input -max 2235 {rty_col_i[20]}
ilo_budget input -max 2235 {rty_col_i[21]}
ilo_budget input -max 2235 {rty_col_i[22]}
ilo_budget input -max 2235 {rty_col_i[23]}
ilo_budget input -max 2235 {rty_col_i[24]}
ilo_budget input -max 2235 {rty_col_i[25]}
ilo_budget input -max 2235 {rty_col_i[26]}
ilo_budget input -max 2235 {rty_col_i[27]}
ilo_budget input -max 2235 {rty_col_i[28]}
ilo_budget input -max 2235 {rty_col_i[29]}
ilo_budget input -max 2240 {rty_col_i[30]}
ilo_budget input -max 2265 {rty_col_i[31]}
ilo_budget input -max 1290 {rty_valid_i}
ilo_budget input -max 950 {seq_cmd_i[1]}
ilo_budget input -max 930 {seq_cmd_i[2]}
ilo_budget input -max 935 {seq_cmd_i[3]}
ilo_budget input -max 935 {seq_cmd_i[4]}
ilo_budget input -max 955 {seq_cmd_i[5]}
ilo_budget input -max 950 {seq_cmd_i[6]}
ilo_budget input -max 960 {seq_cmd_i[7]}
ilo_budget input -max 960 {seq_cmd_i[8]}
ilo_budget input -max 945 {seq_cmd_i[9]}
ilo_budget input -max 945 {seq_cmd_i[10]}
ilo_budget input -max 905 {seq_cmd_i[11]}
ilo_budget input -max 940 {seq_cmd_i[12]}
ilo_budget input -max 640 {seq_cmd_i[38]}
ilo_budget input -max 565 {seq_cmd_i[39]}
ilo_budget input -max 455 {seq_cmd_i[40]}
ilo_budget input -max 580 {seq_cmd_i[41]}
ilo_budget input -max 735 {seq_valid_i}
ilo_budget input -max 245 {win_room_i}
ilo_budget input -max 1160 {wr_legal_i[0]}
ilo_budget input -max 1285 {wr_legal_i[1]}
ilo_budget input -max 1235 {wr_legal_i[2]}
ilo_budget input -max 1250 {wr_legal_i[3]}
ilo_budget input -max 1125 {wr_legal_i[4]}
ilo_budget input -max 1200 {wr_legal_i[5]}
ilo_budget input -max 1220 {wr_legal_i[6]}
ilo_budget input -max 1215 {wr_legal_i[7]}
ilo_budget input -max 1230 {wr_legal_i[8]}
ilo_budget input -max 1175 {wr_legal_i[9]}
ilo_budget input -max 1095 {wr_legal_i[10]}
ilo_budget input -max 1165 {wr_legal_i[11]}
ilo_budget input -max 1160 {wr_legal_i[12]}
ilo_budget input -max 1210 {wr_legal_i[13]}
ilo_budget input -max 1215 {wr_legal_i[14]}
ilo_budget input -max 1200 {wr_legal_i[15]}
ilo_budget output -max 130 {act_gnt_o}
ilo_budget output -max 2175 {block_o[0]}
ilo_budget output -max 2035 {block_o[4]}
ilo_budget output -max 1960 {block_o[5]}
ilo_budget output -max 2100 {block_o[6]}
ilo_budget output -max 480 {col_gnt_o}
ilo_budget output -max 1545 {col_issue_o[0]}
ilo_budget output -max 1990 {col_issue_o[1]}
ilo_budget output -max 1990 {col_issue_o[2]}
ilo_budget output -max 1990 {col_issue_o[3]}
ilo_budget output -max 1995 {col_issue_o[4]}
ilo_budget output -max 1995 {col_issue_o[5]}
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
ilo_budget output -max 1890 {col_issue_o[24]}
ilo_budget output -max 1845 {col_issue_o[25]}
ilo_budget output -max 1885 {col_issue_o[26]}
ilo_budget output -max 1735 {col_issue_o[27]}
ilo_budget output -max 1685 {col_issue_o[28]}
ilo_budget output -max 1890 {col_issue_o[29]}
ilo_budget output -max 2215 {col_issue_o[30]}
ilo_budget output -max 2215 {col_issue_o[31]}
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
ilo_budget output -max 145 {ref_pre_gnt_o}
ilo_budget output -max 520 {rty_gnt_o}
ilo_budget output -max 410 {seq_gnt_o}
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
ilo_budget output -max 2100 {slots_o[32]}
ilo_budget output -max 2095 {slots_o[33]}
ilo_budget output -max 2080 {slots_o[34]}
ilo_budget output -max 2065 {slots_o[35]}
ilo_budget output -max 2160 {slots_o[36]}
ilo_budget output -max 2170 {slots_o[37]}
ilo_budget output -max 2155 {slots_o[38]}
ilo_budget output -max 2155 {slots_o[39]}
ilo_budget output -max 2170 {slots_o[40]}
ilo_budget output -max 2170 {slots_o[41]}
ilo_budget output -max 2155 {slots_o[42]}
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
ilo_budget output -max 2175 {slots_o[60]}
ilo_budget output -max 2175 {slots_o[61]}
ilo_budget output -max 2175 {slots_o[62]}
ilo_budget output -max 2175 {slots_o[63]}
ilo_budget output -max 2175 {slots_o[64]}
ilo_budget output -max 2175 {slots_o[65]}
ilo_budget output -max 2175 {slots_o[66]}
ilo_budget output -max 2185 {slots_o[67]}
ilo_budget output -max 2175 {slots_o[68]}
ilo_budget output -max 2175 {slots_o[69]}
ilo_budget output -max 2175 {slots_o[70]}
ilo_budget output -max 2175 {slots_o[71]}
ilo_budget output -max 2175 {slots_o[72]}
ilo_budget output -max 2175 {slots_o[73]}
ilo_budget output -max 2185 {slots_o[74]}
ilo_budget output -max 2140 {slots_o[75]}
ilo_budget output -max 2135 {slots_o[76]}
ilo_budget output -max 2115 {slots_o[77]}
ilo_budget output -max 2060 {slots_o[78]}
ilo_budget output -max 2155 {slots_o[79]}
ilo_budget output -max 2140 {slots_o[80]}
ilo_budget output -max 2175 {slots_o[81]}
ilo_budget output -max 2175 {slots_o[82]}
ilo_budget output -max 2180 {slots_o[83]}
ilo_budget output -max 2180 {slots_o[84]}
ilo_budget output -max 2140 {slots_o[85]}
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
ilo_budget output -max 2115 {slots_o[118]}
ilo_budget output -max 2160 {slots_o[119]}
ilo_budget output -max 2140 {slots_o[120]}
ilo_budget output -max 2120 {slots_o[121]}
ilo_budget output -max 2175 {slots_o[122]}
ilo_budget output -max 2175 {slots_o[123]}
ilo_budget output -max 2160 {slots_o[124]}
ilo_budget output -max 2170 {slots_o[125]}
ilo_budget output -max 2155 {slots_o[126]}
ilo_budget output -max 2165 {slots_o[127]}
ilo_budget output -max 2160 {slots_o[128]}
ilo_budget output -max 2155 {slots_o[129]}
ilo_budget output -max 2145 {slots_o[130]}
ilo_budget output -max 2150 {slots_o[131]}
ilo_budget output -max 2150 {slots_o[132]}
ilo_budget output -max 2150 {slots_o[133]}
ilo_budget output -max 2150 {slots_o[134]}
ilo_budget output -max 2150 {slots_o[135]}
ilo_budget output -max 2150 {slots_o[136]}
ilo_budget output -max 2150 {slots_o[137]}
ilo_budget output -max 2140 {slots_o[138]}
ilo_budget output -max 2145 {slots_o[139]}
ilo_budget output -max 2140 {slots_o[140]}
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
ilo_budget output -max 2120 {slots_o[161]}
ilo_budget output -max 2120 {slots_o[162]}
ilo_budget output -max 2105 {slots_o[163]}
ilo_budget output -max 2130 {slots_o[164]}
ilo_budget output -max 2135 {slots_o[165]}
ilo_budget output -max 2170 {slots_o[166]}
ilo_budget output -max 2165 {slots_o[167]}
ilo_budget output -max 2150 {slots_o[168]}
ilo_budget output -max 2150 {slots_o[169]}
ilo_budget output -max 2170 {slots_o[170]}
ilo_budget output -max 2160 {slots_o[171]}
