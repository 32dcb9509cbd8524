# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -max port budgets of ilo_timing from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {bank_act_ok_now_i[0]}
ilo_untimed input {bank_act_ok_now_i[1]}
ilo_untimed input {bank_act_ok_now_i[2]}
ilo_untimed input {bank_act_ok_now_i[3]}
ilo_untimed input {bank_act_ok_now_i[4]}
ilo_untimed input {bank_act_ok_now_i[5]}
ilo_untimed input {bank_act_ok_now_i[6]}
ilo_untimed input {bank_act_ok_now_i[7]}
ilo_untimed input {bank_act_ok_now_i[8]}
ilo_untimed input {bank_act_ok_now_i[9]}
ilo_untimed input {bank_act_ok_now_i[10]}
ilo_untimed input {bank_act_ok_now_i[11]}
ilo_untimed input {bank_act_ok_now_i[12]}
ilo_untimed input {bank_act_ok_now_i[13]}
ilo_untimed input {bank_act_ok_now_i[14]}
ilo_untimed input {bank_act_ok_now_i[15]}
ilo_untimed input {bank_col_ok_now_i[0]}
ilo_untimed input {bank_col_ok_now_i[1]}
ilo_untimed input {bank_col_ok_now_i[2]}
ilo_untimed input {bank_col_ok_now_i[3]}
ilo_untimed input {bank_col_ok_now_i[4]}
ilo_untimed input {bank_col_ok_now_i[5]}
ilo_untimed input {bank_col_ok_now_i[6]}
ilo_untimed input {bank_col_ok_now_i[7]}
ilo_untimed input {bank_col_ok_now_i[8]}
ilo_untimed input {bank_col_ok_now_i[9]}
ilo_untimed input {bank_col_ok_now_i[10]}
ilo_untimed input {bank_col_ok_now_i[11]}
ilo_untimed input {bank_col_ok_now_i[12]}
ilo_untimed input {bank_col_ok_now_i[13]}
ilo_untimed input {bank_col_ok_now_i[14]}
ilo_untimed input {bank_col_ok_now_i[15]}
ilo_untimed input {bank_pre_ok_now_i[0]}
ilo_untimed input {bank_pre_ok_now_i[1]}
ilo_untimed input {bank_pre_ok_now_i[2]}
ilo_untimed input {bank_pre_ok_now_i[3]}
ilo_untimed input {bank_pre_ok_now_i[4]}
ilo_untimed input {bank_pre_ok_now_i[5]}
ilo_untimed input {bank_pre_ok_now_i[6]}
ilo_untimed input {bank_pre_ok_now_i[7]}
ilo_untimed input {bank_pre_ok_now_i[8]}
ilo_untimed input {bank_pre_ok_now_i[9]}
ilo_untimed input {bank_pre_ok_now_i[10]}
ilo_untimed input {bank_pre_ok_now_i[11]}
ilo_untimed input {bank_pre_ok_now_i[12]}
ilo_untimed input {bank_pre_ok_now_i[13]}
ilo_untimed input {bank_pre_ok_now_i[14]}
ilo_untimed input {bank_pre_ok_now_i[15]}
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
ilo_untimed input {slots_i[32]}
ilo_untimed input {slots_i[33]}
ilo_untimed input {slots_i[34]}
ilo_untimed input {slots_i[35]}
ilo_untimed input {slots_i[36]}
ilo_untimed input {slots_i[37]}
ilo_untimed input {slots_i[38]}
ilo_untimed input {slots_i[39]}
ilo_untimed input {slots_i[40]}
ilo_untimed input {slots_i[41]}
ilo_untimed input {slots_i[42]}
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
ilo_untimed input {slots_i[60]}
ilo_untimed input {slots_i[61]}
ilo_untimed input {slots_i[62]}
ilo_untimed input {slots_i[63]}
ilo_untimed input {slots_i[64]}
ilo_untimed input {slots_i[65]}
ilo_untimed input {slots_i[66]}
ilo_untimed input {slots_i[67]}
ilo_untimed input {slots_i[68]}
ilo_untimed input {slots_i[69]}
ilo_untimed input {slots_i[70]}
ilo_untimed input {slots_i[71]}
ilo_untimed input {slots_i[72]}
ilo_untimed input {slots_i[73]}
ilo_untimed input {slots_i[74]}
ilo_untimed input {slots_i[75]}
ilo_untimed input {slots_i[76]}
ilo_untimed input {slots_i[79]}
ilo_untimed input {slots_i[80]}
ilo_untimed input {slots_i[86]}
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
ilo_untimed input {slots_i[99]}
ilo_untimed input {slots_i[100]}
ilo_untimed input {slots_i[101]}
ilo_untimed input {slots_i[102]}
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
ilo_untimed input {slots_i[118]}
ilo_untimed input {slots_i[119]}
ilo_untimed input {slots_i[122]}
ilo_untimed input {slots_i[123]}
ilo_untimed input {slots_i[129]}
ilo_untimed input {slots_i[130]}
ilo_untimed input {slots_i[131]}
ilo_untimed input {slots_i[132]}
ilo_untimed input {slots_i[133]}
ilo_untimed input {slots_i[134]}
ilo_untimed input {slots_i[135]}
ilo_untimed input {slots_i[136]}
ilo_untimed input {slots_i[137]}
ilo_untimed input {slots_i[138]}
ilo_untimed input {slots_i[139]}
ilo_untimed input {slots_i[140]}
ilo_untimed input {slots_i[141]}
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
ilo_untimed input {slots_i[161]}
ilo_untimed input {slots_i[162]}
ilo_untimed input {slots_i[163]}
ilo_untimed input {slots_i[164]}
ilo_untimed input {slots_i[165]}
ilo_untimed input {slots_i[166]}
ilo_untimed input {timing_i[0]}
ilo_untimed input {timing_i[1]}
ilo_untimed input {timing_i[2]}
ilo_untimed input {timing_i[3]}
ilo_untimed input {timing_i[4]}
ilo_untimed input {timing_i[5]}
ilo_untimed input {timing_i[6]}
ilo_untimed input {timing_i[7]}
ilo_untimed input {timing_i[8]}
ilo_untimed input {timing_i[9]}
ilo_untimed input {timing_i[10]}
ilo_untimed input {timing_i[11]}
ilo_untimed input {timing_i[12]}
ilo_untimed input {timing_i[13]}
ilo_untimed input {timing_i[14]}
ilo_untimed input {timing_i[15]}
ilo_untimed input {timing_i[16]}
ilo_untimed input {timing_i[17]}
ilo_untimed input {timing_i[18]}
ilo_untimed input {timing_i[19]}
ilo_untimed input {timing_i[20]}
ilo_untimed input {timing_i[21]}
ilo_untimed input {timing_i[22]}
ilo_untimed input {timing_i[23]}
ilo_untimed input {timing_i[24]}
ilo_untimed input {timing_i[25]}
ilo_untimed input {timing_i[26]}
ilo_untimed input {timing_i[27]}
ilo_untimed input {timing_i[28]}
ilo_untimed input {timing_i[29]}
ilo_untimed input {timing_i[30]}
ilo_untimed input {timing_i[31]}
ilo_untimed input {timing_i[32]}
ilo_untimed input {timing_i[33]}
ilo_untimed input {timing_i[34]}
ilo_untimed input {timing_i[35]}
ilo_untimed input {timing_i[36]}
ilo_untimed input {timing_i[37]}
ilo_untimed input {timing_i[38]}
ilo_untimed input {timing_i[65]}
ilo_untimed input {timing_i[66]}
ilo_untimed input {timing_i[67]}
ilo_untimed input {timing_i[68]}
ilo_untimed input {timing_i[69]}
ilo_untimed input {timing_i[70]}
ilo_untimed input {timing_i[71]}
ilo_untimed input {timing_i[72]}
ilo_untimed input {timing_i[137]}
ilo_untimed input {timing_i[145]}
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
ilo_untimed input {timing_i[177]}
ilo_untimed input {timing_i[178]}
ilo_untimed input {timing_i[179]}
ilo_untimed input {timing_i[180]}
ilo_untimed input {timing_i[181]}
ilo_untimed input {timing_i[182]}
ilo_untimed input {timing_i[183]}
ilo_untimed input {timing_i[184]}
ilo_budget input -max 1315 {bank_act_ok_i[0]}
ilo_budget input -max 1325 {bank_act_ok_i[1]}
ilo_budget input -max 1365 {bank_act_ok_i[2]}
ilo_budget input -max 1350 {bank_act_ok_i[3]}
ilo_budget input -max 1350 {bank_act_ok_i[4]}
ilo_budget input -max 1375 {bank_act_ok_i[5]}
ilo_budget input -max 1345 {bank_act_ok_i[6]}
ilo_budget input -max 1395 {bank_act_ok_i[7]}
ilo_budget input -max 1335 {bank_act_ok_i[8]}
ilo_budget input -max 1280 {bank_act_ok_i[9]}
ilo_budget input -max 1390 {bank_act_ok_i[10]}
ilo_budget input -max 1340 {bank_act_ok_i[11]}
ilo_budget input -max 1330 {bank_act_ok_i[12]}
ilo_budget input -max 1255 {bank_act_ok_i[13]}
ilo_budget input -max 1290 {bank_act_ok_i[14]}
ilo_budget input -max 1240 {bank_act_ok_i[15]}
ilo_budget input -max 1570 {bank_col_ok_i[0]}
ilo_budget input -max 1600 {bank_col_ok_i[1]}
ilo_budget input -max 1580 {bank_col_ok_i[2]}
ilo_budget input -max 1575 {bank_col_ok_i[3]}
ilo_budget input -max 1695 {bank_col_ok_i[4]}
ilo_budget input -max 1700 {bank_col_ok_i[5]}
ilo_budget input -max 1670 {bank_col_ok_i[6]}
ilo_budget input -max 1675 {bank_col_ok_i[7]}
ilo_budget input -max 1735 {bank_col_ok_i[8]}
ilo_budget input -max 1685 {bank_col_ok_i[9]}
ilo_budget input -max 1695 {bank_col_ok_i[10]}
ilo_budget input -max 1675 {bank_col_ok_i[11]}
ilo_budget input -max 1670 {bank_col_ok_i[12]}
ilo_budget input -max 1545 {bank_col_ok_i[13]}
ilo_budget input -max 1650 {bank_col_ok_i[14]}
ilo_budget input -max 1605 {bank_col_ok_i[15]}
ilo_budget input -max 1245 {bank_pre_ok_i[0]}
ilo_budget input -max 1275 {bank_pre_ok_i[1]}
ilo_budget input -max 1295 {bank_pre_ok_i[2]}
ilo_budget input -max 1305 {bank_pre_ok_i[3]}
ilo_budget input -max 1270 {bank_pre_ok_i[4]}
ilo_budget input -max 1235 {bank_pre_ok_i[5]}
ilo_budget input -max 1270 {bank_pre_ok_i[6]}
ilo_budget input -max 1240 {bank_pre_ok_i[7]}
ilo_budget input -max 1285 {bank_pre_ok_i[8]}
ilo_budget input -max 1300 {bank_pre_ok_i[9]}
ilo_budget input -max 1260 {bank_pre_ok_i[10]}
ilo_budget input -max 1265 {bank_pre_ok_i[11]}
ilo_budget input -max 1220 {bank_pre_ok_i[12]}
ilo_budget input -max 1310 {bank_pre_ok_i[13]}
ilo_budget input -max 1250 {bank_pre_ok_i[14]}
ilo_budget input -max 1155 {bank_pre_ok_i[15]}
ilo_budget input -max 795 {refab_cancel_i}
ilo_budget input -max 425 {slots_i[77]}
ilo_budget input -max 395 {slots_i[78]}
ilo_budget input -max 285 {slots_i[81]}
ilo_budget input -max 285 {slots_i[82]}
ilo_budget input -max 275 {slots_i[83]}
ilo_budget input -max 280 {slots_i[84]}
ilo_budget input -max 330 {slots_i[85]}
ilo_budget input -max 320 {slots_i[120]}
ilo_budget input -max 315 {slots_i[121]}
ilo_budget input -max 305 {slots_i[124]}
ilo_budget input -max 285 {slots_i[125]}
ilo_budget input -max 285 {slots_i[126]}
ilo_budget input -max 270 {slots_i[127]}
ilo_budget input -max 300 {slots_i[128]}
ilo_budget input -max 280 {slots_i[167]}
ilo_budget input -max 305 {slots_i[168]}
ilo_budget input -max 310 {slots_i[169]}
ilo_budget input -max 270 {slots_i[170]}
ilo_budget input -max 295 {slots_i[171]}
ilo_budget input -max 275 {timing_i[39]}
ilo_budget input -max 275 {timing_i[40]}
ilo_budget input -max 265 {timing_i[41]}
ilo_budget input -max 250 {timing_i[42]}
ilo_budget input -max 255 {timing_i[43]}
ilo_budget input -max 265 {timing_i[44]}
ilo_budget input -max 240 {timing_i[45]}
ilo_budget input -max 265 {timing_i[46]}
ilo_budget input -max 280 {timing_i[47]}
ilo_budget input -max 275 {timing_i[48]}
ilo_budget input -max 240 {timing_i[49]}
ilo_budget input -max 245 {timing_i[50]}
ilo_budget input -max 280 {timing_i[51]}
ilo_budget input -max 250 {timing_i[52]}
ilo_budget input -max 250 {timing_i[53]}
ilo_budget input -max 250 {timing_i[54]}
ilo_budget input -max 250 {timing_i[55]}
ilo_budget input -max 245 {timing_i[56]}
ilo_budget input -max 255 {timing_i[57]}
ilo_budget input -max 250 {timing_i[58]}
ilo_budget input -max 250 {timing_i[59]}
ilo_budget input -max 250 {timing_i[60]}
ilo_budget input -max 250 {timing_i[61]}
ilo_budget input -max 250 {timing_i[62]}
ilo_budget input -max 235 {timing_i[63]}
ilo_budget input -max 240 {timing_i[64]}
ilo_budget input -max 425 {timing_i[73]}
ilo_budget input -max 245 {timing_i[74]}
ilo_budget input -max 300 {timing_i[75]}
ilo_budget input -max 295 {timing_i[76]}
ilo_budget input -max 285 {timing_i[77]}
ilo_budget input -max 270 {timing_i[78]}
ilo_budget input -max 295 {timing_i[79]}
ilo_budget input -max 280 {timing_i[80]}
ilo_budget input -max 395 {timing_i[81]}
ilo_budget input -max 260 {timing_i[82]}
ilo_budget input -max 270 {timing_i[83]}
ilo_budget input -max 260 {timing_i[84]}
ilo_budget input -max 275 {timing_i[85]}
ilo_budget input -max 265 {timing_i[86]}
ilo_budget input -max 260 {timing_i[87]}
ilo_budget input -max 275 {timing_i[88]}
ilo_budget input -max 430 {timing_i[89]}
ilo_budget input -max 275 {timing_i[90]}
ilo_budget input -max 240 {timing_i[91]}
ilo_budget input -max 255 {timing_i[92]}
ilo_budget input -max 275 {timing_i[93]}
ilo_budget input -max 275 {timing_i[94]}
ilo_budget input -max 245 {timing_i[95]}
ilo_budget input -max 245 {timing_i[96]}
ilo_budget input -max 1600 {timing_i[97]}
ilo_budget input -max 1600 {timing_i[98]}
ilo_budget input -max 1580 {timing_i[99]}
ilo_budget input -max 1260 {timing_i[100]}
ilo_budget input -max 1515 {timing_i[101]}
ilo_budget input -max 1565 {timing_i[102]}
ilo_budget input -max 1575 {timing_i[103]}
ilo_budget input -max 1595 {timing_i[104]}
ilo_budget input -max 230 {timing_i[105]}
ilo_budget input -max 235 {timing_i[106]}
ilo_budget input -max 245 {timing_i[107]}
ilo_budget input -max 275 {timing_i[108]}
ilo_budget input -max 255 {timing_i[109]}
ilo_budget input -max 240 {timing_i[110]}
ilo_budget input -max 245 {timing_i[111]}
ilo_budget input -max 235 {timing_i[112]}
ilo_budget input -max 260 {timing_i[113]}
ilo_budget input -max 250 {timing_i[114]}
ilo_budget input -max 270 {timing_i[115]}
ilo_budget input -max 260 {timing_i[116]}
ilo_budget input -max 260 {timing_i[117]}
ilo_budget input -max 240 {timing_i[118]}
ilo_budget input -max 270 {timing_i[119]}
ilo_budget input -max 270 {timing_i[120]}
ilo_budget input -max 330 {timing_i[121]}
ilo_budget input -max 245 {timing_i[122]}
ilo_budget input -max 240 {timing_i[123]}
ilo_budget input -max 245 {timing_i[124]}
ilo_budget input -max 255 {timing_i[125]}
ilo_budget input -max 255 {timing_i[126]}
ilo_budget input -max 245 {timing_i[127]}
ilo_budget input -max 245 {timing_i[128]}
ilo_budget input -max 385 {timing_i[129]}
ilo_budget input -max 260 {timing_i[130]}
ilo_budget input -max 260 {timing_i[131]}
ilo_budget input -max 250 {timing_i[132]}
ilo_budget input -max 250 {timing_i[133]}
ilo_budget input -max 265 {timing_i[134]}
ilo_budget input -max 270 {timing_i[135]}
ilo_budget input -max 265 {timing_i[136]}
ilo_budget input -max 260 {timing_i[138]}
ilo_budget input -max 280 {timing_i[139]}
ilo_budget input -max 280 {timing_i[140]}
ilo_budget input -max 275 {timing_i[141]}
ilo_budget input -max 275 {timing_i[142]}
ilo_budget input -max 255 {timing_i[143]}
ilo_budget input -max 270 {timing_i[144]}
ilo_budget input -max 265 {timing_i[146]}
ilo_budget input -max 290 {timing_i[147]}
ilo_budget input -max 285 {timing_i[148]}
ilo_budget input -max 250 {timing_i[149]}
ilo_budget input -max 250 {timing_i[150]}
ilo_budget input -max 250 {timing_i[151]}
ilo_budget input -max 270 {timing_i[152]}
ilo_budget output -max 1480 {act_legal_o[0]}
ilo_budget output -max 1400 {act_legal_o[1]}
ilo_budget output -max 1405 {act_legal_o[2]}
ilo_budget output -max 1390 {act_legal_o[3]}
ilo_budget output -max 1475 {act_legal_o[4]}
ilo_budget output -max 1390 {act_legal_o[5]}
ilo_budget output -max 1385 {act_legal_o[6]}
ilo_budget output -max 1390 {act_legal_o[7]}
ilo_budget output -max 1485 {act_legal_o[8]}
ilo_budget output -max 1395 {act_legal_o[9]}
ilo_budget output -max 1400 {act_legal_o[10]}
ilo_budget output -max 1405 {act_legal_o[11]}
ilo_budget output -max 1485 {act_legal_o[12]}
ilo_budget output -max 1390 {act_legal_o[13]}
ilo_budget output -max 1395 {act_legal_o[14]}
ilo_budget output -max 1405 {act_legal_o[15]}
ilo_budget output -max 985 {act_ok_o[0]}
ilo_budget output -max 975 {act_ok_o[1]}
ilo_budget output -max 935 {act_ok_o[2]}
ilo_budget output -max 950 {act_ok_o[3]}
ilo_budget output -max 950 {act_ok_o[4]}
ilo_budget output -max 920 {act_ok_o[5]}
ilo_budget output -max 945 {act_ok_o[6]}
ilo_budget output -max 900 {act_ok_o[7]}
ilo_budget output -max 965 {act_ok_o[8]}
ilo_budget output -max 1000 {act_ok_o[9]}
ilo_budget output -max 905 {act_ok_o[10]}
ilo_budget output -max 960 {act_ok_o[11]}
ilo_budget output -max 960 {act_ok_o[12]}
ilo_budget output -max 1010 {act_ok_o[13]}
ilo_budget output -max 1000 {act_ok_o[14]}
ilo_budget output -max 1025 {act_ok_o[15]}
ilo_budget output -max 1830 {clear_legal_o}
ilo_budget output -max 1895 {hold_o[0]}
ilo_budget output -max 1940 {hold_o[1]}
ilo_budget output -max 1960 {hold_o[2]}
ilo_budget output -max 1750 {hold_o[3]}
ilo_budget output -max 1935 {hold_o[4]}
ilo_budget output -max 1890 {hold_o[5]}
ilo_budget output -max 1685 {hold_o[6]}
ilo_budget output -max 1420 {hold_o[7]}
ilo_budget output -max 1615 {hold_o[8]}
ilo_budget output -max 1605 {hold_o[9]}
ilo_budget output -max 1050 {pre_ok_o[0]}
ilo_budget output -max 1015 {pre_ok_o[1]}
ilo_budget output -max 1000 {pre_ok_o[2]}
ilo_budget output -max 990 {pre_ok_o[3]}
ilo_budget output -max 1025 {pre_ok_o[4]}
ilo_budget output -max 1055 {pre_ok_o[5]}
ilo_budget output -max 1015 {pre_ok_o[6]}
ilo_budget output -max 1045 {pre_ok_o[7]}
ilo_budget output -max 1010 {pre_ok_o[8]}
ilo_budget output -max 995 {pre_ok_o[9]}
ilo_budget output -max 1030 {pre_ok_o[10]}
ilo_budget output -max 1030 {pre_ok_o[11]}
ilo_budget output -max 1080 {pre_ok_o[12]}
ilo_budget output -max 975 {pre_ok_o[13]}
ilo_budget output -max 1040 {pre_ok_o[14]}
ilo_budget output -max 1135 {pre_ok_o[15]}
ilo_budget output -max 1690 {quiet_legal_o}
ilo_budget output -max 1525 {rd_legal_o[0]}
ilo_budget output -max 1445 {rd_legal_o[1]}
ilo_budget output -max 1460 {rd_legal_o[2]}
ilo_budget output -max 1440 {rd_legal_o[3]}
ilo_budget output -max 1525 {rd_legal_o[4]}
ilo_budget output -max 1435 {rd_legal_o[5]}
ilo_budget output -max 1440 {rd_legal_o[6]}
ilo_budget output -max 1450 {rd_legal_o[7]}
ilo_budget output -max 1525 {rd_legal_o[8]}
ilo_budget output -max 1460 {rd_legal_o[9]}
ilo_budget output -max 1460 {rd_legal_o[10]}
ilo_budget output -max 1440 {rd_legal_o[11]}
ilo_budget output -max 1520 {rd_legal_o[12]}
ilo_budget output -max 1440 {rd_legal_o[13]}
ilo_budget output -max 1450 {rd_legal_o[14]}
ilo_budget output -max 1450 {rd_legal_o[15]}
ilo_budget output -max 660 {rd_ok_o[0]}
ilo_budget output -max 640 {rd_ok_o[1]}
ilo_budget output -max 635 {rd_ok_o[2]}
ilo_budget output -max 660 {rd_ok_o[3]}
ilo_budget output -max 545 {rd_ok_o[4]}
ilo_budget output -max 540 {rd_ok_o[5]}
ilo_budget output -max 575 {rd_ok_o[6]}
ilo_budget output -max 565 {rd_ok_o[7]}
ilo_budget output -max 525 {rd_ok_o[8]}
ilo_budget output -max 570 {rd_ok_o[9]}
ilo_budget output -max 565 {rd_ok_o[10]}
ilo_budget output -max 585 {rd_ok_o[11]}
ilo_budget output -max 555 {rd_ok_o[12]}
ilo_budget output -max 700 {rd_ok_o[13]}
ilo_budget output -max 585 {rd_ok_o[14]}
ilo_budget output -max 615 {rd_ok_o[15]}
ilo_budget output -max 1495 {refpb_legal_o[0]}
ilo_budget output -max 1380 {refpb_legal_o[1]}
ilo_budget output -max 1370 {refpb_legal_o[2]}
ilo_budget output -max 1360 {refpb_legal_o[3]}
ilo_budget output -max 1390 {refpb_legal_o[4]}
ilo_budget output -max 1385 {refpb_legal_o[5]}
ilo_budget output -max 1385 {refpb_legal_o[6]}
ilo_budget output -max 1380 {refpb_legal_o[7]}
ilo_budget output -max 1375 {refpb_legal_o[8]}
ilo_budget output -max 1380 {refpb_legal_o[9]}
ilo_budget output -max 1375 {refpb_legal_o[10]}
ilo_budget output -max 1355 {refpb_legal_o[11]}
ilo_budget output -max 1385 {refpb_legal_o[12]}
ilo_budget output -max 1385 {refpb_legal_o[13]}
ilo_budget output -max 1385 {refpb_legal_o[14]}
ilo_budget output -max 1370 {refpb_legal_o[15]}
ilo_budget output -max 1495 {wr_legal_o[0]}
ilo_budget output -max 1400 {wr_legal_o[1]}
ilo_budget output -max 1430 {wr_legal_o[2]}
ilo_budget output -max 1405 {wr_legal_o[3]}
ilo_budget output -max 1485 {wr_legal_o[4]}
ilo_budget output -max 1400 {wr_legal_o[5]}
ilo_budget output -max 1405 {wr_legal_o[6]}
ilo_budget output -max 1410 {wr_legal_o[7]}
ilo_budget output -max 1495 {wr_legal_o[8]}
ilo_budget output -max 1410 {wr_legal_o[9]}
ilo_budget output -max 1425 {wr_legal_o[10]}
ilo_budget output -max 1400 {wr_legal_o[11]}
ilo_budget output -max 1530 {wr_legal_o[12]}
ilo_budget output -max 1460 {wr_legal_o[13]}
ilo_budget output -max 1455 {wr_legal_o[14]}
ilo_budget output -max 1460 {wr_legal_o[15]}
ilo_budget output -max 615 {wr_ok_o[0]}
ilo_budget output -max 640 {wr_ok_o[1]}
ilo_budget output -max 640 {wr_ok_o[2]}
ilo_budget output -max 645 {wr_ok_o[3]}
ilo_budget output -max 545 {wr_ok_o[4]}
ilo_budget output -max 530 {wr_ok_o[5]}
ilo_budget output -max 570 {wr_ok_o[6]}
ilo_budget output -max 535 {wr_ok_o[7]}
ilo_budget output -max 520 {wr_ok_o[8]}
ilo_budget output -max 550 {wr_ok_o[9]}
ilo_budget output -max 525 {wr_ok_o[10]}
ilo_budget output -max 525 {wr_ok_o[11]}
ilo_budget output -max 570 {wr_ok_o[12]}
ilo_budget output -max 625 {wr_ok_o[13]}
ilo_budget output -max 580 {wr_ok_o[14]}
ilo_budget output -max 615 {wr_ok_o[15]}
