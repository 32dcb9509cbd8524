# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -max port budgets of ilo_retry from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {bank_col_legal_i[0]}
ilo_untimed input {bank_col_legal_i[1]}
ilo_untimed input {bank_col_legal_i[2]}
ilo_untimed input {bank_col_legal_i[3]}
ilo_untimed input {bank_col_legal_i[4]}
ilo_untimed input {bank_col_legal_i[5]}
ilo_untimed input {bank_col_legal_i[6]}
ilo_untimed input {bank_col_legal_i[7]}
ilo_untimed input {bank_col_legal_i[8]}
ilo_untimed input {bank_col_legal_i[9]}
ilo_untimed input {bank_col_legal_i[10]}
ilo_untimed input {bank_col_legal_i[11]}
ilo_untimed input {bank_col_legal_i[12]}
ilo_untimed input {bank_col_legal_i[13]}
ilo_untimed input {bank_col_legal_i[14]}
ilo_untimed input {bank_col_legal_i[15]}
ilo_untimed input {rd_legal_i[0]}
ilo_untimed input {rd_legal_i[1]}
ilo_untimed input {rd_legal_i[2]}
ilo_untimed input {rd_legal_i[3]}
ilo_untimed input {rd_legal_i[4]}
ilo_untimed input {rd_legal_i[5]}
ilo_untimed input {rd_legal_i[6]}
ilo_untimed input {rd_legal_i[7]}
ilo_untimed input {rd_legal_i[8]}
ilo_untimed input {rd_legal_i[9]}
ilo_untimed input {rd_legal_i[10]}
ilo_untimed input {rd_legal_i[11]}
ilo_untimed input {rd_legal_i[12]}
ilo_untimed input {rd_legal_i[13]}
ilo_untimed input {rd_legal_i[14]}
ilo_untimed input {rd_legal_i[15]}
ilo_untimed input {slots_i[0]}
ilo_untimed input {slots_i[1]}
ilo_untimed input {slots_i[2]}
ilo_untimed input {slots_i[3]}
ilo_untimed input {slots_i[4]}
ilo_untimed input {slots_i[5]}
ilo_untimed input {slots_i[6]}
ilo_untimed input {slots_i[7]}
ilo_untimed input {slots_i[8]}
ilo_untimed input {slots_i[9]}
ilo_untimed input {slots_i[10]}
ilo_untimed input {slots_i[11]}
ilo_untimed input {slots_i[12]}
ilo_untimed input {slots_i[13]}
ilo_untimed input {slots_i[14]}
ilo_untimed input {slots_i[15]}
ilo_untimed input {slots_i[16]}
ilo_untimed input {slots_i[17]}
ilo_untimed input {slots_i[18]}
ilo_untimed input {slots_i[19]}
ilo_untimed input {slots_i[20]}
ilo_untimed input {slots_i[21]}
ilo_untimed input {slots_i[22]}
ilo_untimed input {slots_i[23]}
ilo_untimed input {slots_i[24]}
ilo_untimed input {slots_i[25]}
ilo_untimed input {slots_i[26]}
ilo_untimed input {slots_i[27]}
ilo_untimed input {slots_i[28]}
ilo_untimed input {slots_i[29]}
ilo_untimed input {slots_i[30]}
ilo_untimed input {slots_i[31]}
ilo_untimed input {slots_i[43]}
ilo_untimed input {slots_i[44]}
ilo_untimed input {slots_i[45]}
ilo_untimed input {slots_i[46]}
ilo_untimed input {slots_i[47]}
ilo_untimed input {slots_i[48]}
ilo_untimed input {slots_i[49]}
ilo_untimed input {slots_i[50]}
ilo_untimed input {slots_i[51]}
ilo_untimed input {slots_i[52]}
ilo_untimed input {slots_i[53]}
ilo_untimed input {slots_i[54]}
ilo_untimed input {slots_i[55]}
ilo_untimed input {slots_i[56]}
ilo_untimed input {slots_i[57]}
ilo_untimed input {slots_i[58]}
ilo_untimed input {slots_i[59]}
ilo_untimed input {slots_i[87]}
ilo_untimed input {slots_i[88]}
ilo_untimed input {slots_i[89]}
ilo_untimed input {slots_i[90]}
ilo_untimed input {slots_i[91]}
ilo_untimed input {slots_i[92]}
ilo_untimed input {slots_i[93]}
ilo_untimed input {slots_i[94]}
ilo_untimed input {slots_i[95]}
ilo_untimed input {slots_i[96]}
ilo_untimed input {slots_i[97]}
ilo_untimed input {slots_i[98]}
ilo_untimed input {slots_i[103]}
ilo_untimed input {slots_i[104]}
ilo_untimed input {slots_i[105]}
ilo_untimed input {slots_i[106]}
ilo_untimed input {slots_i[107]}
ilo_untimed input {slots_i[108]}
ilo_untimed input {slots_i[109]}
ilo_untimed input {slots_i[110]}
ilo_untimed input {slots_i[111]}
ilo_untimed input {slots_i[112]}
ilo_untimed input {slots_i[113]}
ilo_untimed input {slots_i[114]}
ilo_untimed input {slots_i[115]}
ilo_untimed input {slots_i[116]}
ilo_untimed input {slots_i[117]}
ilo_untimed input {slots_i[142]}
ilo_untimed input {slots_i[143]}
ilo_untimed input {slots_i[144]}
ilo_untimed input {slots_i[145]}
ilo_untimed input {slots_i[146]}
ilo_untimed input {slots_i[147]}
ilo_untimed input {slots_i[148]}
ilo_untimed input {slots_i[149]}
ilo_untimed input {slots_i[150]}
ilo_untimed input {slots_i[151]}
ilo_untimed input {slots_i[152]}
ilo_untimed input {slots_i[153]}
ilo_untimed input {slots_i[154]}
ilo_untimed input {slots_i[155]}
ilo_untimed input {slots_i[156]}
ilo_untimed input {slots_i[157]}
ilo_untimed input {slots_i[158]}
ilo_untimed input {slots_i[159]}
ilo_untimed input {slots_i[160]}
ilo_untimed input {timing_i[0]}
ilo_untimed input {timing_i[1]}
ilo_untimed input {timing_i[2]}
ilo_untimed input {timing_i[18]}
ilo_untimed input {timing_i[19]}
ilo_untimed input {timing_i[20]}
ilo_untimed input {timing_i[21]}
ilo_untimed input {timing_i[22]}
ilo_untimed input {timing_i[23]}
ilo_untimed input {timing_i[24]}
ilo_untimed input {timing_i[25]}
ilo_untimed input {timing_i[26]}
ilo_untimed input {timing_i[39]}
ilo_untimed input {timing_i[40]}
ilo_untimed input {timing_i[41]}
ilo_untimed input {timing_i[42]}
ilo_untimed input {timing_i[43]}
ilo_untimed input {timing_i[44]}
ilo_untimed input {timing_i[45]}
ilo_untimed input {timing_i[46]}
ilo_untimed input {timing_i[47]}
ilo_untimed input {timing_i[48]}
ilo_untimed input {timing_i[49]}
ilo_untimed input {timing_i[50]}
ilo_untimed input {timing_i[51]}
ilo_untimed input {timing_i[52]}
ilo_untimed input {timing_i[53]}
ilo_untimed input {timing_i[54]}
ilo_untimed input {timing_i[55]}
ilo_untimed input {timing_i[56]}
ilo_untimed input {timing_i[57]}
ilo_untimed input {timing_i[58]}
ilo_untimed input {timing_i[59]}
ilo_untimed input {timing_i[60]}
ilo_untimed input {timing_i[61]}
ilo_untimed input {timing_i[62]}
ilo_untimed input {timing_i[63]}
ilo_untimed input {timing_i[64]}
ilo_untimed input {timing_i[65]}
ilo_untimed input {timing_i[66]}
ilo_untimed input {timing_i[67]}
ilo_untimed input {timing_i[68]}
ilo_untimed input {timing_i[69]}
ilo_untimed input {timing_i[70]}
ilo_untimed input {timing_i[71]}
ilo_untimed input {timing_i[72]}
ilo_untimed input {timing_i[73]}
ilo_untimed input {timing_i[74]}
ilo_untimed input {timing_i[75]}
ilo_untimed input {timing_i[76]}
ilo_untimed input {timing_i[77]}
ilo_untimed input {timing_i[78]}
ilo_untimed input {timing_i[79]}
ilo_untimed input {timing_i[80]}
ilo_untimed input {timing_i[81]}
ilo_untimed input {timing_i[82]}
ilo_untimed input {timing_i[83]}
ilo_untimed input {timing_i[84]}
ilo_untimed input {timing_i[85]}
ilo_untimed input {timing_i[86]}
ilo_untimed input {timing_i[87]}
ilo_untimed input {timing_i[88]}
ilo_untimed input {timing_i[89]}
ilo_untimed input {timing_i[90]}
ilo_untimed input {timing_i[91]}
ilo_untimed input {timing_i[92]}
ilo_untimed input {timing_i[93]}
ilo_untimed input {timing_i[94]}
ilo_untimed input {timing_i[95]}
ilo_untimed input {timing_i[96]}
ilo_untimed input {timing_i[97]}
ilo_untimed input {timing_i[98]}
ilo_untimed input {timing_i[99]}
ilo_untimed input {timing_i[100]}
ilo_untimed input {timing_i[101]}
ilo_untimed input {timing_i[102]}
ilo_untimed input {timing_i[103]}
ilo_untimed input {timing_i[104]}
ilo_untimed input {timing_i[105]}
ilo_untimed input {timing_i[106]}
ilo_untimed input {timing_i[107]}
ilo_untimed input {timing_i[108]}
ilo_untimed input {timing_i[109]}
ilo_untimed input {timing_i[110]}
ilo_untimed input {timing_i[111]}
ilo_untimed input {timing_i[112]}
ilo_untimed input {timing_i[113]}
ilo_untimed input {timing_i[114]}
ilo_untimed input {timing_i[115]}
ilo_untimed input {timing_i[116]}
ilo_untimed input {timing_i[117]}
ilo_untimed input {timing_i[118]}
ilo_untimed input {timing_i[119]}
ilo_untimed input {timing_i[120]}
ilo_untimed input {timing_i[121]}
ilo_untimed input {timing_i[122]}
ilo_untimed input {timing_i[123]}
ilo_untimed input {timing_i[124]}
ilo_untimed input {timing_i[125]}
ilo_untimed input {timing_i[126]}
ilo_untimed input {timing_i[127]}
ilo_untimed input {timing_i[128]}
ilo_untimed input {timing_i[129]}
ilo_untimed input {timing_i[130]}
ilo_untimed input {timing_i[131]}
ilo_untimed input {timing_i[132]}
ilo_untimed input {timing_i[133]}
ilo_untimed input {timing_i[134]}
ilo_untimed input {timing_i[135]}
ilo_untimed input {timing_i[136]}
ilo_untimed input {timing_i[137]}
ilo_untimed input {timing_i[138]}
ilo_untimed input {timing_i[139]}
ilo_untimed input {timing_i[140]}
ilo_untimed input {timing_i[141]}
ilo_untimed input {timing_i[142]}
ilo_untimed input {timing_i[143]}
ilo_untimed input {timing_i[144]}
ilo_untimed input {timing_i[145]}
ilo_untimed input {timing_i[146]}
ilo_untimed input {timing_i[147]}
ilo_untimed input {timing_i[148]}
ilo_untimed input {timing_i[149]}
ilo_untimed input {timing_i[150]}
ilo_untimed input {timing_i[151]}
ilo_untimed input {timing_i[152]}
ilo_untimed input {timing_i[153]}
ilo_untimed input {timing_i[154]}
ilo_untimed input {timing_i[155]}
ilo_untimed input {timing_i[156]}
ilo_untimed input {timing_i[157]}
ilo_untimed input {timing_i[158]}
ilo_untimed input {timing_i[159]}
ilo_untimed input {timing_i[160]}
ilo_untimed input {timing_i[161]}
ilo_untimed input {timing_i[162]}
ilo_untimed input {timing_i[163]}
ilo_untimed input {timing_i[164]}
ilo_untimed input {timing_i[165]}
ilo_untimed input {timing_i[166]}
ilo_untimed input {timing_i[167]}
ilo_untimed input {timing_i[168]}
ilo_untimed input {timing_i[169]}
ilo_untimed input {timing_i[170]}
ilo_untimed input {timing_i[171]}
ilo_untimed input {timing_i[172]}
ilo_untimed input {timing_i[173]}
ilo_untimed input {timing_i[174]}
ilo_untimed input {timing_i[175]}
ilo_untimed input {timing_i[176]}
ilo_untimed input {wr_legal_i[0]}
ilo_untimed input {wr_legal_i[1]}
ilo_untimed input {wr_legal_i[2]}
ilo_untimed input {wr_legal_i[3]}
ilo_untimed input {wr_legal_i[4]}
ilo_untimed input {wr_legal_i[5]}
ilo_untimed input {wr_legal_i[6]}
ilo_untimed input {wr_legal_i[7]}
ilo_untimed input {wr_legal_i[8]}
ilo_untimed input {wr_legal_i[9]}
ilo_untimed input {wr_legal_i[10]}
ilo_untimed input {wr_legal_i[11]}
ilo_untimed input {wr_legal_i[12]}
ilo_untimed input {wr_legal_i[13]}
ilo_untimed input {wr_legal_i[14]}
ilo_untimed input {wr_legal_i[15]}
ilo_untimed output {cmd_event_o[27]}
ilo_untimed output {cmd_event_o[28]}
ilo_untimed output {cmd_event_o[29]}
ilo_untimed output {cmd_event_o[30]}
ilo_untimed output {cmd_event_o[31]}
ilo_untimed output {cmd_event_o[32]}
ilo_untimed output {cmd_event_o[33]}
ilo_untimed output {cmd_event_o[34]}
ilo_untimed output {cmd_event_o[35]}
ilo_untimed output {cmd_event_o[36]}
ilo_untimed output {cmd_event_o[37]}
ilo_untimed output {cmd_event_o[38]}
ilo_untimed output {cmd_event_o[39]}
ilo_untimed output {cmd_event_o[40]}
ilo_untimed output {cmd_event_o[41]}
ilo_untimed output {cmd_event_o[42]}
ilo_untimed output {cmd_event_o[43]}
ilo_untimed output {cmd_event_o[44]}
ilo_untimed output {cmd_event_o[45]}
ilo_untimed output {cmd_event_o[46]}
ilo_untimed output {cmd_event_o[47]}
ilo_untimed output {cmd_event_o[48]}
ilo_untimed output {cmd_event_o[49]}
ilo_untimed output {cmd_event_o[50]}
ilo_untimed output {cmd_event_o[51]}
ilo_untimed output {owed_back_o[0]}
ilo_untimed output {owed_back_o[1]}
ilo_untimed output {owed_back_o[2]}
ilo_untimed output {owed_back_o[3]}
ilo_untimed output {owed_back_o[4]}
ilo_untimed output {owed_back_o[5]}
ilo_untimed output {owed_back_o[6]}
ilo_untimed output {owed_back_o[7]}
ilo_untimed output {owed_back_o[8]}
ilo_untimed output {owed_back_o[9]}
ilo_untimed output {owed_back_o[10]}
ilo_untimed output {owed_back_o[11]}
ilo_untimed output {owed_back_o[12]}
ilo_untimed output {owed_back_o[13]}
ilo_untimed output {owed_back_o[14]}
ilo_untimed output {owed_back_o[15]}
ilo_untimed output {owed_back_o[16]}
ilo_untimed output {owed_back_o[17]}
ilo_untimed output {owed_back_o[18]}
ilo_untimed output {owed_back_o[19]}
ilo_untimed output {owed_back_o[20]}
ilo_untimed output {owed_back_o[21]}
ilo_untimed output {owed_back_o[22]}
ilo_untimed output {owed_back_o[23]}
ilo_untimed output {owed_back_o[24]}
ilo_untimed output {owed_back_o[25]}
ilo_untimed output {owed_back_o[26]}
ilo_untimed output {owed_back_o[27]}
ilo_untimed output {owed_back_o[28]}
ilo_untimed output {owed_back_o[29]}
ilo_untimed output {owed_back_o[30]}
ilo_untimed output {owed_back_o[31]}
ilo_untimed output {owed_back_o[36]}
ilo_untimed output {owed_back_o[37]}
ilo_untimed output {rty_cmd_o[0]}
ilo_untimed output {rty_cmd_o[42]}
ilo_budget input -max 2240 {act_legal_i[0]}
ilo_budget input -max 2265 {act_legal_i[1]}
ilo_budget input -max 2265 {act_legal_i[2]}
ilo_budget input -max 2265 {act_legal_i[3]}
ilo_budget input -max 2225 {act_legal_i[4]}
ilo_budget input -max 2265 {act_legal_i[5]}
ilo_budget input -max 2260 {act_legal_i[6]}
ilo_budget input -max 2265 {act_legal_i[7]}
ilo_budget input -max 2235 {act_legal_i[8]}
ilo_budget input -max 2265 {act_legal_i[9]}
ilo_budget input -max 2265 {act_legal_i[10]}
ilo_budget input -max 2265 {act_legal_i[11]}
ilo_budget input -max 2230 {act_legal_i[12]}
ilo_budget input -max 2265 {act_legal_i[13]}
ilo_budget input -max 2265 {act_legal_i[14]}
ilo_budget input -max 2265 {act_legal_i[15]}
ilo_budget input -max 975 {alert_enable_i}
ilo_budget input -max 320 {alert_fatal_i[0]}
ilo_budget input -max 340 {alert_fatal_i[1]}
ilo_budget input -max 365 {alert_fatal_i[2]}
ilo_budget input -max 365 {alert_fatal_i[3]}
ilo_budget input -max 2255 {bank_act_legal_i[0]}
ilo_budget input -max 2260 {bank_act_legal_i[1]}
ilo_budget input -max 2260 {bank_act_legal_i[2]}
ilo_budget input -max 2260 {bank_act_legal_i[3]}
ilo_budget input -max 2265 {bank_act_legal_i[4]}
ilo_budget input -max 2260 {bank_act_legal_i[5]}
ilo_budget input -max 2255 {bank_act_legal_i[6]}
ilo_budget input -max 2260 {bank_act_legal_i[7]}
ilo_budget input -max 2255 {bank_act_legal_i[8]}
ilo_budget input -max 2255 {bank_act_legal_i[9]}
ilo_budget input -max 2260 {bank_act_legal_i[10]}
ilo_budget input -max 2255 {bank_act_legal_i[11]}
ilo_budget input -max 2250 {bank_act_legal_i[12]}
ilo_budget input -max 2275 {bank_act_legal_i[13]}
ilo_budget input -max 2255 {bank_act_legal_i[14]}
ilo_budget input -max 2280 {bank_act_legal_i[15]}
ilo_budget input -max 1305 {bank_open_i[0]}
ilo_budget input -max 1325 {bank_open_i[1]}
ilo_budget input -max 1320 {bank_open_i[2]}
ilo_budget input -max 1305 {bank_open_i[3]}
ilo_budget input -max 1310 {bank_open_i[4]}
ilo_budget input -max 1305 {bank_open_i[5]}
ilo_budget input -max 1325 {bank_open_i[6]}
ilo_budget input -max 1305 {bank_open_i[7]}
ilo_budget input -max 1305 {bank_open_i[8]}
ilo_budget input -max 1325 {bank_open_i[9]}
ilo_budget input -max 1325 {bank_open_i[10]}
ilo_budget input -max 1305 {bank_open_i[11]}
ilo_budget input -max 1320 {bank_open_i[12]}
ilo_budget input -max 1315 {bank_open_i[13]}
ilo_budget input -max 1325 {bank_open_i[14]}
ilo_budget input -max 1330 {bank_open_i[15]}
ilo_budget input -max 235 {bank_row_i[0]}
ilo_budget input -max 235 {bank_row_i[1]}
ilo_budget input -max 235 {bank_row_i[2]}
ilo_budget input -max 235 {bank_row_i[3]}
ilo_budget input -max 235 {bank_row_i[4]}
ilo_budget input -max 235 {bank_row_i[5]}
ilo_budget input -max 235 {bank_row_i[6]}
ilo_budget input -max 235 {bank_row_i[7]}
ilo_budget input -max 235 {bank_row_i[8]}
ilo_budget input -max 235 {bank_row_i[9]}
ilo_budget input -max 235 {bank_row_i[10]}
ilo_budget input -max 235 {bank_row_i[11]}
ilo_budget input -max 240 {bank_row_i[12]}
ilo_budget input -max 235 {bank_row_i[13]}
ilo_budget input -max 235 {bank_row_i[14]}
ilo_budget input -max 240 {bank_row_i[15]}
ilo_budget input -max 235 {bank_row_i[16]}
ilo_budget input -max 235 {bank_row_i[17]}
ilo_budget input -max 235 {bank_row_i[18]}
ilo_budget input -max 235 {bank_row_i[19]}
ilo_budget input -max 240 {bank_row_i[20]}
ilo_budget input -max 235 {bank_row_i[21]}
ilo_budget input -max 240 {bank_row_i[22]}
ilo_budget input -max 240 {bank_row_i[23]}
ilo_budget input -max 235 {bank_row_i[24]}
ilo_budget input -max 235 {bank_row_i[25]}
ilo_budget input -max 235 {bank_row_i[26]}
ilo_budget input -max 240 {bank_row_i[27]}
ilo_budget input -max 240 {bank_row_i[28]}
ilo_budget input -max 240 {bank_row_i[29]}
ilo_budget input -max 235 {bank_row_i[30]}
ilo_budget input -max 235 {bank_row_i[31]}
ilo_budget input -max 235 {bank_row_i[32]}
ilo_budget input -max 235 {bank_row_i[33]}
ilo_budget input -max 235 {bank_row_i[34]}
ilo_budget input -max 235 {bank_row_i[35]}
ilo_budget input -max 235 {bank_row_i[36]}
ilo_budget input -max 235 {bank_row_i[37]}
ilo_budget input -max 235 {bank_row_i[38]}
ilo_budget input -max 235 {bank_row_i[39]}
ilo_budget input -max 235 {bank_row_i[40]}
ilo_budget input -max 235 {bank_row_i[41]}
ilo_budget input -max 235 {bank_row_i[42]}
ilo_budget input -max 235 {bank_row_i[43]}
ilo_budget input -max 235 {bank_row_i[44]}
ilo_budget input -max 235 {bank_row_i[45]}
ilo_budget input -max 235 {bank_row_i[46]}
ilo_budget input -max 235 {bank_row_i[47]}
ilo_budget input -max 235 {bank_row_i[48]}
ilo_budget input -max 235 {bank_row_i[49]}
ilo_budget input -max 235 {bank_row_i[50]}
ilo_budget input -max 235 {bank_row_i[51]}
ilo_budget input -max 235 {bank_row_i[52]}
ilo_budget input -max 235 {bank_row_i[53]}
ilo_budget input -max 235 {bank_row_i[54]}
ilo_budget input -max 235 {bank_row_i[55]}
ilo_budget input -max 235 {bank_row_i[56]}
ilo_budget input -max 240 {bank_row_i[57]}
ilo_budget input -max 240 {bank_row_i[58]}
ilo_budget input -max 235 {bank_row_i[59]}
ilo_budget input -max 230 {bank_row_i[60]}
ilo_budget input -max 235 {bank_row_i[61]}
ilo_budget input -max 235 {bank_row_i[62]}
ilo_budget input -max 230 {bank_row_i[63]}
ilo_budget input -max 230 {bank_row_i[64]}
ilo_budget input -max 230 {bank_row_i[65]}
ilo_budget input -max 230 {bank_row_i[66]}
ilo_budget input -max 230 {bank_row_i[67]}
ilo_budget input -max 235 {bank_row_i[68]}
ilo_budget input -max 235 {bank_row_i[69]}
ilo_budget input -max 235 {bank_row_i[70]}
ilo_budget input -max 230 {bank_row_i[71]}
ilo_budget input -max 240 {bank_row_i[72]}
ilo_budget input -max 235 {bank_row_i[73]}
ilo_budget input -max 235 {bank_row_i[74]}
ilo_budget input -max 230 {bank_row_i[75]}
ilo_budget input -max 240 {bank_row_i[76]}
ilo_budget input -max 235 {bank_row_i[77]}
ilo_budget input -max 230 {bank_row_i[78]}
ilo_budget input -max 230 {bank_row_i[79]}
ilo_budget input -max 230 {bank_row_i[80]}
ilo_budget input -max 230 {bank_row_i[81]}
ilo_budget input -max 230 {bank_row_i[82]}
ilo_budget input -max 235 {bank_row_i[83]}
ilo_budget input -max 235 {bank_row_i[84]}
ilo_budget input -max 235 {bank_row_i[85]}
ilo_budget input -max 230 {bank_row_i[86]}
ilo_budget input -max 235 {bank_row_i[87]}
ilo_budget input -max 240 {bank_row_i[88]}
ilo_budget input -max 235 {bank_row_i[89]}
ilo_budget input -max 230 {bank_row_i[90]}
ilo_budget input -max 235 {bank_row_i[91]}
ilo_budget input -max 235 {bank_row_i[92]}
ilo_budget input -max 230 {bank_row_i[93]}
ilo_budget input -max 230 {bank_row_i[94]}
ilo_budget input -max 230 {bank_row_i[95]}
ilo_budget input -max 230 {bank_row_i[96]}
ilo_budget input -max 230 {bank_row_i[97]}
ilo_budget input -max 235 {bank_row_i[98]}
ilo_budget input -max 235 {bank_row_i[99]}
ilo_budget input -max 235 {bank_row_i[100]}
ilo_budget input -max 230 {bank_row_i[101]}
ilo_budget input -max 235 {bank_row_i[102]}
ilo_budget input -max 235 {bank_row_i[103]}
ilo_budget input -max 235 {bank_row_i[104]}
ilo_budget input -max 230 {bank_row_i[105]}
ilo_budget input -max 235 {bank_row_i[106]}
ilo_budget input -max 235 {bank_row_i[107]}
ilo_budget input -max 230 {bank_row_i[108]}
ilo_budget input -max 230 {bank_row_i[109]}
ilo_budget input -max 230 {bank_row_i[110]}
ilo_budget input -max 230 {bank_row_i[111]}
ilo_budget input -max 230 {bank_row_i[112]}
ilo_budget input -max 235 {bank_row_i[113]}
ilo_budget input -max 235 {bank_row_i[114]}
ilo_budget input -max 235 {bank_row_i[115]}
ilo_budget input -max 230 {bank_row_i[116]}
ilo_budget input -max 240 {bank_row_i[117]}
ilo_budget input -max 240 {bank_row_i[118]}
ilo_budget input -max 235 {bank_row_i[119]}
ilo_budget input -max 235 {bank_row_i[120]}
ilo_budget input -max 235 {bank_row_i[121]}
ilo_budget input -max 230 {bank_row_i[122]}
ilo_budget input -max 230 {bank_row_i[123]}
ilo_budget input -max 235 {bank_row_i[124]}
ilo_budget input -max 235 {bank_row_i[125]}
ilo_budget input -max 235 {bank_row_i[126]}
ilo_budget input -max 235 {bank_row_i[127]}
ilo_budget input -max 235 {bank_row_i[128]}
ilo_budget input -max 235 {bank_row_i[129]}
ilo_budget input -max 235 {bank_row_i[130]}
ilo_budget input -max 235 {bank_row_i[131]}
ilo_budget input -max 235 {bank_row_i[132]}
ilo_budget input -max 235 {bank_row_i[133]}
ilo_budget input -max 235 {bank_row_i[134]}
ilo_budget input -max 235 {bank_row_i[135]}
ilo_budget input -max 240 {bank_row_i[136]}
ilo_budget input -max 230 {bank_row_i[137]}
ilo_budget input -max 240 {bank_row_i[138]}
ilo_budget input -max 235 {bank_row_i[139]}
ilo_budget input -max 235 {bank_row_i[140]}
ilo_budget input -max 235 {bank_row_i[141]}
ilo_budget input -max 235 {bank_row_i[142]}
ilo_budget input -max 235 {bank_row_i[143]}
ilo_budget input -max 235 {bank_row_i[144]}
ilo_budget input -max 240 {bank_row_i[145]}
ilo_budget input -max 235 {bank_row_i[146]}
ilo_budget input -max 240 {bank_row_i[147]}
ilo_budget input -max 240 {bank_row_i[148]}
ilo_budget input -max 235 {bank_row_i[149]}
ilo_budget input -max 235 {bank_row_i[150]}
ilo_budget input -max 235 {bank_row_i[151]}
ilo_budget input -max 230 {bank_row_i[152]}
ilo_budget input -max 235 {bank_row_i[153]}
ilo_budget input -max 235 {bank_row_i[154]}
ilo_budget input -max 235 {bank_row_i[155]}
ilo_budget input -max 235 {bank_row_i[156]}
ilo_budget input -max 235 {bank_row_i[157]}
ilo_budget input -max 235 {bank_row_i[158]}
ilo_budget input -max 235 {bank_row_i[159]}
ilo_budget input -max 235 {bank_row_i[160]}
ilo_budget input -max 235 {bank_row_i[161]}
ilo_budget input -max 235 {bank_row_i[162]}
ilo_budget input -max 235 {bank_row_i[163]}
ilo_budget input -max 235 {bank_row_i[164]}
ilo_budget input -max 235 {bank_row_i[165]}
ilo_budget input -max 240 {bank_row_i[166]}
ilo_budget input -max 230 {bank_row_i[167]}
ilo_budget input -max 240 {bank_row_i[168]}
ilo_budget input -max 235 {bank_row_i[169]}
ilo_budget input -max 235 {bank_row_i[170]}
ilo_budget input -max 235 {bank_row_i[171]}
ilo_budget input -max 235 {bank_row_i[172]}
ilo_budget input -max 235 {bank_row_i[173]}
ilo_budget input -max 235 {bank_row_i[174]}
ilo_budget input -max 240 {bank_row_i[175]}
ilo_budget input -max 235 {bank_row_i[176]}
ilo_budget input -max 235 {bank_row_i[177]}
ilo_budget input -max 240 {bank_row_i[178]}
ilo_budget input -max 235 {bank_row_i[179]}
ilo_budget input -max 235 {bank_row_i[180]}
ilo_budget input -max 230 {bank_row_i[181]}
ilo_budget input -max 235 {bank_row_i[182]}
ilo_budget input -max 235 {bank_row_i[183]}
ilo_budget input -max 235 {bank_row_i[184]}
ilo_budget input -max 235 {bank_row_i[185]}
ilo_budget input -max 235 {bank_row_i[186]}
ilo_budget input -max 235 {bank_row_i[187]}
ilo_budget input -max 230 {bank_row_i[188]}
ilo_budget input -max 230 {bank_row_i[189]}
ilo_budget input -max 230 {bank_row_i[190]}
ilo_budget input -max 230 {bank_row_i[191]}
ilo_budget input -max 235 {bank_row_i[192]}
ilo_budget input -max 230 {bank_row_i[193]}
ilo_budget input -max 230 {bank_row_i[194]}
ilo_budget input -max 235 {bank_row_i[195]}
ilo_budget input -max 235 {bank_row_i[196]}
ilo_budget input -max 235 {bank_row_i[197]}
ilo_budget input -max 235 {bank_row_i[198]}
ilo_budget input -max 240 {bank_row_i[199]}
ilo_budget input -max 240 {bank_row_i[200]}
ilo_budget input -max 240 {bank_row_i[201]}
ilo_budget input -max 235 {bank_row_i[202]}
ilo_budget input -max 230 {bank_row_i[203]}
ilo_budget input -max 230 {bank_row_i[204]}
ilo_budget input -max 235 {bank_row_i[205]}
ilo_budget input -max 235 {bank_row_i[206]}
ilo_budget input -max 235 {bank_row_i[207]}
ilo_budget input -max 235 {bank_row_i[208]}
ilo_budget input -max 230 {bank_row_i[209]}
ilo_budget input -max 235 {bank_row_i[210]}
ilo_budget input -max 230 {bank_row_i[211]}
ilo_budget input -max 235 {bank_row_i[212]}
ilo_budget input -max 235 {bank_row_i[213]}
ilo_budget input -max 235 {bank_row_i[214]}
ilo_budget input -max 235 {bank_row_i[215]}
ilo_budget input -max 235 {bank_row_i[216]}
ilo_budget input -max 235 {bank_row_i[217]}
ilo_budget input -max 230 {bank_row_i[218]}
ilo_budget input -max 230 {bank_row_i[219]}
ilo_budget input -max 230 {bank_row_i[220]}
ilo_budget input -max 230 {bank_row_i[221]}
ilo_budget input -max 235 {bank_row_i[222]}
ilo_budget input -max 230 {bank_row_i[223]}
ilo_budget input -max 230 {bank_row_i[224]}
ilo_budget input -max 235 {bank_row_i[225]}
ilo_budget input -max 240 {bank_row_i[226]}
ilo_budget input -max 235 {bank_row_i[227]}
ilo_budget input -max 235 {bank_row_i[228]}
ilo_budget input -max 235 {bank_row_i[229]}
ilo_budget input -max 235 {bank_row_i[230]}
ilo_budget input -max 235 {bank_row_i[231]}
ilo_budget input -max 235 {bank_row_i[232]}
ilo_budget input -max 230 {bank_row_i[233]}
ilo_budget input -max 230 {bank_row_i[234]}
ilo_budget input -max 240 {bank_row_i[235]}
ilo_budget input -max 230 {bank_row_i[236]}
ilo_budget input -max 240 {bank_row_i[237]}
ilo_budget input -max 235 {bank_row_i[238]}
ilo_budget input -max 230 {bank_row_i[239]}
ilo_budget input -max 910 {col_issue_i[0]}
ilo_budget input -max 925 {col_issue_i[1]}
ilo_budget input -max 925 {col_issue_i[2]}
ilo_budget input -max 945 {col_issue_i[3]}
ilo_budget input -max 945 {col_issue_i[4]}
ilo_budget input -max 925 {col_issue_i[5]}
ilo_budget input -max 950 {col_issue_i[6]}
ilo_budget input -max 935 {col_issue_i[7]}
ilo_budget input -max 935 {col_issue_i[8]}
ilo_budget input -max 935 {col_issue_i[9]}
ilo_budget input -max 935 {col_issue_i[10]}
ilo_budget input -max 935 {col_issue_i[11]}
ilo_budget input -max 935 {col_issue_i[12]}
ilo_budget input -max 935 {col_issue_i[13]}
ilo_budget input -max 935 {col_issue_i[14]}
ilo_budget input -max 935 {col_issue_i[15]}
ilo_budget input -max 935 {col_issue_i[16]}
ilo_budget input -max 935 {col_issue_i[17]}
ilo_budget input -max 935 {col_issue_i[18]}
ilo_budget input -max 935 {col_issue_i[19]}
ilo_budget input -max 935 {col_issue_i[20]}
ilo_budget input -max 935 {col_issue_i[21]}
ilo_budget input -max 935 {col_issue_i[22]}
ilo_budget input -max 965 {col_issue_i[23]}
ilo_budget input -max 1020 {col_issue_i[24]}
ilo_budget input -max 910 {col_issue_i[25]}
ilo_budget input -max 1020 {col_issue_i[26]}
ilo_budget input -max 990 {col_issue_i[27]}
ilo_budget input -max 1000 {col_issue_i[28]}
ilo_budget input -max 910 {col_issue_i[29]}
ilo_budget input -max 945 {col_issue_i[30]}
ilo_budget input -max 935 {col_issue_i[31]}
ilo_budget input -max 720 {owed_query_i[0]}
ilo_budget input -max 675 {owed_query_i[1]}
ilo_budget input -max 675 {owed_query_i[2]}
ilo_budget input -max 690 {owed_query_i[3]}
ilo_budget input -max 625 {owed_query_i[4]}
ilo_budget input -max 600 {owed_query_i[5]}
ilo_budget input -max 625 {owed_query_i[6]}
ilo_budget input -max 1030 {phy_alert_i[0]}
ilo_budget input -max 1030 {phy_alert_i[1]}
ilo_budget input -max 1040 {phy_alert_i[2]}
ilo_budget input -max 1030 {phy_wpe_i}
ilo_budget input -max 2130 {rty_gnt_i}
ilo_budget input -max 365 {slots_i[32]}
ilo_budget input -max 325 {slots_i[33]}
ilo_budget input -max 370 {slots_i[34]}
ilo_budget input -max 355 {slots_i[35]}
ilo_budget input -max 1335 {slots_i[36]}
ilo_budget input -max 1325 {slots_i[37]}
ilo_budget input -max 285 {slots_i[38]}
ilo_budget input -max 300 {slots_i[39]}
ilo_budget input -max 285 {slots_i[40]}
ilo_budget input -max 285 {slots_i[41]}
ilo_budget input -max 295 {slots_i[42]}
ilo_budget input -max 275 {slots_i[60]}
ilo_budget input -max 275 {slots_i[61]}
ilo_budget input -max 275 {slots_i[62]}
ilo_budget input -max 275 {slots_i[63]}
ilo_budget input -max 275 {slots_i[64]}
ilo_budget input -max 270 {slots_i[65]}
ilo_budget input -max 275 {slots_i[66]}
ilo_budget input -max 270 {slots_i[67]}
ilo_budget input -max 280 {slots_i[68]}
ilo_budget input -max 275 {slots_i[69]}
ilo_budget input -max 275 {slots_i[70]}
ilo_budget input -max 275 {slots_i[71]}
ilo_budget input -max 275 {slots_i[72]}
ilo_budget input -max 280 {slots_i[73]}
ilo_budget input -max 275 {slots_i[74]}
ilo_budget input -max 335 {slots_i[75]}
ilo_budget input -max 315 {slots_i[76]}
ilo_budget input -max 400 {slots_i[77]}
ilo_budget input -max 375 {slots_i[78]}
ilo_budget input -max 1470 {slots_i[79]}
ilo_budget input -max 1445 {slots_i[80]}
ilo_budget input -max 285 {slots_i[81]}
ilo_budget input -max 285 {slots_i[82]}
ilo_budget input -max 275 {slots_i[83]}
ilo_budget input -max 280 {slots_i[84]}
ilo_budget input -max 330 {slots_i[85]}
ilo_budget input -max 985 {slots_i[86]}
ilo_budget input -max 995 {slots_i[99]}
ilo_budget input -max 995 {slots_i[100]}
ilo_budget input -max 995 {slots_i[101]}
ilo_budget input -max 995 {slots_i[102]}
ilo_budget input -max 640 {slots_i[118]}
ilo_budget input -max 720 {slots_i[119]}
ilo_budget input -max 735 {slots_i[120]}
ilo_budget input -max 765 {slots_i[121]}
ilo_budget input -max 1055 {slots_i[122]}
ilo_budget input -max 1055 {slots_i[123]}
ilo_budget input -max 830 {slots_i[124]}
ilo_budget input -max 835 {slots_i[125]}
ilo_budget input -max 715 {slots_i[126]}
ilo_budget input -max 645 {slots_i[127]}
ilo_budget input -max 670 {slots_i[128]}
ilo_budget input -max 985 {slots_i[129]}
ilo_budget input -max 430 {slots_i[130]}
ilo_budget input -max 440 {slots_i[131]}
ilo_budget input -max 445 {slots_i[132]}
ilo_budget input -max 445 {slots_i[133]}
ilo_budget input -max 445 {slots_i[134]}
ilo_budget input -max 450 {slots_i[135]}
ilo_budget input -max 445 {slots_i[136]}
ilo_budget input -max 445 {slots_i[137]}
ilo_budget input -max 430 {slots_i[138]}
ilo_budget input -max 445 {slots_i[139]}
ilo_budget input -max 440 {slots_i[140]}
ilo_budget input -max 465 {slots_i[141]}
ilo_budget input -max 1315 {slots_i[161]}
ilo_budget input -max 1205 {slots_i[162]}
ilo_budget input -max 1195 {slots_i[163]}
ilo_budget input -max 1205 {slots_i[164]}
ilo_budget input -max 1135 {slots_i[165]}
ilo_budget input -max 1100 {slots_i[166]}
ilo_budget input -max 450 {slots_i[167]}
ilo_budget input -max 560 {slots_i[168]}
ilo_budget input -max 560 {slots_i[169]}
ilo_budget input -max 445 {slots_i[170]}
ilo_budget input -max 550 {slots_i[171]}
ilo_budget input -max 270 {timing_i[3]}
ilo_budget input -max 280 {timing_i[4]}
ilo_budget input -max 270 {timing_i[5]}
ilo_budget input -max 280 {timing_i[6]}
ilo_budget input -max 280 {timing_i[7]}
ilo_budget input -max 315 {timing_i[8]}
ilo_budget input -max 305 {timing_i[9]}
ilo_budget input -max 270 {timing_i[10]}
ilo_budget input -max 280 {timing_i[11]}
ilo_budget input -max 260 {timing_i[12]}
ilo_budget input -max 265 {timing_i[13]}
ilo_budget input -max 295 {timing_i[14]}
ilo_budget input -max 345 {timing_i[15]}
ilo_budget input -max 340 {timing_i[16]}
ilo_budget input -max 315 {timing_i[17]}
ilo_budget input -max 1540 {timing_i[27]}
ilo_budget input -max 1550 {timing_i[28]}
ilo_budget input -max 1545 {timing_i[29]}
ilo_budget input -max 1545 {timing_i[30]}
ilo_budget input -max 1500 {timing_i[31]}
ilo_budget input -max 1400 {timing_i[32]}
ilo_budget input -max 1595 {timing_i[33]}
ilo_budget input -max 1600 {timing_i[34]}
ilo_budget input -max 1560 {timing_i[35]}
ilo_budget input -max 1570 {timing_i[36]}
ilo_budget input -max 1460 {timing_i[37]}
ilo_budget input -max 1505 {timing_i[38]}
ilo_budget input -max 1615 {timing_i[177]}
ilo_budget input -max 275 {timing_i[178]}
ilo_budget input -max 265 {timing_i[179]}
ilo_budget input -max 290 {timing_i[180]}
ilo_budget input -max 270 {timing_i[181]}
ilo_budget input -max 255 {timing_i[182]}
ilo_budget input -max 275 {timing_i[183]}
ilo_budget input -max 270 {timing_i[184]}
ilo_budget input -max 2275 {wpe_line_i[0]}
ilo_budget input -max 2280 {wpe_line_i[1]}
ilo_budget input -max 2280 {wpe_line_i[2]}
ilo_budget input -max 2280 {wpe_line_i[3]}
ilo_budget input -max 2280 {wpe_line_i[4]}
ilo_budget input -max 2280 {wpe_line_i[5]}
ilo_budget input -max 2280 {wpe_line_i[6]}
ilo_budget input -max 2280 {wpe_line_i[7]}
ilo_budget input -max 2280 {wpe_line_i[8]}
ilo_budget input -max 2280 {wpe_line_i[9]}
ilo_budget input -max 2280 {wpe_line_i[10]}
ilo_budget input -max 2280 {wpe_line_i[11]}
ilo_budget input -max 2280 {wpe_line_i[12]}
ilo_budget input -max 2280 {wpe_line_i[13]}
ilo_budget input -max 2280 {wpe_line_i[14]}
ilo_budget input -max 2280 {wpe_line_i[15]}
ilo_budget input -max 2280 {wpe_line_i[16]}
ilo_budget input -max 2280 {wpe_line_i[17]}
ilo_budget input -max 2280 {wpe_line_i[18]}
ilo_budget input -max 2280 {wpe_line_i[19]}
ilo_budget input -max 2280 {wpe_line_i[20]}
ilo_budget input -max 2280 {wpe_line_i[21]}
ilo_budget input -max 2280 {wpe_line_i[22]}
ilo_budget input -max 2260 {wpe_line_i[23]}
ilo_budget input -max 2280 {wpe_line_i[24]}
ilo_budget output -max 2210 {busy_o}
ilo_budget output -max 1600 {cmd_event_o[0]}
ilo_budget output -max 1470 {cmd_event_o[1]}
ilo_budget output -max 1325 {cmd_event_o[2]}
ilo_budget output -max 1325 {cmd_event_o[3]}
ilo_budget output -max 1325 {cmd_event_o[4]}
ilo_budget output -max 1325 {cmd_event_o[5]}
ilo_budget output -max 1040 {cmd_event_o[6]}
ilo_budget output -max 1040 {cmd_event_o[7]}
ilo_budget output -max 1040 {cmd_event_o[8]}
ilo_budget output -max 1040 {cmd_event_o[9]}
ilo_budget output -max 1045 {cmd_event_o[10]}
ilo_budget output -max 1045 {cmd_event_o[11]}
ilo_budget output -max 1045 {cmd_event_o[12]}
ilo_budget output -max 1045 {cmd_event_o[13]}
ilo_budget output -max 1045 {cmd_event_o[14]}
ilo_budget output -max 1045 {cmd_event_o[15]}
ilo_budget output -max 1045 {cmd_event_o[16]}
ilo_budget output -max 1045 {cmd_event_o[17]}
ilo_budget output -max 1045 {cmd_event_o[18]}
ilo_budget output -max 1045 {cmd_event_o[19]}
ilo_budget output -max 1040 {cmd_event_o[20]}
ilo_budget output -max 1035 {cmd_event_o[21]}
ilo_budget output -max 1225 {cmd_event_o[22]}
ilo_budget output -max 1035 {cmd_event_o[23]}
ilo_budget output -max 1035 {cmd_event_o[24]}
ilo_budget output -max 1035 {cmd_event_o[25]}
ilo_budget output -max 1225 {cmd_event_o[26]}
ilo_budget output -max 1710 {cmd_event_o[52]}
ilo_budget output -max 1685 {cmd_event_o[53]}
ilo_budget output -max 1780 {cmd_event_o[54]}
ilo_budget output -max 1755 {cmd_event_o[55]}
ilo_budget output -max 2185 {fatal_o}
ilo_budget output -max 1895 {owed_back_o[32]}
ilo_budget output -max 1935 {owed_back_o[33]}
ilo_budget output -max 2000 {owed_back_o[34]}
ilo_budget output -max 2000 {owed_back_o[35]}
ilo_budget output -max 2015 {owed_back_o[38]}
ilo_budget output -max 2020 {owed_back_o[39]}
ilo_budget output -max 2015 {owed_back_o[40]}
ilo_budget output -max 2025 {owed_back_o[41]}
ilo_budget output -max 2140 {owed_back_o[42]}
ilo_budget output -max 1095 {owed_hit_o}
ilo_budget output -max 1840 {recovery_block_o}
ilo_budget output -max 1970 {ref_cancel_o[0]}
ilo_budget output -max 2000 {ref_cancel_o[1]}
ilo_budget output -max 1985 {ref_cancel_o[2]}
ilo_budget output -max 1995 {ref_cancel_o[3]}
ilo_budget output -max 2075 {ref_cancel_o[4]}
ilo_budget output -max 2075 {ref_cancel_o[5]}
ilo_budget output -max 2080 {ref_cancel_o[6]}
ilo_budget output -max 2075 {ref_cancel_o[7]}
ilo_budget output -max 2080 {ref_cancel_o[8]}
ilo_budget output -max 2015 {ref_cancel_o[9]}
ilo_budget output -max 1995 {ref_cancel_o[10]}
ilo_budget output -max 1995 {ref_cancel_o[11]}
ilo_budget output -max 1995 {ref_cancel_o[12]}
ilo_budget output -max 2075 {ref_cancel_o[13]}
ilo_budget output -max 2080 {ref_cancel_o[14]}
ilo_budget output -max 1965 {ref_cancel_o[15]}
ilo_budget output -max 1540 {ref_wait_o}
ilo_budget output -max 1660 {refab_cancel_o}
ilo_budget output -max 1170 {rty_cmd_o[1]}
ilo_budget output -max 1185 {rty_cmd_o[2]}
ilo_budget output -max 1180 {rty_cmd_o[3]}
ilo_budget output -max 1180 {rty_cmd_o[4]}
ilo_budget output -max 1155 {rty_cmd_o[5]}
ilo_budget output -max 1155 {rty_cmd_o[6]}
ilo_budget output -max 1155 {rty_cmd_o[7]}
ilo_budget output -max 1155 {rty_cmd_o[8]}
ilo_budget output -max 1185 {rty_cmd_o[9]}
ilo_budget output -max 1190 {rty_cmd_o[10]}
ilo_budget output -max 1185 {rty_cmd_o[11]}
ilo_budget output -max 1160 {rty_cmd_o[12]}
ilo_budget output -max 700 {rty_cmd_o[13]}
ilo_budget output -max 705 {rty_cmd_o[14]}
ilo_budget output -max 710 {rty_cmd_o[15]}
ilo_budget output -max 710 {rty_cmd_o[16]}
ilo_budget output -max 800 {rty_cmd_o[17]}
ilo_budget output -max 820 {rty_cmd_o[18]}
ilo_budget output -max 810 {rty_cmd_o[19]}
ilo_budget output -max 825 {rty_cmd_o[20]}
ilo_budget output -max 795 {rty_cmd_o[21]}
ilo_budget output -max 820 {rty_cmd_o[22]}
ilo_budget output -max 810 {rty_cmd_o[23]}
ilo_budget output -max 815 {rty_cmd_o[24]}
ilo_budget output -max 715 {rty_cmd_o[25]}
ilo_budget output -max 730 {rty_cmd_o[26]}
ilo_budget output -max 715 {rty_cmd_o[27]}
ilo_budget output -max 710 {rty_cmd_o[28]}
ilo_budget output -max 715 {rty_cmd_o[29]}
ilo_budget output -max 730 {rty_cmd_o[30]}
ilo_budget output -max 715 {rty_cmd_o[31]}
ilo_budget output -max 1285 {rty_cmd_o[32]}
ilo_budget output -max 1280 {rty_cmd_o[33]}
ilo_budget output -max 1280 {rty_cmd_o[34]}
ilo_budget output -max 1290 {rty_cmd_o[35]}
ilo_budget output -max 1150 {rty_cmd_o[36]}
ilo_budget output -max 1150 {rty_cmd_o[37]}
ilo_budget output -max 1300 {rty_cmd_o[38]}
ilo_budget output -max 1280 {rty_cmd_o[39]}
ilo_budget output -max 1215 {rty_cmd_o[40]}
ilo_budget output -max 1235 {rty_cmd_o[41]}
ilo_budget output -max 200 {rty_col_o[0]}
ilo_budget output -max 200 {rty_col_o[1]}
ilo_budget output -max 200 {rty_col_o[2]}
ilo_budget output -max 200 {rty_col_o[3]}
ilo_budget output -max 200 {rty_col_o[4]}
ilo_budget output -max 200 {rty_col_o[5]}
ilo_budget output -max 200 {rty_col_o[6]}
ilo_budget output -max 200 {rty_col_o[7]}
ilo_budget output -max 200 {rty_col_o[8]}
ilo_budget output -max 200 {rty_col_o[9]}
ilo_budget output -max 200 {rty_col_o[10]}
ilo_budget output -max 200 {rty_col_o[11]}
ilo_budget output -max 200 {rty_col_o[12]}
ilo_budget output -max 200 {rty_col_o[13]}
ilo_budget output -max 200 {rty_col_o[14]}
ilo_budget output -max 200 {rty_col_o[15]}
ilo_budget output -max 200 {rty_col_o[16]}
ilo_budget output -max 200 {rty_col_o[17]}
ilo_budget output -max 200 {rty_col_o[18]}
ilo_budget output -max 200 {rty_col_o[19]}
ilo_budget output -max 200 {rty_col_o[20]}
ilo_budget output -max 200 {rty_col_o[21]}
ilo_budget output -max 200 {rty_col_o[22]}
ilo_budget output -max 200 {rty_col_o[23]}
ilo_budget output -max 200 {rty_col_o[24]}
ilo_budget output -max 200 {rty_col_o[25]}
ilo_budget output -max 200 {rty_col_o[26]}
ilo_budget output -max 200 {rty_col_o[27]}
ilo_budget output -max 200 {rty_col_o[28]}
ilo_budget output -max 200 {rty_col_o[29]}
ilo_budget output -max 200 {rty_col_o[30]}
ilo_budget output -max 175 {rty_col_o[31]}
ilo_budget output -max 1135 {rty_valid_o}
ilo_budget output -max 2235 {win_empty_o}
ilo_budget output -max 2220 {win_room_o}
ilo_budget output -max 2050 {wpe_entry_o[0]}
ilo_budget output -max 1940 {wpe_entry_o[1]}
ilo_budget output -max 2085 {wpe_entry_o[2]}
ilo_budget output -max 1990 {wpe_entry_o[3]}
ilo_budget output -max 1835 {wpe_entry_o[4]}
ilo_budget output -max 1800 {wpe_entry_o[5]}
ilo_budget output -max 1930 {wr_confirm_o[0]}
ilo_budget output -max 1930 {wr_confirm_o[1]}
ilo_budget output -max 1920 {wr_confirm_o[2]}
ilo_budget output -max 1850 {wr_confirm_o[3]}
ilo_budget output -max 1915 {wr_confirm_o[4]}
ilo_budget output -max 1980 {wr_confirm_o[5]}
ilo_budget output -max 1955 {wr_confirm_o[6]}
