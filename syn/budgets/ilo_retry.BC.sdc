# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -min port budgets of ilo_retry from the whole small build, 0 ps guard toward the tight side on a 5 ps grid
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
ilo_budget input -min 10 {act_legal_i[0]}
ilo_budget input -min 20 {act_legal_i[1]}
ilo_budget input -min 20 {act_legal_i[2]}
ilo_budget input -min 20 {act_legal_i[3]}
ilo_budget input -min 10 {act_legal_i[4]}
ilo_budget input -min 25 {act_legal_i[5]}
ilo_budget input -min 25 {act_legal_i[6]}
ilo_budget input -min 25 {act_legal_i[7]}
ilo_budget input -min 10 {act_legal_i[8]}
ilo_budget input -min 20 {act_legal_i[9]}
ilo_budget input -min 20 {act_legal_i[10]}
ilo_budget input -min 20 {act_legal_i[11]}
ilo_budget input -min 10 {act_legal_i[12]}
ilo_budget input -min 20 {act_legal_i[13]}
ilo_budget input -min 20 {act_legal_i[14]}
ilo_budget input -min 20 {act_legal_i[15]}
ilo_budget input -min 25 {alert_enable_i}
ilo_budget input -min -15 {alert_fatal_i[0]}
ilo_budget input -min -20 {alert_fatal_i[1]}
ilo_budget input -min -10 {alert_fatal_i[2]}
ilo_budget input -min 0 {alert_fatal_i[3]}
ilo_budget input -min 0 {bank_act_legal_i[0]}
ilo_budget input -min 10 {bank_act_legal_i[1]}
ilo_budget input -min 10 {bank_act_legal_i[2]}
ilo_budget input -min 10 {bank_act_legal_i[3]}
ilo_budget input -min 10 {bank_act_legal_i[4]}
ilo_budget input -min 10 {bank_act_legal_i[5]}
ilo_budget input -min 0 {bank_act_legal_i[6]}
ilo_budget input -min 10 {bank_act_legal_i[7]}
ilo_budget input -min 0 {bank_act_legal_i[8]}
ilo_budget input -min 0 {bank_act_legal_i[9]}
ilo_budget input -min 0 {bank_act_legal_i[10]}
ilo_budget input -min 5 {bank_act_legal_i[11]}
ilo_budget input -min 0 {bank_act_legal_i[12]}
ilo_budget input -min 0 {bank_act_legal_i[13]}
ilo_budget input -min 5 {bank_act_legal_i[14]}
ilo_budget input -min 10 {bank_act_legal_i[15]}
ilo_budget input -min 10 {bank_open_i[0]}
ilo_budget input -min 10 {bank_open_i[1]}
ilo_budget input -min 10 {bank_open_i[2]}
ilo_budget input -min 10 {bank_open_i[3]}
ilo_budget input -min 10 {bank_open_i[4]}
ilo_budget input -min 10 {bank_open_i[5]}
ilo_budget input -min 10 {bank_open_i[6]}
ilo_budget input -min 10 {bank_open_i[7]}
ilo_budget input -min 10 {bank_open_i[8]}
ilo_budget input -min 10 {bank_open_i[9]}
ilo_budget input -min 10 {bank_open_i[10]}
ilo_budget input -min 10 {bank_open_i[11]}
ilo_budget input -min 10 {bank_open_i[12]}
ilo_budget input -min 10 {bank_open_i[13]}
ilo_budget input -min 10 {bank_open_i[14]}
ilo_budget input -min 10 {bank_open_i[15]}
ilo_budget input -min 30 {bank_row_i[0]}
ilo_budget input -min 30 {bank_row_i[1]}
ilo_budget input -min 30 {bank_row_i[2]}
ilo_budget input -min 30 {bank_row_i[3]}
ilo_budget input -min 30 {bank_row_i[4]}
ilo_budget input -min 30 {bank_row_i[5]}
ilo_budget input -min 30 {bank_row_i[6]}
ilo_budget input -min 30 {bank_row_i[7]}
ilo_budget input -min 30 {bank_row_i[8]}
ilo_budget input -min 30 {bank_row_i[9]}
ilo_budget input -min 30 {bank_row_i[10]}
ilo_budget input -min 30 {bank_row_i[11]}
ilo_budget input -min 30 {bank_row_i[12]}
ilo_budget input -min 30 {bank_row_i[13]}
ilo_budget input -min 30 {bank_row_i[14]}
ilo_budget input -min 30 {bank_row_i[15]}
ilo_budget input -min 25 {bank_row_i[16]}
ilo_budget input -min 25 {bank_row_i[17]}
ilo_budget input -min 30 {bank_row_i[18]}
ilo_budget input -min 30 {bank_row_i[19]}
ilo_budget input -min 30 {bank_row_i[20]}
ilo_budget input -min 30 {bank_row_i[21]}
ilo_budget input -min 30 {bank_row_i[22]}
ilo_budget input -min 30 {bank_row_i[23]}
ilo_budget input -min 25 {bank_row_i[24]}
ilo_budget input -min 25 {bank_row_i[25]}
ilo_budget input -min 30 {bank_row_i[26]}
ilo_budget input -min 30 {bank_row_i[27]}
ilo_budget input -min 30 {bank_row_i[28]}
ilo_budget input -min 30 {bank_row_i[29]}
ilo_budget input -min 30 {bank_row_i[30]}
ilo_budget input -min 25 {bank_row_i[31]}
ilo_budget input -min 25 {bank_row_i[32]}
ilo_budget input -min 30 {bank_row_i[33]}
ilo_budget input -min 30 {bank_row_i[34]}
ilo_budget input -min 30 {bank_row_i[35]}
ilo_budget input -min 30 {bank_row_i[36]}
ilo_budget input -min 30 {bank_row_i[37]}
ilo_budget input -min 30 {bank_row_i[38]}
ilo_budget input -min 25 {bank_row_i[39]}
ilo_budget input -min 25 {bank_row_i[40]}
ilo_budget input -min 30 {bank_row_i[41]}
ilo_budget input -min 30 {bank_row_i[42]}
ilo_budget input -min 25 {bank_row_i[43]}
ilo_budget input -min 25 {bank_row_i[44]}
ilo_budget input -min 30 {bank_row_i[45]}
ilo_budget input -min 30 {bank_row_i[46]}
ilo_budget input -min 30 {bank_row_i[47]}
ilo_budget input -min 30 {bank_row_i[48]}
ilo_budget input -min 30 {bank_row_i[49]}
ilo_budget input -min 30 {bank_row_i[50]}
ilo_budget input -min 30 {bank_row_i[51]}
ilo_budget input -min 30 {bank_row_i[52]}
ilo_budget input -min 30 {bank_row_i[53]}
ilo_budget input -min 30 {bank_row_i[54]}
ilo_budget input -min 30 {bank_row_i[55]}
ilo_budget input -min 30 {bank_row_i[56]}
ilo_budget input -min 30 {bank_row_i[57]}
ilo_budget input -min 30 {bank_row_i[58]}
ilo_budget input -min 30 {bank_row_i[59]}
ilo_budget input -min 25 {bank_row_i[60]}
ilo_budget input -min 30 {bank_row_i[61]}
ilo_budget input -min 30 {bank_row_i[62]}
ilo_budget input -min 25 {bank_row_i[63]}
ilo_budget input -min 30 {bank_row_i[64]}
ilo_budget input -min 25 {bank_row_i[65]}
ilo_budget input -min 25 {bank_row_i[66]}
ilo_budget input -min 30 {bank_row_i[67]}
ilo_budget input -min 30 {bank_row_i[68]}
ilo_budget input -min 30 {bank_row_i[69]}
ilo_budget input -min 30 {bank_row_i[70]}
ilo_budget input -min 30 {bank_row_i[71]}
ilo_budget input -min 30 {bank_row_i[72]}
ilo_budget input -min 30 {bank_row_i[73]}
ilo_budget input -min 30 {bank_row_i[74]}
ilo_budget input -min 25 {bank_row_i[75]}
ilo_budget input -min 30 {bank_row_i[76]}
ilo_budget input -min 30 {bank_row_i[77]}
ilo_budget input -min 25 {bank_row_i[78]}
ilo_budget input -min 25 {bank_row_i[79]}
ilo_budget input -min 25 {bank_row_i[80]}
ilo_budget input -min 25 {bank_row_i[81]}
ilo_budget input -min 25 {bank_row_i[82]}
ilo_budget input -min 30 {bank_row_i[83]}
ilo_budget input -min 30 {bank_row_i[84]}
ilo_budget input -min 30 {bank_row_i[85]}
ilo_budget input -min 25 {bank_row_i[86]}
ilo_budget input -min 25 {bank_row_i[87]}
ilo_budget input -min 30 {bank_row_i[88]}
ilo_budget input -min 30 {bank_row_i[89]}
ilo_budget input -min 25 {bank_row_i[90]}
ilo_budget input -min 25 {bank_row_i[91]}
ilo_budget input -min 25 {bank_row_i[92]}
ilo_budget input -min 25 {bank_row_i[93]}
ilo_budget input -min 25 {bank_row_i[94]}
ilo_budget input -min 25 {bank_row_i[95]}
ilo_budget input -min 25 {bank_row_i[96]}
ilo_budget input -min 25 {bank_row_i[97]}
ilo_budget input -min 25 {bank_row_i[98]}
ilo_budget input -min 25 {bank_row_i[99]}
ilo_budget input -min 25 {bank_row_i[100]}
ilo_budget input -min 25 {bank_row_i[101]}
ilo_budget input -min 25 {bank_row_i[102]}
ilo_budget input -min 25 {bank_row_i[103]}
ilo_budget input -min 25 {bank_row_i[104]}
ilo_budget input -min 25 {bank_row_i[105]}
ilo_budget input -min 30 {bank_row_i[106]}
ilo_budget input -min 30 {bank_row_i[107]}
ilo_budget input -min 25 {bank_row_i[108]}
ilo_budget input -min 30 {bank_row_i[109]}
ilo_budget input -min 25 {bank_row_i[110]}
ilo_budget input -min 25 {bank_row_i[111]}
ilo_budget input -min 25 {bank_row_i[112]}
ilo_budget input -min 30 {bank_row_i[113]}
ilo_budget input -min 30 {bank_row_i[114]}
ilo_budget input -min 30 {bank_row_i[115]}
ilo_budget input -min 30 {bank_row_i[116]}
ilo_budget input -min 30 {bank_row_i[117]}
ilo_budget input -min 30 {bank_row_i[118]}
ilo_budget input -min 30 {bank_row_i[119]}
ilo_budget input -min 30 {bank_row_i[120]}
ilo_budget input -min 30 {bank_row_i[121]}
ilo_budget input -min 30 {bank_row_i[122]}
ilo_budget input -min 30 {bank_row_i[123]}
ilo_budget input -min 30 {bank_row_i[124]}
ilo_budget input -min 30 {bank_row_i[125]}
ilo_budget input -min 30 {bank_row_i[126]}
ilo_budget input -min 30 {bank_row_i[127]}
ilo_budget input -min 30 {bank_row_i[128]}
ilo_budget input -min 30 {bank_row_i[129]}
ilo_budget input -min 30 {bank_row_i[130]}
ilo_budget input -min 30 {bank_row_i[131]}
ilo_budget input -min 30 {bank_row_i[132]}
ilo_budget input -min 30 {bank_row_i[133]}
ilo_budget input -min 30 {bank_row_i[134]}
ilo_budget input -min 30 {bank_row_i[135]}
ilo_budget input -min 30 {bank_row_i[136]}
ilo_budget input -min 25 {bank_row_i[137]}
ilo_budget input -min 30 {bank_row_i[138]}
ilo_budget input -min 25 {bank_row_i[139]}
ilo_budget input -min 30 {bank_row_i[140]}
ilo_budget input -min 25 {bank_row_i[141]}
ilo_budget input -min 30 {bank_row_i[142]}
ilo_budget input -min 30 {bank_row_i[143]}
ilo_budget input -min 30 {bank_row_i[144]}
ilo_budget input -min 30 {bank_row_i[145]}
ilo_budget input -min 30 {bank_row_i[146]}
ilo_budget input -min 30 {bank_row_i[147]}
ilo_budget input -min 30 {bank_row_i[148]}
ilo_budget input -min 30 {bank_row_i[149]}
ilo_budget input -min 25 {bank_row_i[150]}
ilo_budget input -min 30 {bank_row_i[151]}
ilo_budget input -min 25 {bank_row_i[152]}
ilo_budget input -min 30 {bank_row_i[153]}
ilo_budget input -min 25 {bank_row_i[154]}
ilo_budget input -min 25 {bank_row_i[155]}
ilo_budget input -min 25 {bank_row_i[156]}
ilo_budget input -min 25 {bank_row_i[157]}
ilo_budget input -min 30 {bank_row_i[158]}
ilo_budget input -min 30 {bank_row_i[159]}
ilo_budget input -min 30 {bank_row_i[160]}
ilo_budget input -min 25 {bank_row_i[161]}
ilo_budget input -min 30 {bank_row_i[162]}
ilo_budget input -min 30 {bank_row_i[163]}
ilo_budget input -min 30 {bank_row_i[164]}
ilo_budget input -min 30 {bank_row_i[165]}
ilo_budget input -min 30 {bank_row_i[166]}
ilo_budget input -min 30 {bank_row_i[167]}
ilo_budget input -min 30 {bank_row_i[168]}
ilo_budget input -min 30 {bank_row_i[169]}
ilo_budget input -min 30 {bank_row_i[170]}
ilo_budget input -min 30 {bank_row_i[171]}
ilo_budget input -min 30 {bank_row_i[172]}
ilo_budget input -min 30 {bank_row_i[173]}
ilo_budget input -min 30 {bank_row_i[174]}
ilo_budget input -min 30 {bank_row_i[175]}
ilo_budget input -min 30 {bank_row_i[176]}
ilo_budget input -min 30 {bank_row_i[177]}
ilo_budget input -min 30 {bank_row_i[178]}
ilo_budget input -min 30 {bank_row_i[179]}
ilo_budget input -min 30 {bank_row_i[180]}
ilo_budget input -min 30 {bank_row_i[181]}
ilo_budget input -min 30 {bank_row_i[182]}
ilo_budget input -min 30 {bank_row_i[183]}
ilo_budget input -min 30 {bank_row_i[184]}
ilo_budget input -min 30 {bank_row_i[185]}
ilo_budget input -min 30 {bank_row_i[186]}
ilo_budget input -min 30 {bank_row_i[187]}
ilo_budget input -min 30 {bank_row_i[188]}
ilo_budget input -min 25 {bank_row_i[189]}
ilo_budget input -min 30 {bank_row_i[190]}
ilo_budget input -min 30 {bank_row_i[191]}
ilo_budget input -min 30 {bank_row_i[192]}
ilo_budget input -min 25 {bank_row_i[193]}
ilo_budget input -min 25 {bank_row_i[194]}
ilo_budget input -min 25 {bank_row_i[195]}
ilo_budget input -min 25 {bank_row_i[196]}
ilo_budget input -min 30 {bank_row_i[197]}
ilo_budget input -min 25 {bank_row_i[198]}
ilo_budget input -min 30 {bank_row_i[199]}
ilo_budget input -min 30 {bank_row_i[200]}
ilo_budget input -min 30 {bank_row_i[201]}
ilo_budget input -min 25 {bank_row_i[202]}
ilo_budget input -min 25 {bank_row_i[203]}
ilo_budget input -min 25 {bank_row_i[204]}
ilo_budget input -min 25 {bank_row_i[205]}
ilo_budget input -min 30 {bank_row_i[206]}
ilo_budget input -min 30 {bank_row_i[207]}
ilo_budget input -min 25 {bank_row_i[208]}
ilo_budget input -min 25 {bank_row_i[209]}
ilo_budget input -min 25 {bank_row_i[210]}
ilo_budget input -min 25 {bank_row_i[211]}
ilo_budget input -min 30 {bank_row_i[212]}
ilo_budget input -min 25 {bank_row_i[213]}
ilo_budget input -min 25 {bank_row_i[214]}
ilo_budget input -min 25 {bank_row_i[215]}
ilo_budget input -min 25 {bank_row_i[216]}
ilo_budget input -min 25 {bank_row_i[217]}
ilo_budget input -min 25 {bank_row_i[218]}
ilo_budget input -min 25 {bank_row_i[219]}
ilo_budget input -min 25 {bank_row_i[220]}
ilo_budget input -min 25 {bank_row_i[221]}
ilo_budget input -min 30 {bank_row_i[222]}
ilo_budget input -min 25 {bank_row_i[223]}
ilo_budget input -min 25 {bank_row_i[224]}
ilo_budget input -min 30 {bank_row_i[225]}
ilo_budget input -min 30 {bank_row_i[226]}
ilo_budget input -min 30 {bank_row_i[227]}
ilo_budget input -min 30 {bank_row_i[228]}
ilo_budget input -min 30 {bank_row_i[229]}
ilo_budget input -min 30 {bank_row_i[230]}
ilo_budget input -min 30 {bank_row_i[231]}
ilo_budget input -min 30 {bank_row_i[232]}
ilo_budget input -min 30 {bank_row_i[233]}
ilo_budget input -min 25 {bank_row_i[234]}
ilo_budget input -min 30 {bank_row_i[235]}
ilo_budget input -min 30 {bank_row_i[236]}
ilo_budget input -min 30 {bank_row_i[237]}
ilo_budget input -min 30 {bank_row_i[238]}
ilo_budget input -min 25 {bank_row_i[239]}
ilo_budget input -min 0 {col_issue_i[0]}
ilo_budget input -min 5 {col_issue_i[1]}
ilo_budget input -min 5 {col_issue_i[2]}
ilo_budget input -min 0 {col_issue_i[3]}
ilo_budget input -min 0 {col_issue_i[4]}
ilo_budget input -min 5 {col_issue_i[5]}
ilo_budget input -min 0 {col_issue_i[6]}
ilo_budget input -min 0 {col_issue_i[7]}
ilo_budget input -min 0 {col_issue_i[8]}
ilo_budget input -min 0 {col_issue_i[9]}
ilo_budget input -min 0 {col_issue_i[10]}
ilo_budget input -min 0 {col_issue_i[11]}
ilo_budget input -min 0 {col_issue_i[12]}
ilo_budget input -min 0 {col_issue_i[13]}
ilo_budget input -min 0 {col_issue_i[14]}
ilo_budget input -min 0 {col_issue_i[15]}
ilo_budget input -min 0 {col_issue_i[16]}
ilo_budget input -min 0 {col_issue_i[17]}
ilo_budget input -min 0 {col_issue_i[18]}
ilo_budget input -min 0 {col_issue_i[19]}
ilo_budget input -min 0 {col_issue_i[20]}
ilo_budget input -min 0 {col_issue_i[21]}
ilo_budget input -min 0 {col_issue_i[22]}
ilo_budget input -min 5 {col_issue_i[23]}
ilo_budget input -min 5 {col_issue_i[24]}
ilo_budget input -min 5 {col_issue_i[25]}
ilo_budget input -min 0 {col_issue_i[26]}
ilo_budget input -min 0 {col_issue_i[27]}
ilo_budget input -min 0 {col_issue_i[28]}
ilo_budget input -min 5 {col_issue_i[29]}
ilo_budget input -min 5 {col_issue_i[30]}
ilo_budget input -min 5 {col_issue_i[31]}
ilo_budget input -min -15 {owed_query_i[0]}
ilo_budget input -min -25 {owed_query_i[1]}
ilo_budget input -min -20 {owed_query_i[2]}
ilo_budget input -min -20 {owed_query_i[3]}
ilo_budget input -min -25 {owed_query_i[4]}
ilo_budget input -min -35 {owed_query_i[5]}
ilo_budget input -min -30 {owed_query_i[6]}
ilo_budget input -min 100 {phy_alert_i[0]}
ilo_budget input -min 100 {phy_alert_i[1]}
ilo_budget input -min 100 {phy_alert_i[2]}
ilo_budget input -min 100 {phy_wpe_i}
ilo_budget input -min 30 {rty_gnt_i}
ilo_budget input -min 70 {slots_i[32]}
ilo_budget input -min 60 {slots_i[33]}
ilo_budget input -min 70 {slots_i[34]}
ilo_budget input -min 70 {slots_i[35]}
ilo_budget input -min 40 {slots_i[36]}
ilo_budget input -min 35 {slots_i[37]}
ilo_budget input -min 45 {slots_i[38]}
ilo_budget input -min 50 {slots_i[39]}
ilo_budget input -min 45 {slots_i[40]}
ilo_budget input -min 45 {slots_i[41]}
ilo_budget input -min 50 {slots_i[42]}
ilo_budget input -min 50 {slots_i[60]}
ilo_budget input -min 50 {slots_i[61]}
ilo_budget input -min 50 {slots_i[62]}
ilo_budget input -min 50 {slots_i[63]}
ilo_budget input -min 50 {slots_i[64]}
ilo_budget input -min 50 {slots_i[65]}
ilo_budget input -min 50 {slots_i[66]}
ilo_budget input -min 50 {slots_i[67]}
ilo_budget input -min 50 {slots_i[68]}
ilo_budget input -min 50 {slots_i[69]}
ilo_budget input -min 50 {slots_i[70]}
ilo_budget input -min 50 {slots_i[71]}
ilo_budget input -min 50 {slots_i[72]}
ilo_budget input -min 50 {slots_i[73]}
ilo_budget input -min 50 {slots_i[74]}
ilo_budget input -min 65 {slots_i[75]}
ilo_budget input -min 60 {slots_i[76]}
ilo_budget input -min 80 {slots_i[77]}
ilo_budget input -min 75 {slots_i[78]}
ilo_budget input -min 40 {slots_i[79]}
ilo_budget input -min 40 {slots_i[80]}
ilo_budget input -min 35 {slots_i[81]}
ilo_budget input -min 40 {slots_i[82]}
ilo_budget input -min 35 {slots_i[83]}
ilo_budget input -min 35 {slots_i[84]}
ilo_budget input -min 65 {slots_i[85]}
ilo_budget input -min 0 {slots_i[86]}
ilo_budget input -min 35 {slots_i[99]}
ilo_budget input -min 35 {slots_i[100]}
ilo_budget input -min 35 {slots_i[101]}
ilo_budget input -min 35 {slots_i[102]}
ilo_budget input -min 40 {slots_i[118]}
ilo_budget input -min 45 {slots_i[119]}
ilo_budget input -min 40 {slots_i[120]}
ilo_budget input -min 40 {slots_i[121]}
ilo_budget input -min 35 {slots_i[122]}
ilo_budget input -min 40 {slots_i[123]}
ilo_budget input -min 10 {slots_i[124]}
ilo_budget input -min 10 {slots_i[125]}
ilo_budget input -min 10 {slots_i[126]}
ilo_budget input -min 10 {slots_i[127]}
ilo_budget input -min 40 {slots_i[128]}
ilo_budget input -min 0 {slots_i[129]}
ilo_budget input -min 0 {slots_i[130]}
ilo_budget input -min 5 {slots_i[131]}
ilo_budget input -min 0 {slots_i[132]}
ilo_budget input -min 5 {slots_i[133]}
ilo_budget input -min 0 {slots_i[134]}
ilo_budget input -min 10 {slots_i[135]}
ilo_budget input -min 0 {slots_i[136]}
ilo_budget input -min 0 {slots_i[137]}
ilo_budget input -min 0 {slots_i[138]}
ilo_budget input -min 10 {slots_i[139]}
ilo_budget input -min 10 {slots_i[140]}
ilo_budget input -min 5 {slots_i[141]}
ilo_budget input -min 45 {slots_i[161]}
ilo_budget input -min 45 {slots_i[162]}
ilo_budget input -min 40 {slots_i[163]}
ilo_budget input -min 45 {slots_i[164]}
ilo_budget input -min 40 {slots_i[165]}
ilo_budget input -min 40 {slots_i[166]}
ilo_budget input -min 25 {slots_i[167]}
ilo_budget input -min 30 {slots_i[168]}
ilo_budget input -min 30 {slots_i[169]}
ilo_budget input -min 25 {slots_i[170]}
ilo_budget input -min 25 {slots_i[171]}
ilo_budget input -min -15 {timing_i[3]}
ilo_budget input -min -15 {timing_i[4]}
ilo_budget input -min -15 {timing_i[5]}
ilo_budget input -min -5 {timing_i[6]}
ilo_budget input -min -10 {timing_i[7]}
ilo_budget input -min 35 {timing_i[8]}
ilo_budget input -min 25 {timing_i[9]}
ilo_budget input -min 20 {timing_i[10]}
ilo_budget input -min 25 {timing_i[11]}
ilo_budget input -min 20 {timing_i[12]}
ilo_budget input -min -40 {timing_i[13]}
ilo_budget input -min -30 {timing_i[14]}
ilo_budget input -min -10 {timing_i[15]}
ilo_budget input -min -15 {timing_i[16]}
ilo_budget input -min -25 {timing_i[17]}
ilo_budget input -min 20 {timing_i[27]}
ilo_budget input -min 20 {timing_i[28]}
ilo_budget input -min 20 {timing_i[29]}
ilo_budget input -min 20 {timing_i[30]}
ilo_budget input -min 20 {timing_i[31]}
ilo_budget input -min 20 {timing_i[32]}
ilo_budget input -min 25 {timing_i[33]}
ilo_budget input -min 25 {timing_i[34]}
ilo_budget input -min 20 {timing_i[35]}
ilo_budget input -min 20 {timing_i[36]}
ilo_budget input -min 20 {timing_i[37]}
ilo_budget input -min 20 {timing_i[38]}
ilo_budget input -min 20 {timing_i[177]}
ilo_budget input -min 40 {timing_i[178]}
ilo_budget input -min 40 {timing_i[179]}
ilo_budget input -min 45 {timing_i[180]}
ilo_budget input -min 40 {timing_i[181]}
ilo_budget input -min 40 {timing_i[182]}
ilo_budget input -min 40 {timing_i[183]}
ilo_budget input -min 45 {timing_i[184]}
ilo_budget input -min 0 {wpe_line_i[0]}
ilo_budget input -min 0 {wpe_line_i[1]}
ilo_budget input -min 0 {wpe_line_i[2]}
ilo_budget input -min 0 {wpe_line_i[3]}
ilo_budget input -min 0 {wpe_line_i[4]}
ilo_budget input -min 0 {wpe_line_i[5]}
ilo_budget input -min 0 {wpe_line_i[6]}
ilo_budget input -min 0 {wpe_line_i[7]}
ilo_budget input -min 0 {wpe_line_i[8]}
ilo_budget input -min 0 {wpe_line_i[9]}
ilo_budget input -min 0 {wpe_line_i[10]}
ilo_budget input -min 0 {wpe_line_i[11]}
ilo_budget input -min 0 {wpe_line_i[12]}
ilo_budget input -min 0 {wpe_line_i[13]}
ilo_budget input -min 0 {wpe_line_i[14]}
ilo_budget input -min 0 {wpe_line_i[15]}
ilo_budget input -min 0 {wpe_line_i[16]}
ilo_budget input -min 0 {wpe_line_i[17]}
ilo_budget input -min 0 {wpe_line_i[18]}
ilo_budget input -min 0 {wpe_line_i[19]}
ilo_budget input -min 0 {wpe_line_i[20]}
ilo_budget input -min 0 {wpe_line_i[21]}
ilo_budget input -min 0 {wpe_line_i[22]}
ilo_budget input -min 5 {wpe_line_i[23]}
ilo_budget input -min 0 {wpe_line_i[24]}
ilo_budget output -min -35 {busy_o}
ilo_budget output -min -10 {cmd_event_o[0]}
ilo_budget output -min -10 {cmd_event_o[1]}
ilo_budget output -min -15 {cmd_event_o[2]}
ilo_budget output -min -15 {cmd_event_o[3]}
ilo_budget output -min -15 {cmd_event_o[4]}
ilo_budget output -min -15 {cmd_event_o[5]}
ilo_budget output -min -20 {cmd_event_o[6]}
ilo_budget output -min -20 {cmd_event_o[7]}
ilo_budget output -min -20 {cmd_event_o[8]}
ilo_budget output -min -20 {cmd_event_o[9]}
ilo_budget output -min -20 {cmd_event_o[10]}
ilo_budget output -min -20 {cmd_event_o[11]}
ilo_budget output -min -20 {cmd_event_o[12]}
ilo_budget output -min -20 {cmd_event_o[13]}
ilo_budget output -min -20 {cmd_event_o[14]}
ilo_budget output -min -20 {cmd_event_o[15]}
ilo_budget output -min -20 {cmd_event_o[16]}
ilo_budget output -min -20 {cmd_event_o[17]}
ilo_budget output -min -20 {cmd_event_o[18]}
ilo_budget output -min -20 {cmd_event_o[19]}
ilo_budget output -min -20 {cmd_event_o[20]}
ilo_budget output -min -20 {cmd_event_o[21]}
ilo_budget output -min -15 {cmd_event_o[22]}
ilo_budget output -min -20 {cmd_event_o[23]}
ilo_budget output -min -20 {cmd_event_o[24]}
ilo_budget output -min -20 {cmd_event_o[25]}
ilo_budget output -min -15 {cmd_event_o[26]}
ilo_budget output -min -20 {cmd_event_o[52]}
ilo_budget output -min -20 {cmd_event_o[53]}
ilo_budget output -min -20 {cmd_event_o[54]}
ilo_budget output -min -20 {cmd_event_o[55]}
ilo_budget output -min -50 {fatal_o}
ilo_budget output -min 0 {owed_back_o[32]}
ilo_budget output -min 5 {owed_back_o[33]}
ilo_budget output -min 5 {owed_back_o[34]}
ilo_budget output -min 10 {owed_back_o[35]}
ilo_budget output -min 5 {owed_back_o[38]}
ilo_budget output -min 5 {owed_back_o[39]}
ilo_budget output -min 5 {owed_back_o[40]}
ilo_budget output -min 5 {owed_back_o[41]}
ilo_budget output -min 5 {owed_back_o[42]}
ilo_budget output -min -20 {owed_hit_o}
ilo_budget output -min -60 {recovery_block_o}
ilo_budget output -min -5 {ref_cancel_o[0]}
ilo_budget output -min -5 {ref_cancel_o[1]}
ilo_budget output -min -15 {ref_cancel_o[2]}
ilo_budget output -min -15 {ref_cancel_o[3]}
ilo_budget output -min -5 {ref_cancel_o[4]}
ilo_budget output -min -5 {ref_cancel_o[5]}
ilo_budget output -min -5 {ref_cancel_o[6]}
ilo_budget output -min -5 {ref_cancel_o[7]}
ilo_budget output -min -5 {ref_cancel_o[8]}
ilo_budget output -min -15 {ref_cancel_o[9]}
ilo_budget output -min -15 {ref_cancel_o[10]}
ilo_budget output -min -15 {ref_cancel_o[11]}
ilo_budget output -min -5 {ref_cancel_o[12]}
ilo_budget output -min 5 {ref_cancel_o[13]}
ilo_budget output -min -5 {ref_cancel_o[14]}
ilo_budget output -min -15 {ref_cancel_o[15]}
ilo_budget output -min -5 {ref_wait_o}
ilo_budget output -min -15 {refab_cancel_o}
ilo_budget output -min -10 {rty_cmd_o[1]}
ilo_budget output -min -10 {rty_cmd_o[2]}
ilo_budget output -min -10 {rty_cmd_o[3]}
ilo_budget output -min -10 {rty_cmd_o[4]}
ilo_budget output -min -10 {rty_cmd_o[5]}
ilo_budget output -min -15 {rty_cmd_o[6]}
ilo_budget output -min -10 {rty_cmd_o[7]}
ilo_budget output -min -10 {rty_cmd_o[8]}
ilo_budget output -min -15 {rty_cmd_o[9]}
ilo_budget output -min -10 {rty_cmd_o[10]}
ilo_budget output -min -10 {rty_cmd_o[11]}
ilo_budget output -min -5 {rty_cmd_o[12]}
ilo_budget output -min 15 {rty_cmd_o[13]}
ilo_budget output -min 10 {rty_cmd_o[14]}
ilo_budget output -min 10 {rty_cmd_o[15]}
ilo_budget output -min 10 {rty_cmd_o[16]}
ilo_budget output -min 5 {rty_cmd_o[17]}
ilo_budget output -min 20 {rty_cmd_o[18]}
ilo_budget output -min 10 {rty_cmd_o[19]}
ilo_budget output -min 15 {rty_cmd_o[20]}
ilo_budget output -min 15 {rty_cmd_o[21]}
ilo_budget output -min 10 {rty_cmd_o[22]}
ilo_budget output -min 10 {rty_cmd_o[23]}
ilo_budget output -min 15 {rty_cmd_o[24]}
ilo_budget output -min 15 {rty_cmd_o[25]}
ilo_budget output -min 10 {rty_cmd_o[26]}
ilo_budget output -min 15 {rty_cmd_o[27]}
ilo_budget output -min 10 {rty_cmd_o[28]}
ilo_budget output -min 15 {rty_cmd_o[29]}
ilo_budget output -min 15 {rty_cmd_o[30]}
ilo_budget output -min 5 {rty_cmd_o[31]}
ilo_budget output -min 0 {rty_cmd_o[32]}
ilo_budget output -min 0 {rty_cmd_o[33]}
ilo_budget output -min 0 {rty_cmd_o[34]}
ilo_budget output -min 5 {rty_cmd_o[35]}
ilo_budget output -min -10 {rty_cmd_o[36]}
ilo_budget output -min -15 {rty_cmd_o[37]}
ilo_budget output -min -10 {rty_cmd_o[38]}
ilo_budget output -min -10 {rty_cmd_o[39]}
ilo_budget output -min -5 {rty_cmd_o[40]}
ilo_budget output -min -5 {rty_cmd_o[41]}
ilo_budget output -min 0 {rty_col_o[0]}
ilo_budget output -min 0 {rty_col_o[1]}
ilo_budget output -min 0 {rty_col_o[2]}
ilo_budget output -min 0 {rty_col_o[3]}
ilo_budget output -min 0 {rty_col_o[4]}
ilo_budget output -min 0 {rty_col_o[5]}
ilo_budget output -min 0 {rty_col_o[6]}
ilo_budget output -min 0 {rty_col_o[7]}
ilo_budget output -min 0 {rty_col_o[8]}
ilo_budget output -min 0 {rty_col_o[9]}
ilo_budget output -min 0 {rty_col_o[10]}
ilo_budget output -min 0 {rty_col_o[11]}
ilo_budget output -min 0 {rty_col_o[12]}
ilo_budget output -min 0 {rty_col_o[13]}
ilo_budget output -min 0 {rty_col_o[14]}
ilo_budget output -min 0 {rty_col_o[15]}
ilo_budget output -min 0 {rty_col_o[16]}
ilo_budget output -min 0 {rty_col_o[17]}
ilo_budget output -min 0 {rty_col_o[18]}
ilo_budget output -min 0 {rty_col_o[19]}
ilo_budget output -min 0 {rty_col_o[20]}
ilo_budget output -min 0 {rty_col_o[21]}
ilo_budget output -min 0 {rty_col_o[22]}
ilo_budget output -min 0 {rty_col_o[23]}
ilo_budget output -min 0 {rty_col_o[24]}
ilo_budget output -min 0 {rty_col_o[25]}
ilo_budget output -min 0 {rty_col_o[26]}
ilo_budget output -min 0 {rty_col_o[27]}
ilo_budget output -min 0 {rty_col_o[28]}
ilo_budget output -min 0 {rty_col_o[29]}
ilo_budget output -min 0 {rty_col_o[30]}
ilo_budget output -min -10 {rty_col_o[31]}
ilo_budget output -min -60 {rty_valid_o}
ilo_budget output -min -10 {win_empty_o}
ilo_budget output -min -20 {win_room_o}
ilo_budget output -min -5 {wpe_entry_o[0]}
ilo_budget output -min -25 {wpe_entry_o[1]}
ilo_budget output -min -25 {wpe_entry_o[2]}
ilo_budget output -min -30 {wpe_entry_o[3]}
ilo_budget output -min -30 {wpe_entry_o[4]}
ilo_budget output -min -30 {wpe_entry_o[5]}
ilo_budget output -min -5 {wr_confirm_o[0]}
ilo_budget output -min -10 {wr_confirm_o[1]}
ilo_budget output -min -15 {wr_confirm_o[2]}
ilo_budget output -min -15 {wr_confirm_o[3]}
ilo_budget output -min -5 {wr_confirm_o[4]}
ilo_budget output -min -5 {wr_confirm_o[5]}
ilo_budget output -min -20 {wr_confirm_o[6]}
