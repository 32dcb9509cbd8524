# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -max port budgets of ilo_bank_state from the whole small build, 25 ps guard toward the tight side on a 5 ps grid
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
ilo_untimed input {slots_i[36]}
ilo_untimed input {slots_i[37]}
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
ilo_untimed output {act_ok_now_o[0]}
ilo_untimed output {act_ok_now_o[1]}
ilo_untimed output {act_ok_now_o[2]}
ilo_untimed output {act_ok_now_o[3]}
ilo_untimed output {act_ok_now_o[4]}
ilo_untimed output {act_ok_now_o[5]}
ilo_untimed output {act_ok_now_o[6]}
ilo_untimed output {act_ok_now_o[7]}
ilo_untimed output {act_ok_now_o[8]}
ilo_untimed output {act_ok_now_o[9]}
ilo_untimed output {act_ok_now_o[10]}
ilo_untimed output {act_ok_now_o[11]}
ilo_untimed output {act_ok_now_o[12]}
ilo_untimed output {act_ok_now_o[13]}
ilo_untimed output {act_ok_now_o[14]}
ilo_untimed output {act_ok_now_o[15]}
ilo_untimed output {col_ok_now_o[0]}
ilo_untimed output {col_ok_now_o[1]}
ilo_untimed output {col_ok_now_o[2]}
ilo_untimed output {col_ok_now_o[3]}
ilo_untimed output {col_ok_now_o[4]}
ilo_untimed output {col_ok_now_o[5]}
ilo_untimed output {col_ok_now_o[6]}
ilo_untimed output {col_ok_now_o[7]}
ilo_untimed output {col_ok_now_o[8]}
ilo_untimed output {col_ok_now_o[9]}
ilo_untimed output {col_ok_now_o[10]}
ilo_untimed output {col_ok_now_o[11]}
ilo_untimed output {col_ok_now_o[12]}
ilo_untimed output {col_ok_now_o[13]}
ilo_untimed output {col_ok_now_o[14]}
ilo_untimed output {col_ok_now_o[15]}
ilo_untimed output {pre_ok_now_o[0]}
ilo_untimed output {pre_ok_now_o[1]}
ilo_untimed output {pre_ok_now_o[2]}
ilo_untimed output {pre_ok_now_o[3]}
ilo_untimed output {pre_ok_now_o[4]}
ilo_untimed output {pre_ok_now_o[5]}
ilo_untimed output {pre_ok_now_o[6]}
ilo_untimed output {pre_ok_now_o[7]}
ilo_untimed output {pre_ok_now_o[8]}
ilo_untimed output {pre_ok_now_o[9]}
ilo_untimed output {pre_ok_now_o[10]}
ilo_untimed output {pre_ok_now_o[11]}
ilo_untimed output {pre_ok_now_o[12]}
ilo_untimed output {pre_ok_now_o[13]}
ilo_untimed output {pre_ok_now_o[14]}
ilo_untimed output {pre_ok_now_o[15]}
ilo_budget input -max 1310 {idle_close_i[0]}
ilo_budget input -max 1170 {idle_close_i[1]}
ilo_budget input -max 1250 {idle_close_i[2]}
ilo_budget input -max 1100 {idle_close_i[3]}
ilo_budget input -max 1040 {idle_close_i[4]}
ilo_budget input -max 940 {idle_close_i[5]}
ilo_budget input -max 965 {idle_close_i[6]}
ilo_budget input -max 930 {idle_close_i[7]}
ilo_budget input -max 485 {ref_cancel_i[0]}
ilo_budget input -max 450 {ref_cancel_i[1]}
ilo_budget input -max 470 {ref_cancel_i[2]}
ilo_budget input -max 460 {ref_cancel_i[3]}
ilo_budget input -max 380 {ref_cancel_i[4]}
ilo_budget input -max 380 {ref_cancel_i[5]}
ilo_budget input -max 375 {ref_cancel_i[6]}
ilo_budget input -max 380 {ref_cancel_i[7]}
ilo_budget input -max 375 {ref_cancel_i[8]}
ilo_budget input -max 440 {ref_cancel_i[9]}
ilo_budget input -max 460 {ref_cancel_i[10]}
ilo_budget input -max 460 {ref_cancel_i[11]}
ilo_budget input -max 460 {ref_cancel_i[12]}
ilo_budget input -max 380 {ref_cancel_i[13]}
ilo_budget input -max 370 {ref_cancel_i[14]}
ilo_budget input -max 490 {ref_cancel_i[15]}
ilo_budget input -max 365 {slots_i[32]}
ilo_budget input -max 325 {slots_i[33]}
ilo_budget input -max 370 {slots_i[34]}
ilo_budget input -max 355 {slots_i[35]}
ilo_budget input -max 285 {slots_i[38]}
ilo_budget input -max 300 {slots_i[39]}
ilo_budget input -max 285 {slots_i[40]}
ilo_budget input -max 285 {slots_i[41]}
ilo_budget input -max 295 {slots_i[42]}
ilo_budget input -max 955 {slots_i[60]}
ilo_budget input -max 955 {slots_i[61]}
ilo_budget input -max 955 {slots_i[62]}
ilo_budget input -max 955 {slots_i[63]}
ilo_budget input -max 955 {slots_i[64]}
ilo_budget input -max 950 {slots_i[65]}
ilo_budget input -max 955 {slots_i[66]}
ilo_budget input -max 940 {slots_i[67]}
ilo_budget input -max 960 {slots_i[68]}
ilo_budget input -max 955 {slots_i[69]}
ilo_budget input -max 955 {slots_i[70]}
ilo_budget input -max 955 {slots_i[71]}
ilo_budget input -max 955 {slots_i[72]}
ilo_budget input -max 965 {slots_i[73]}
ilo_budget input -max 960 {slots_i[74]}
ilo_budget input -max 335 {slots_i[75]}
ilo_budget input -max 315 {slots_i[76]}
ilo_budget input -max 400 {slots_i[77]}
ilo_budget input -max 375 {slots_i[78]}
ilo_budget input -max 285 {slots_i[81]}
ilo_budget input -max 285 {slots_i[82]}
ilo_budget input -max 275 {slots_i[83]}
ilo_budget input -max 280 {slots_i[84]}
ilo_budget input -max 330 {slots_i[85]}
ilo_budget input -max 320 {slots_i[118]}
ilo_budget input -max 330 {slots_i[119]}
ilo_budget input -max 320 {slots_i[120]}
ilo_budget input -max 315 {slots_i[121]}
ilo_budget input -max 305 {slots_i[124]}
ilo_budget input -max 285 {slots_i[125]}
ilo_budget input -max 285 {slots_i[126]}
ilo_budget input -max 270 {slots_i[127]}
ilo_budget input -max 300 {slots_i[128]}
ilo_budget input -max 355 {slots_i[161]}
ilo_budget input -max 340 {slots_i[162]}
ilo_budget input -max 325 {slots_i[163]}
ilo_budget input -max 340 {slots_i[164]}
ilo_budget input -max 280 {slots_i[167]}
ilo_budget input -max 305 {slots_i[168]}
ilo_budget input -max 310 {slots_i[169]}
ilo_budget input -max 270 {slots_i[170]}
ilo_budget input -max 295 {slots_i[171]}
ilo_budget input -max 250 {timing_i[65]}
ilo_budget input -max 270 {timing_i[66]}
ilo_budget input -max 245 {timing_i[67]}
ilo_budget input -max 240 {timing_i[68]}
ilo_budget input -max 245 {timing_i[69]}
ilo_budget input -max 240 {timing_i[70]}
ilo_budget input -max 245 {timing_i[71]}
ilo_budget input -max 240 {timing_i[72]}
ilo_budget input -max 255 {timing_i[137]}
ilo_budget input -max 260 {timing_i[138]}
ilo_budget input -max 280 {timing_i[139]}
ilo_budget input -max 280 {timing_i[140]}
ilo_budget input -max 275 {timing_i[141]}
ilo_budget input -max 275 {timing_i[142]}
ilo_budget input -max 255 {timing_i[143]}
ilo_budget input -max 270 {timing_i[144]}
ilo_budget input -max 260 {timing_i[145]}
ilo_budget input -max 265 {timing_i[146]}
ilo_budget input -max 290 {timing_i[147]}
ilo_budget input -max 285 {timing_i[148]}
ilo_budget input -max 250 {timing_i[149]}
ilo_budget input -max 250 {timing_i[150]}
ilo_budget input -max 250 {timing_i[151]}
ilo_budget input -max 270 {timing_i[152]}
ilo_budget input -max 600 {timing_i[153]}
ilo_budget input -max 270 {timing_i[154]}
ilo_budget input -max 260 {timing_i[155]}
ilo_budget input -max 265 {timing_i[156]}
ilo_budget input -max 260 {timing_i[157]}
ilo_budget input -max 260 {timing_i[158]}
ilo_budget input -max 285 {timing_i[159]}
ilo_budget input -max 280 {timing_i[160]}
ilo_budget input -max 250 {timing_i[161]}
ilo_budget input -max 250 {timing_i[162]}
ilo_budget input -max 270 {timing_i[163]}
ilo_budget input -max 235 {timing_i[164]}
ilo_budget input -max 235 {timing_i[165]}
ilo_budget input -max 250 {timing_i[166]}
ilo_budget input -max 245 {timing_i[167]}
ilo_budget input -max 255 {timing_i[168]}
ilo_budget input -max 250 {timing_i[169]}
ilo_budget input -max 235 {timing_i[170]}
ilo_budget input -max 270 {timing_i[171]}
ilo_budget input -max 270 {timing_i[172]}
ilo_budget input -max 245 {timing_i[173]}
ilo_budget input -max 260 {timing_i[174]}
ilo_budget input -max 255 {timing_i[175]}
ilo_budget input -max 230 {timing_i[176]}
ilo_budget input -max 350 {timing_i[177]}
ilo_budget input -max 275 {timing_i[178]}
ilo_budget input -max 265 {timing_i[179]}
ilo_budget input -max 290 {timing_i[180]}
ilo_budget input -max 270 {timing_i[181]}
ilo_budget input -max 255 {timing_i[182]}
ilo_budget input -max 275 {timing_i[183]}
ilo_budget input -max 270 {timing_i[184]}
ilo_budget output -max 1330 {act_legal_o[0]}
ilo_budget output -max 1300 {act_legal_o[1]}
ilo_budget output -max 1290 {act_legal_o[2]}
ilo_budget output -max 1305 {act_legal_o[3]}
ilo_budget output -max 1350 {act_legal_o[4]}
ilo_budget output -max 1380 {act_legal_o[5]}
ilo_budget output -max 1300 {act_legal_o[6]}
ilo_budget output -max 1365 {act_legal_o[7]}
ilo_budget output -max 1310 {act_legal_o[8]}
ilo_budget output -max 1275 {act_legal_o[9]}
ilo_budget output -max 1260 {act_legal_o[10]}
ilo_budget output -max 1260 {act_legal_o[11]}
ilo_budget output -max 1360 {act_legal_o[12]}
ilo_budget output -max 1325 {act_legal_o[13]}
ilo_budget output -max 1390 {act_legal_o[14]}
ilo_budget output -max 1365 {act_legal_o[15]}
ilo_budget output -max 1140 {act_ok_o[0]}
ilo_budget output -max 1130 {act_ok_o[1]}
ilo_budget output -max 1090 {act_ok_o[2]}
ilo_budget output -max 1105 {act_ok_o[3]}
ilo_budget output -max 1105 {act_ok_o[4]}
ilo_budget output -max 1080 {act_ok_o[5]}
ilo_budget output -max 1110 {act_ok_o[6]}
ilo_budget output -max 1060 {act_ok_o[7]}
ilo_budget output -max 1120 {act_ok_o[8]}
ilo_budget output -max 1175 {act_ok_o[9]}
ilo_budget output -max 1065 {act_ok_o[10]}
ilo_budget output -max 1115 {act_ok_o[11]}
ilo_budget output -max 1125 {act_ok_o[12]}
ilo_budget output -max 1200 {act_ok_o[13]}
ilo_budget output -max 1165 {act_ok_o[14]}
ilo_budget output -max 1215 {act_ok_o[15]}
ilo_budget output -max 2070 {bank_open_o[0]}
ilo_budget output -max 2035 {bank_open_o[1]}
ilo_budget output -max 2025 {bank_open_o[2]}
ilo_budget output -max 2045 {bank_open_o[3]}
ilo_budget output -max 2040 {bank_open_o[4]}
ilo_budget output -max 2045 {bank_open_o[5]}
ilo_budget output -max 2015 {bank_open_o[6]}
ilo_budget output -max 2035 {bank_open_o[7]}
ilo_budget output -max 2065 {bank_open_o[8]}
ilo_budget output -max 2025 {bank_open_o[9]}
ilo_budget output -max 2010 {bank_open_o[10]}
ilo_budget output -max 2170 {bank_open_o[11]}
ilo_budget output -max 2165 {bank_open_o[12]}
ilo_budget output -max 2035 {bank_open_o[13]}
ilo_budget output -max 2165 {bank_open_o[14]}
ilo_budget output -max 2015 {bank_open_o[15]}
ilo_budget output -max 2220 {bank_row_o[0]}
ilo_budget output -max 2220 {bank_row_o[1]}
ilo_budget output -max 2220 {bank_row_o[2]}
ilo_budget output -max 2220 {bank_row_o[3]}
ilo_budget output -max 2220 {bank_row_o[4]}
ilo_budget output -max 2220 {bank_row_o[5]}
ilo_budget output -max 2220 {bank_row_o[6]}
ilo_budget output -max 2220 {bank_row_o[7]}
ilo_budget output -max 2215 {bank_row_o[8]}
ilo_budget output -max 2220 {bank_row_o[9]}
ilo_budget output -max 2220 {bank_row_o[10]}
ilo_budget output -max 2220 {bank_row_o[11]}
ilo_budget output -max 2215 {bank_row_o[12]}
ilo_budget output -max 2220 {bank_row_o[13]}
ilo_budget output -max 2220 {bank_row_o[14]}
ilo_budget output -max 2215 {bank_row_o[15]}
ilo_budget output -max 2220 {bank_row_o[16]}
ilo_budget output -max 2220 {bank_row_o[17]}
ilo_budget output -max 2220 {bank_row_o[18]}
ilo_budget output -max 2220 {bank_row_o[19]}
ilo_budget output -max 2215 {bank_row_o[20]}
ilo_budget output -max 2220 {bank_row_o[21]}
ilo_budget output -max 2215 {bank_row_o[22]}
ilo_budget output -max 2215 {bank_row_o[23]}
ilo_budget output -max 2220 {bank_row_o[24]}
ilo_budget output -max 2220 {bank_row_o[25]}
ilo_budget output -max 2220 {bank_row_o[26]}
ilo_budget output -max 2215 {bank_row_o[27]}
ilo_budget output -max 2215 {bank_row_o[28]}
ilo_budget output -max 2215 {bank_row_o[29]}
ilo_budget output -max 2220 {bank_row_o[30]}
ilo_budget output -max 2220 {bank_row_o[31]}
ilo_budget output -max 2220 {bank_row_o[32]}
ilo_budget output -max 2220 {bank_row_o[33]}
ilo_budget output -max 2220 {bank_row_o[34]}
ilo_budget output -max 2220 {bank_row_o[35]}
ilo_budget output -max 2220 {bank_row_o[36]}
ilo_budget output -max 2220 {bank_row_o[37]}
ilo_budget output -max 2215 {bank_row_o[38]}
ilo_budget output -max 2220 {bank_row_o[39]}
ilo_budget output -max 2220 {bank_row_o[40]}
ilo_budget output -max 2220 {bank_row_o[41]}
ilo_budget output -max 2220 {bank_row_o[42]}
ilo_budget output -max 2220 {bank_row_o[43]}
ilo_budget output -max 2220 {bank_row_o[44]}
ilo_budget output -max 2220 {bank_row_o[45]}
ilo_budget output -max 2220 {bank_row_o[46]}
ilo_budget output -max 2220 {bank_row_o[47]}
ilo_budget output -max 2220 {bank_row_o[48]}
ilo_budget output -max 2220 {bank_row_o[49]}
ilo_budget output -max 2220 {bank_row_o[50]}
ilo_budget output -max 2220 {bank_row_o[51]}
ilo_budget output -max 2220 {bank_row_o[52]}
ilo_budget output -max 2215 {bank_row_o[53]}
ilo_budget output -max 2220 {bank_row_o[54]}
ilo_budget output -max 2220 {bank_row_o[55]}
ilo_budget output -max 2220 {bank_row_o[56]}
ilo_budget output -max 2215 {bank_row_o[57]}
ilo_budget output -max 2215 {bank_row_o[58]}
ilo_budget output -max 2220 {bank_row_o[59]}
ilo_budget output -max 2225 {bank_row_o[60]}
ilo_budget output -max 2220 {bank_row_o[61]}
ilo_budget output -max 2220 {bank_row_o[62]}
ilo_budget output -max 2225 {bank_row_o[63]}
ilo_budget output -max 2225 {bank_row_o[64]}
ilo_budget output -max 2225 {bank_row_o[65]}
ilo_budget output -max 2225 {bank_row_o[66]}
ilo_budget output -max 2225 {bank_row_o[67]}
ilo_budget output -max 2220 {bank_row_o[68]}
ilo_budget output -max 2220 {bank_row_o[69]}
ilo_budget output -max 2220 {bank_row_o[70]}
ilo_budget output -max 2225 {bank_row_o[71]}
ilo_budget output -max 2215 {bank_row_o[72]}
ilo_budget output -max 2220 {bank_row_o[73]}
ilo_budget output -max 2220 {bank_row_o[74]}
ilo_budget output -max 2225 {bank_row_o[75]}
ilo_budget output -max 2215 {bank_row_o[76]}
ilo_budget output -max 2220 {bank_row_o[77]}
ilo_budget output -max 2225 {bank_row_o[78]}
ilo_budget output -max 2225 {bank_row_o[79]}
ilo_budget output -max 2225 {bank_row_o[80]}
ilo_budget output -max 2225 {bank_row_o[81]}
ilo_budget output -max 2225 {bank_row_o[82]}
ilo_budget output -max 2220 {bank_row_o[83]}
ilo_budget output -max 2220 {bank_row_o[84]}
ilo_budget output -max 2220 {bank_row_o[85]}
ilo_budget output -max 2225 {bank_row_o[86]}
ilo_budget output -max 2220 {bank_row_o[87]}
ilo_budget output -max 2215 {bank_row_o[88]}
ilo_budget output -max 2220 {bank_row_o[89]}
ilo_budget output -max 2225 {bank_row_o[90]}
ilo_budget output -max 2220 {bank_row_o[91]}
ilo_budget output -max 2220 {bank_row_o[92]}
ilo_budget output -max 2225 {bank_row_o[93]}
ilo_budget output -max 2225 {bank_row_o[94]}
ilo_budget output -max 2225 {bank_row_o[95]}
ilo_budget output -max 2225 {bank_row_o[96]}
ilo_budget output -max 2225 {bank_row_o[97]}
ilo_budget output -max 2220 {bank_row_o[98]}
ilo_budget output -max 2220 {bank_row_o[99]}
ilo_budget output -max 2220 {bank_row_o[100]}
ilo_budget output -max 2225 {bank_row_o[101]}
ilo_budget output -max 2220 {bank_row_o[102]}
ilo_budget output -max 2220 {bank_row_o[103]}
ilo_budget output -max 2220 {bank_row_o[104]}
ilo_budget output -max 2225 {bank_row_o[105]}
ilo_budget output -max 2220 {bank_row_o[106]}
ilo_budget output -max 2220 {bank_row_o[107]}
ilo_budget output -max 2225 {bank_row_o[108]}
ilo_budget output -max 2225 {bank_row_o[109]}
ilo_budget output -max 2225 {bank_row_o[110]}
ilo_budget output -max 2225 {bank_row_o[111]}
ilo_budget output -max 2225 {bank_row_o[112]}
ilo_budget output -max 2220 {bank_row_o[113]}
ilo_budget output -max 2220 {bank_row_o[114]}
ilo_budget output -max 2220 {bank_row_o[115]}
ilo_budget output -max 2225 {bank_row_o[116]}
ilo_budget output -max 2215 {bank_row_o[117]}
ilo_budget output -max 2215 {bank_row_o[118]}
ilo_budget output -max 2220 {bank_row_o[119]}
ilo_budget output -max 2220 {bank_row_o[120]}
ilo_budget output -max 2220 {bank_row_o[121]}
ilo_budget output -max 2225 {bank_row_o[122]}
ilo_budget output -max 2225 {bank_row_o[123]}
ilo_budget output -max 2220 {bank_row_o[124]}
ilo_budget output -max 2220 {bank_row_o[125]}
ilo_budget output -max 2220 {bank_row_o[126]}
ilo_budget output -max 2220 {bank_row_o[127]}
ilo_budget output -max 2220 {bank_row_o[128]}
ilo_budget output -max 2220 {bank_row_o[129]}
ilo_budget output -max 2220 {bank_row_o[130]}
ilo_budget output -max 2220 {bank_row_o[131]}
ilo_budget output -max 2220 {bank_row_o[132]}
ilo_budget output -max 2220 {bank_row_o[133]}
ilo_budget output -max 2220 {bank_row_o[134]}
ilo_budget output -max 2220 {bank_row_o[135]}
ilo_budget output -max 2215 {bank_row_o[136]}
ilo_budget output -max 2225 {bank_row_o[137]}
ilo_budget output -max 2215 {bank_row_o[138]}
ilo_budget output -max 2220 {bank_row_o[139]}
ilo_budget output -max 2220 {bank_row_o[140]}
ilo_budget output -max 2220 {bank_row_o[141]}
ilo_budget output -max 2220 {bank_row_o[142]}
ilo_budget output -max 2220 {bank_row_o[143]}
ilo_budget output -max 2220 {bank_row_o[144]}
ilo_budget output -max 2215 {bank_row_o[145]}
ilo_budget output -max 2220 {bank_row_o[146]}
ilo_budget output -max 2215 {bank_row_o[147]}
ilo_budget output -max 2215 {bank_row_o[148]}
ilo_budget output -max 2220 {bank_row_o[149]}
ilo_budget output -max 2220 {bank_row_o[150]}
ilo_budget output -max 2220 {bank_row_o[151]}
ilo_budget output -max 2225 {bank_row_o[152]}
ilo_budget output -max 2220 {bank_row_o[153]}
ilo_budget output -max 2220 {bank_row_o[154]}
ilo_budget output -max 2220 {bank_row_o[155]}
ilo_budget output -max 2220 {bank_row_o[156]}
ilo_budget output -max 2220 {bank_row_o[157]}
ilo_budget output -max 2220 {bank_row_o[158]}
ilo_budget output -max 2220 {bank_row_o[159]}
ilo_budget output -max 2220 {bank_row_o[160]}
ilo_budget output -max 2220 {bank_row_o[161]}
ilo_budget output -max 2220 {bank_row_o[162]}
ilo_budget output -max 2220 {bank_row_o[163]}
ilo_budget output -max 2220 {bank_row_o[164]}
ilo_budget output -max 2220 {bank_row_o[165]}
ilo_budget output -max 2215 {bank_row_o[166]}
ilo_budget output -max 2225 {bank_row_o[167]}
ilo_budget output -max 2215 {bank_row_o[168]}
ilo_budget output -max 2220 {bank_row_o[169]}
ilo_budget output -max 2220 {bank_row_o[170]}
ilo_budget output -max 2220 {bank_row_o[171]}
ilo_budget output -max 2220 {bank_row_o[172]}
ilo_budget output -max 2220 {bank_row_o[173]}
ilo_budget output -max 2220 {bank_row_o[174]}
ilo_budget output -max 2215 {bank_row_o[175]}
ilo_budget output -max 2220 {bank_row_o[176]}
ilo_budget output -max 2220 {bank_row_o[177]}
ilo_budget output -max 2215 {bank_row_o[178]}
ilo_budget output -max 2220 {bank_row_o[179]}
ilo_budget output -max 2220 {bank_row_o[180]}
ilo_budget output -max 2225 {bank_row_o[181]}
ilo_budget output -max 2220 {bank_row_o[182]}
ilo_budget output -max 2220 {bank_row_o[183]}
ilo_budget output -max 2220 {bank_row_o[184]}
ilo_budget output -max 2220 {bank_row_o[185]}
ilo_budget output -max 2220 {bank_row_o[186]}
ilo_budget output -max 2220 {bank_row_o[187]}
ilo_budget output -max 2225 {bank_row_o[188]}
ilo_budget output -max 2225 {bank_row_o[189]}
ilo_budget output -max 2225 {bank_row_o[190]}
ilo_budget output -max 2225 {bank_row_o[191]}
ilo_budget output -max 2220 {bank_row_o[192]}
ilo_budget output -max 2225 {bank_row_o[193]}
ilo_budget output -max 2225 {bank_row_o[194]}
ilo_budget output -max 2220 {bank_row_o[195]}
ilo_budget output -max 2220 {bank_row_o[196]}
ilo_budget output -max 2220 {bank_row_o[197]}
ilo_budget output -max 2220 {bank_row_o[198]}
ilo_budget output -max 2215 {bank_row_o[199]}
ilo_budget output -max 2215 {bank_row_o[200]}
ilo_budget output -max 2215 {bank_row_o[201]}
ilo_budget output -max 2220 {bank_row_o[202]}
ilo_budget output -max 2225 {bank_row_o[203]}
ilo_budget output -max 2225 {bank_row_o[204]}
ilo_budget output -max 2220 {bank_row_o[205]}
ilo_budget output -max 2220 {bank_row_o[206]}
ilo_budget output -max 2220 {bank_row_o[207]}
ilo_budget output -max 2220 {bank_row_o[208]}
ilo_budget output -max 2225 {bank_row_o[209]}
ilo_budget output -max 2220 {bank_row_o[210]}
ilo_budget output -max 2225 {bank_row_o[211]}
ilo_budget output -max 2220 {bank_row_o[212]}
ilo_budget output -max 2220 {bank_row_o[213]}
ilo_budget output -max 2220 {bank_row_o[214]}
ilo_budget output -max 2220 {bank_row_o[215]}
ilo_budget output -max 2220 {bank_row_o[216]}
ilo_budget output -max 2220 {bank_row_o[217]}
ilo_budget output -max 2225 {bank_row_o[218]}
ilo_budget output -max 2225 {bank_row_o[219]}
ilo_budget output -max 2225 {bank_row_o[220]}
ilo_budget output -max 2225 {bank_row_o[221]}
ilo_budget output -max 2220 {bank_row_o[222]}
ilo_budget output -max 2225 {bank_row_o[223]}
ilo_budget output -max 2225 {bank_row_o[224]}
ilo_budget output -max 2220 {bank_row_o[225]}
ilo_budget output -max 2215 {bank_row_o[226]}
ilo_budget output -max 2220 {bank_row_o[227]}
ilo_budget output -max 2220 {bank_row_o[228]}
ilo_budget output -max 2220 {bank_row_o[229]}
ilo_budget output -max 2220 {bank_row_o[230]}
ilo_budget output -max 2220 {bank_row_o[231]}
ilo_budget output -max 2220 {bank_row_o[232]}
ilo_budget output -max 2225 {bank_row_o[233]}
ilo_budget output -max 2225 {bank_row_o[234]}
ilo_budget output -max 2215 {bank_row_o[235]}
ilo_budget output -max 2225 {bank_row_o[236]}
ilo_budget output -max 2215 {bank_row_o[237]}
ilo_budget output -max 2220 {bank_row_o[238]}
ilo_budget output -max 2225 {bank_row_o[239]}
ilo_budget output -max 1295 {col_legal_o[0]}
ilo_budget output -max 1240 {col_legal_o[1]}
ilo_budget output -max 1250 {col_legal_o[2]}
ilo_budget output -max 1280 {col_legal_o[3]}
ilo_budget output -max 1280 {col_legal_o[4]}
ilo_budget output -max 1290 {col_legal_o[5]}
ilo_budget output -max 1315 {col_legal_o[6]}
ilo_budget output -max 1325 {col_legal_o[7]}
ilo_budget output -max 1250 {col_legal_o[8]}
ilo_budget output -max 1295 {col_legal_o[9]}
ilo_budget output -max 1275 {col_legal_o[10]}
ilo_budget output -max 1245 {col_legal_o[11]}
ilo_budget output -max 1235 {col_legal_o[12]}
ilo_budget output -max 1325 {col_legal_o[13]}
ilo_budget output -max 1315 {col_legal_o[14]}
ilo_budget output -max 1280 {col_legal_o[15]}
ilo_budget output -max 885 {col_ok_o[0]}
ilo_budget output -max 855 {col_ok_o[1]}
ilo_budget output -max 875 {col_ok_o[2]}
ilo_budget output -max 880 {col_ok_o[3]}
ilo_budget output -max 760 {col_ok_o[4]}
ilo_budget output -max 755 {col_ok_o[5]}
ilo_budget output -max 780 {col_ok_o[6]}
ilo_budget output -max 780 {col_ok_o[7]}
ilo_budget output -max 720 {col_ok_o[8]}
ilo_budget output -max 770 {col_ok_o[9]}
ilo_budget output -max 760 {col_ok_o[10]}
ilo_budget output -max 780 {col_ok_o[11]}
ilo_budget output -max 785 {col_ok_o[12]}
ilo_budget output -max 910 {col_ok_o[13]}
ilo_budget output -max 805 {col_ok_o[14]}
ilo_budget output -max 850 {col_ok_o[15]}
ilo_budget output -max 1465 {idle_expired_o[0]}
ilo_budget output -max 1700 {idle_expired_o[1]}
ilo_budget output -max 1575 {idle_expired_o[2]}
ilo_budget output -max 1600 {idle_expired_o[3]}
ilo_budget output -max 1580 {idle_expired_o[4]}
ilo_budget output -max 1650 {idle_expired_o[5]}
ilo_budget output -max 1570 {idle_expired_o[6]}
ilo_budget output -max 1610 {idle_expired_o[7]}
ilo_budget output -max 1490 {idle_expired_o[8]}
ilo_budget output -max 1515 {idle_expired_o[9]}
ilo_budget output -max 1490 {idle_expired_o[10]}
ilo_budget output -max 1590 {idle_expired_o[11]}
ilo_budget output -max 1505 {idle_expired_o[12]}
ilo_budget output -max 1525 {idle_expired_o[13]}
ilo_budget output -max 1510 {idle_expired_o[14]}
ilo_budget output -max 1480 {idle_expired_o[15]}
ilo_budget output -max 1310 {pre_legal_o[0]}
ilo_budget output -max 1310 {pre_legal_o[1]}
ilo_budget output -max 1315 {pre_legal_o[2]}
ilo_budget output -max 1285 {pre_legal_o[3]}
ilo_budget output -max 1340 {pre_legal_o[4]}
ilo_budget output -max 1320 {pre_legal_o[5]}
ilo_budget output -max 1350 {pre_legal_o[6]}
ilo_budget output -max 1370 {pre_legal_o[7]}
ilo_budget output -max 1275 {pre_legal_o[8]}
ilo_budget output -max 1320 {pre_legal_o[9]}
ilo_budget output -max 1325 {pre_legal_o[10]}
ilo_budget output -max 1315 {pre_legal_o[11]}
ilo_budget output -max 1310 {pre_legal_o[12]}
ilo_budget output -max 1365 {pre_legal_o[13]}
ilo_budget output -max 1350 {pre_legal_o[14]}
ilo_budget output -max 1335 {pre_legal_o[15]}
ilo_budget output -max 1210 {pre_ok_o[0]}
ilo_budget output -max 1180 {pre_ok_o[1]}
ilo_budget output -max 1160 {pre_ok_o[2]}
ilo_budget output -max 1150 {pre_ok_o[3]}
ilo_budget output -max 1185 {pre_ok_o[4]}
ilo_budget output -max 1215 {pre_ok_o[5]}
ilo_budget output -max 1185 {pre_ok_o[6]}
ilo_budget output -max 1215 {pre_ok_o[7]}
ilo_budget output -max 1170 {pre_ok_o[8]}
ilo_budget output -max 1155 {pre_ok_o[9]}
ilo_budget output -max 1195 {pre_ok_o[10]}
ilo_budget output -max 1190 {pre_ok_o[11]}
ilo_budget output -max 1235 {pre_ok_o[12]}
ilo_budget output -max 1145 {pre_ok_o[13]}
ilo_budget output -max 1205 {pre_ok_o[14]}
ilo_budget output -max 1300 {pre_ok_o[15]}
ilo_budget output -max 1175 {prea_legal_o}
ilo_budget output -max 1180 {settled_o}
