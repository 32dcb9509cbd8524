# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -min port budgets of ilo_wr_data from the whole small build, 0 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {col_issue_i[7]}
ilo_untimed input {col_issue_i[8]}
ilo_untimed input {col_issue_i[9]}
ilo_untimed input {col_issue_i[10]}
ilo_untimed input {col_issue_i[11]}
ilo_untimed input {col_issue_i[12]}
ilo_untimed input {col_issue_i[13]}
ilo_untimed input {col_issue_i[14]}
ilo_untimed input {col_issue_i[15]}
ilo_untimed input {col_issue_i[16]}
ilo_untimed input {col_issue_i[17]}
ilo_untimed input {col_issue_i[18]}
ilo_untimed input {col_issue_i[19]}
ilo_untimed input {col_issue_i[20]}
ilo_untimed input {col_issue_i[21]}
ilo_untimed input {col_issue_i[22]}
ilo_untimed input {col_issue_i[23]}
ilo_untimed input {col_issue_i[24]}
ilo_untimed input {col_issue_i[25]}
ilo_untimed input {col_issue_i[26]}
ilo_untimed input {col_issue_i[27]}
ilo_untimed input {col_issue_i[28]}
ilo_untimed input {col_issue_i[29]}
ilo_untimed input {timing_i[0]}
ilo_untimed input {timing_i[1]}
ilo_untimed input {timing_i[2]}
ilo_untimed input {timing_i[8]}
ilo_untimed input {timing_i[9]}
ilo_untimed input {timing_i[10]}
ilo_untimed input {timing_i[11]}
ilo_untimed input {timing_i[12]}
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
ilo_untimed input {timing_i[177]}
ilo_untimed input {timing_i[178]}
ilo_untimed input {timing_i[179]}
ilo_untimed input {timing_i[180]}
ilo_untimed input {timing_i[181]}
ilo_untimed input {timing_i[182]}
ilo_untimed input {timing_i[183]}
ilo_untimed input {timing_i[184]}
ilo_budget input -min 0 {col_issue_i[0]}
ilo_budget input -min 0 {col_issue_i[1]}
ilo_budget input -min 0 {col_issue_i[2]}
ilo_budget input -min 0 {col_issue_i[3]}
ilo_budget input -min 0 {col_issue_i[4]}
ilo_budget input -min 0 {col_issue_i[5]}
ilo_budget input -min 0 {col_issue_i[6]}
ilo_budget input -min 30 {col_issue_i[30]}
ilo_budget input -min 30 {col_issue_i[31]}
ilo_budget input -min 15 {dead_pin_i[0]}
ilo_budget input -min 15 {dead_pin_i[1]}
ilo_budget input -min 15 {dead_pin_i[2]}
ilo_budget input -min 15 {dead_pin_i[3]}
ilo_budget input -min 15 {dead_pin_i[4]}
ilo_budget input -min 15 {dead_pin_i[5]}
ilo_budget input -min 15 {dead_pin_i[6]}
ilo_budget input -min 15 {dead_pin_i[7]}
ilo_budget input -min 30 {fill_data_i[0]}
ilo_budget input -min 30 {fill_data_i[1]}
ilo_budget input -min 30 {fill_data_i[2]}
ilo_budget input -min 30 {fill_data_i[3]}
ilo_budget input -min 30 {fill_data_i[4]}
ilo_budget input -min 30 {fill_data_i[5]}
ilo_budget input -min 30 {fill_data_i[6]}
ilo_budget input -min 30 {fill_data_i[7]}
ilo_budget input -min 30 {fill_data_i[8]}
ilo_budget input -min 30 {fill_data_i[9]}
ilo_budget input -min 30 {fill_data_i[10]}
ilo_budget input -min 30 {fill_data_i[11]}
ilo_budget input -min 30 {fill_data_i[12]}
ilo_budget input -min 30 {fill_data_i[13]}
ilo_budget input -min 30 {fill_data_i[14]}
ilo_budget input -min 30 {fill_data_i[15]}
ilo_budget input -min 30 {fill_data_i[16]}
ilo_budget input -min 30 {fill_data_i[17]}
ilo_budget input -min 30 {fill_data_i[18]}
ilo_budget input -min 30 {fill_data_i[19]}
ilo_budget input -min 30 {fill_data_i[20]}
ilo_budget input -min 30 {fill_data_i[21]}
ilo_budget input -min 30 {fill_data_i[22]}
ilo_budget input -min 30 {fill_data_i[23]}
ilo_budget input -min 30 {fill_data_i[24]}
ilo_budget input -min 30 {fill_data_i[25]}
ilo_budget input -min 30 {fill_data_i[26]}
ilo_budget input -min 30 {fill_data_i[27]}
ilo_budget input -min 30 {fill_data_i[28]}
ilo_budget input -min 30 {fill_data_i[29]}
ilo_budget input -min 30 {fill_data_i[30]}
ilo_budget input -min 30 {fill_data_i[31]}
ilo_budget input -min 30 {fill_data_i[32]}
ilo_budget input -min 30 {fill_data_i[33]}
ilo_budget input -min 30 {fill_data_i[34]}
ilo_budget input -min 30 {fill_data_i[35]}
ilo_budget input -min 30 {fill_data_i[36]}
ilo_budget input -min 30 {fill_data_i[37]}
ilo_budget input -min 30 {fill_data_i[38]}
ilo_budget input -min 30 {fill_data_i[39]}
ilo_budget input -min 30 {fill_data_i[40]}
ilo_budget input -min 30 {fill_data_i[41]}
ilo_budget input -min 30 {fill_data_i[42]}
ilo_budget input -min 30 {fill_data_i[43]}
ilo_budget input -min 30 {fill_data_i[44]}
ilo_budget input -min 30 {fill_data_i[45]}
ilo_budget input -min 30 {fill_data_i[46]}
ilo_budget input -min 30 {fill_data_i[47]}
ilo_budget input -min 30 {fill_data_i[48]}
ilo_budget input -min 30 {fill_data_i[49]}
ilo_budget input -min 30 {fill_data_i[50]}
ilo_budget input -min 30 {fill_data_i[51]}
ilo_budget input -min 30 {fill_data_i[52]}
ilo_budget input -min 30 {fill_data_i[53]}
ilo_budget input -min 30 {fill_data_i[54]}
ilo_budget input -min 30 {fill_data_i[55]}
ilo_budget input -min 30 {fill_data_i[56]}
ilo_budget input -min 30 {fill_data_i[57]}
ilo_budget input -min 30 {fill_data_i[58]}
ilo_budget input -min 30 {fill_data_i[59]}
ilo_budget input -min 30 {fill_data_i[60]}
ilo_budget input -min 30 {fill_data_i[61]}
ilo_budget input -min 30 {fill_data_i[62]}
ilo_budget input -min 30 {fill_data_i[63]}
ilo_budget input -min 30 {fill_data_i[64]}
ilo_budget input -min 30 {fill_data_i[65]}
ilo_budget input -min 30 {fill_data_i[66]}
ilo_budget input -min 30 {fill_data_i[67]}
ilo_budget input -min 30 {fill_data_i[68]}
ilo_budget input -min 30 {fill_data_i[69]}
ilo_budget input -min 30 {fill_data_i[70]}
ilo_budget input -min 30 {fill_data_i[71]}
ilo_budget input -min 30 {fill_data_i[72]}
ilo_budget input -min 30 {fill_data_i[73]}
ilo_budget input -min 30 {fill_data_i[74]}
ilo_budget input -min 30 {fill_data_i[75]}
ilo_budget input -min 30 {fill_data_i[76]}
ilo_budget input -min 30 {fill_data_i[77]}
ilo_budget input -min 30 {fill_data_i[78]}
ilo_budget input -min 30 {fill_data_i[79]}
ilo_budget input -min 30 {fill_data_i[80]}
ilo_budget input -min 30 {fill_data_i[81]}
ilo_budget input -min 30 {fill_data_i[82]}
ilo_budget input -min 30 {fill_data_i[83]}
ilo_budget input -min 30 {fill_data_i[84]}
ilo_budget input -min 30 {fill_data_i[85]}
ilo_budget input -min 30 {fill_data_i[86]}
ilo_budget input -min 30 {fill_data_i[87]}
ilo_budget input -min 30 {fill_data_i[88]}
ilo_budget input -min 30 {fill_data_i[89]}
ilo_budget input -min 30 {fill_data_i[90]}
ilo_budget input -min 30 {fill_data_i[91]}
ilo_budget input -min 30 {fill_data_i[92]}
ilo_budget input -min 30 {fill_data_i[93]}
ilo_budget input -min 30 {fill_data_i[94]}
ilo_budget input -min 30 {fill_data_i[95]}
ilo_budget input -min 30 {fill_data_i[96]}
ilo_budget input -min 30 {fill_data_i[97]}
ilo_budget input -min 30 {fill_data_i[98]}
ilo_budget input -min 30 {fill_data_i[99]}
ilo_budget input -min 30 {fill_data_i[100]}
ilo_budget input -min 30 {fill_data_i[101]}
ilo_budget input -min 30 {fill_data_i[102]}
ilo_budget input -min 30 {fill_data_i[103]}
ilo_budget input -min 30 {fill_data_i[104]}
ilo_budget input -min 30 {fill_data_i[105]}
ilo_budget input -min 30 {fill_data_i[106]}
ilo_budget input -min 30 {fill_data_i[107]}
ilo_budget input -min 30 {fill_data_i[108]}
ilo_budget input -min 30 {fill_data_i[109]}
ilo_budget input -min 30 {fill_data_i[110]}
ilo_budget input -min 30 {fill_data_i[111]}
ilo_budget input -min 30 {fill_data_i[112]}
ilo_budget input -min 30 {fill_data_i[113]}
ilo_budget input -min 30 {fill_data_i[114]}
ilo_budget input -min 30 {fill_data_i[115]}
ilo_budget input -min 30 {fill_data_i[116]}
ilo_budget input -min 30 {fill_data_i[117]}
ilo_budget input -min 30 {fill_data_i[118]}
ilo_budget input -min 30 {fill_data_i[119]}
ilo_budget input -min 30 {fill_data_i[120]}
ilo_budget input -min 30 {fill_data_i[121]}
ilo_budget input -min 30 {fill_data_i[122]}
ilo_budget input -min 30 {fill_data_i[123]}
ilo_budget input -min 30 {fill_data_i[124]}
ilo_budget input -min 30 {fill_data_i[125]}
ilo_budget input -min 30 {fill_data_i[126]}
ilo_budget input -min 30 {fill_data_i[127]}
ilo_budget input -min 30 {fill_data_i[128]}
ilo_budget input -min 30 {fill_data_i[129]}
ilo_budget input -min 30 {fill_data_i[130]}
ilo_budget input -min 30 {fill_data_i[131]}
ilo_budget input -min 30 {fill_data_i[132]}
ilo_budget input -min 30 {fill_data_i[133]}
ilo_budget input -min 30 {fill_data_i[134]}
ilo_budget input -min 30 {fill_data_i[135]}
ilo_budget input -min 30 {fill_data_i[136]}
ilo_budget input -min 30 {fill_data_i[137]}
ilo_budget input -min 30 {fill_data_i[138]}
ilo_budget input -min 30 {fill_data_i[139]}
ilo_budget input -min 30 {fill_data_i[140]}
ilo_budget input -min 30 {fill_data_i[141]}
ilo_budget input -min 30 {fill_data_i[142]}
ilo_budget input -min 30 {fill_data_i[143]}
ilo_budget input -min 30 {fill_data_i[144]}
ilo_budget input -min 30 {fill_data_i[145]}
ilo_budget input -min 30 {fill_data_i[146]}
ilo_budget input -min 30 {fill_data_i[147]}
ilo_budget input -min 30 {fill_data_i[148]}
ilo_budget input -min 30 {fill_data_i[149]}
ilo_budget input -min 30 {fill_data_i[150]}
ilo_budget input -min 30 {fill_data_i[151]}
ilo_budget input -min 30 {fill_data_i[152]}
ilo_budget input -min 30 {fill_data_i[153]}
ilo_budget input -min 30 {fill_data_i[154]}
ilo_budget input -min 30 {fill_data_i[155]}
ilo_budget input -min 30 {fill_data_i[156]}
ilo_budget input -min 30 {fill_data_i[157]}
ilo_budget input -min 30 {fill_data_i[158]}
ilo_budget input -min 30 {fill_data_i[159]}
ilo_budget input -min 30 {fill_data_i[160]}
ilo_budget input -min 30 {fill_data_i[161]}
ilo_budget input -min 30 {fill_data_i[162]}
ilo_budget input -min 30 {fill_data_i[163]}
ilo_budget input -min 30 {fill_data_i[164]}
ilo_budget input -min 30 {fill_data_i[165]}
ilo_budget input -min 30 {fill_data_i[166]}
ilo_budget input -min 30 {fill_data_i[167]}
ilo_budget input -min 30 {fill_data_i[168]}
ilo_budget input -min 30 {fill_data_i[169]}
ilo_budget input -min 30 {fill_data_i[170]}
ilo_budget input -min 30 {fill_data_i[171]}
ilo_budget input -min 30 {fill_data_i[172]}
ilo_budget input -min 30 {fill_data_i[173]}
ilo_budget input -min 30 {fill_data_i[174]}
ilo_budget input -min 30 {fill_data_i[175]}
ilo_budget input -min 30 {fill_data_i[176]}
ilo_budget input -min 30 {fill_data_i[177]}
ilo_budget input -min 30 {fill_data_i[178]}
ilo_budget input -min 30 {fill_data_i[179]}
ilo_budget input -min 30 {fill_data_i[180]}
ilo_budget input -min 30 {fill_data_i[181]}
ilo_budget input -min 30 {fill_data_i[182]}
ilo_budget input -min 30 {fill_data_i[183]}
ilo_budget input -min 30 {fill_data_i[184]}
ilo_budget input -min 30 {fill_data_i[185]}
ilo_budget input -min 30 {fill_data_i[186]}
ilo_budget input -min 30 {fill_data_i[187]}
ilo_budget input -min 30 {fill_data_i[188]}
ilo_budget input -min 30 {fill_data_i[189]}
ilo_budget input -min 30 {fill_data_i[190]}
ilo_budget input -min 30 {fill_data_i[191]}
ilo_budget input -min 30 {fill_data_i[192]}
ilo_budget input -min 30 {fill_data_i[193]}
ilo_budget input -min 30 {fill_data_i[194]}
ilo_budget input -min 30 {fill_data_i[195]}
ilo_budget input -min 30 {fill_data_i[196]}
ilo_budget input -min 30 {fill_data_i[197]}
ilo_budget input -min 30 {fill_data_i[198]}
ilo_budget input -min 30 {fill_data_i[199]}
ilo_budget input -min 30 {fill_data_i[200]}
ilo_budget input -min 30 {fill_data_i[201]}
ilo_budget input -min 30 {fill_data_i[202]}
ilo_budget input -min 30 {fill_data_i[203]}
ilo_budget input -min 30 {fill_data_i[204]}
ilo_budget input -min 30 {fill_data_i[205]}
ilo_budget input -min 30 {fill_data_i[206]}
ilo_budget input -min 30 {fill_data_i[207]}
ilo_budget input -min 30 {fill_data_i[208]}
ilo_budget input -min 30 {fill_data_i[209]}
ilo_budget input -min 30 {fill_data_i[210]}
ilo_budget input -min 30 {fill_data_i[211]}
ilo_budget input -min 30 {fill_data_i[212]}
ilo_budget input -min 30 {fill_data_i[213]}
ilo_budget input -min 30 {fill_data_i[214]}
ilo_budget input -min 30 {fill_data_i[215]}
ilo_budget input -min 30 {fill_data_i[216]}
ilo_budget input -min 30 {fill_data_i[217]}
ilo_budget input -min 30 {fill_data_i[218]}
ilo_budget input -min 30 {fill_data_i[219]}
ilo_budget input -min 30 {fill_data_i[220]}
ilo_budget input -min 30 {fill_data_i[221]}
ilo_budget input -min 30 {fill_data_i[222]}
ilo_budget input -min 30 {fill_data_i[223]}
ilo_budget input -min 30 {fill_data_i[224]}
ilo_budget input -min 30 {fill_data_i[225]}
ilo_budget input -min 30 {fill_data_i[226]}
ilo_budget input -min 30 {fill_data_i[227]}
ilo_budget input -min 30 {fill_data_i[228]}
ilo_budget input -min 30 {fill_data_i[229]}
ilo_budget input -min 30 {fill_data_i[230]}
ilo_budget input -min 30 {fill_data_i[231]}
ilo_budget input -min 30 {fill_data_i[232]}
ilo_budget input -min 30 {fill_data_i[233]}
ilo_budget input -min 30 {fill_data_i[234]}
ilo_budget input -min 30 {fill_data_i[235]}
ilo_budget input -min 30 {fill_data_i[236]}
ilo_budget input -min 30 {fill_data_i[237]}
ilo_budget input -min 30 {fill_data_i[238]}
ilo_budget input -min 30 {fill_data_i[239]}
ilo_budget input -min 30 {fill_data_i[240]}
ilo_budget input -min 30 {fill_data_i[241]}
ilo_budget input -min 30 {fill_data_i[242]}
ilo_budget input -min 30 {fill_data_i[243]}
ilo_budget input -min 30 {fill_data_i[244]}
ilo_budget input -min 30 {fill_data_i[245]}
ilo_budget input -min 30 {fill_data_i[246]}
ilo_budget input -min 30 {fill_data_i[247]}
ilo_budget input -min 30 {fill_data_i[248]}
ilo_budget input -min 30 {fill_data_i[249]}
ilo_budget input -min 30 {fill_data_i[250]}
ilo_budget input -min 30 {fill_data_i[251]}
ilo_budget input -min 30 {fill_data_i[252]}
ilo_budget input -min 30 {fill_data_i[253]}
ilo_budget input -min 30 {fill_data_i[254]}
ilo_budget input -min 30 {fill_data_i[255]}
ilo_budget input -min 30 {fill_data_i[256]}
ilo_budget input -min 30 {fill_data_i[257]}
ilo_budget input -min 30 {fill_data_i[258]}
ilo_budget input -min 30 {fill_data_i[259]}
ilo_budget input -min 30 {fill_data_i[260]}
ilo_budget input -min 30 {fill_data_i[261]}
ilo_budget input -min 30 {fill_data_i[262]}
ilo_budget input -min 30 {fill_data_i[263]}
ilo_budget input -min 30 {fill_data_i[264]}
ilo_budget input -min 30 {fill_data_i[265]}
ilo_budget input -min 30 {fill_data_i[266]}
ilo_budget input -min 30 {fill_data_i[267]}
ilo_budget input -min 30 {fill_data_i[268]}
ilo_budget input -min 30 {fill_data_i[269]}
ilo_budget input -min 30 {fill_data_i[270]}
ilo_budget input -min 30 {fill_data_i[271]}
ilo_budget input -min 30 {fill_data_i[272]}
ilo_budget input -min 30 {fill_data_i[273]}
ilo_budget input -min 30 {fill_data_i[274]}
ilo_budget input -min 30 {fill_data_i[275]}
ilo_budget input -min 30 {fill_data_i[276]}
ilo_budget input -min 30 {fill_data_i[277]}
ilo_budget input -min 30 {fill_data_i[278]}
ilo_budget input -min 30 {fill_data_i[279]}
ilo_budget input -min 30 {fill_data_i[280]}
ilo_budget input -min 30 {fill_data_i[281]}
ilo_budget input -min 30 {fill_data_i[282]}
ilo_budget input -min 30 {fill_data_i[283]}
ilo_budget input -min 30 {fill_data_i[284]}
ilo_budget input -min 30 {fill_data_i[285]}
ilo_budget input -min 30 {fill_data_i[286]}
ilo_budget input -min 30 {fill_data_i[287]}
ilo_budget input -min 30 {fill_data_i[288]}
ilo_budget input -min 30 {fill_data_i[289]}
ilo_budget input -min 30 {fill_data_i[290]}
ilo_budget input -min 30 {fill_data_i[291]}
ilo_budget input -min 30 {fill_data_i[292]}
ilo_budget input -min 30 {fill_data_i[293]}
ilo_budget input -min 30 {fill_data_i[294]}
ilo_budget input -min 30 {fill_data_i[295]}
ilo_budget input -min 30 {fill_data_i[296]}
ilo_budget input -min 30 {fill_data_i[297]}
ilo_budget input -min 30 {fill_data_i[298]}
ilo_budget input -min 30 {fill_data_i[299]}
ilo_budget input -min 30 {fill_data_i[300]}
ilo_budget input -min 30 {fill_data_i[301]}
ilo_budget input -min 30 {fill_data_i[302]}
ilo_budget input -min 30 {fill_data_i[303]}
ilo_budget input -min 30 {fill_data_i[304]}
ilo_budget input -min 30 {fill_data_i[305]}
ilo_budget input -min 30 {fill_data_i[306]}
ilo_budget input -min 30 {fill_data_i[307]}
ilo_budget input -min 30 {fill_data_i[308]}
ilo_budget input -min 30 {fill_data_i[309]}
ilo_budget input -min 30 {fill_data_i[310]}
ilo_budget input -min 30 {fill_data_i[311]}
ilo_budget input -min 30 {fill_data_i[312]}
ilo_budget input -min 30 {fill_data_i[313]}
ilo_budget input -min 30 {fill_data_i[314]}
ilo_budget input -min 30 {fill_data_i[315]}
ilo_budget input -min 30 {fill_data_i[316]}
ilo_budget input -min 30 {fill_data_i[317]}
ilo_budget input -min 30 {fill_data_i[318]}
ilo_budget input -min 30 {fill_data_i[319]}
ilo_budget input -min 30 {fill_data_i[320]}
ilo_budget input -min 30 {fill_data_i[321]}
ilo_budget input -min 30 {fill_data_i[322]}
ilo_budget input -min 30 {fill_data_i[323]}
ilo_budget input -min 30 {fill_data_i[324]}
ilo_budget input -min 30 {fill_data_i[325]}
ilo_budget input -min 30 {fill_data_i[326]}
ilo_budget input -min 30 {fill_data_i[327]}
ilo_budget input -min 30 {fill_data_i[328]}
ilo_budget input -min 30 {fill_data_i[329]}
ilo_budget input -min 30 {fill_data_i[330]}
ilo_budget input -min 30 {fill_data_i[331]}
ilo_budget input -min 30 {fill_data_i[332]}
ilo_budget input -min 30 {fill_data_i[333]}
ilo_budget input -min 30 {fill_data_i[334]}
ilo_budget input -min 30 {fill_data_i[335]}
ilo_budget input -min 30 {fill_data_i[336]}
ilo_budget input -min 30 {fill_data_i[337]}
ilo_budget input -min 30 {fill_data_i[338]}
ilo_budget input -min 30 {fill_data_i[339]}
ilo_budget input -min 30 {fill_data_i[340]}
ilo_budget input -min 30 {fill_data_i[341]}
ilo_budget input -min 30 {fill_data_i[342]}
ilo_budget input -min 30 {fill_data_i[343]}
ilo_budget input -min 30 {fill_data_i[344]}
ilo_budget input -min 30 {fill_data_i[345]}
ilo_budget input -min 30 {fill_data_i[346]}
ilo_budget input -min 30 {fill_data_i[347]}
ilo_budget input -min 30 {fill_data_i[348]}
ilo_budget input -min 30 {fill_data_i[349]}
ilo_budget input -min 30 {fill_data_i[350]}
ilo_budget input -min 30 {fill_data_i[351]}
ilo_budget input -min 30 {fill_data_i[352]}
ilo_budget input -min 30 {fill_data_i[353]}
ilo_budget input -min 30 {fill_data_i[354]}
ilo_budget input -min 30 {fill_data_i[355]}
ilo_budget input -min 30 {fill_data_i[356]}
ilo_budget input -min 30 {fill_data_i[357]}
ilo_budget input -min 30 {fill_data_i[358]}
ilo_budget input -min 30 {fill_data_i[359]}
ilo_budget input -min 30 {fill_data_i[360]}
ilo_budget input -min 30 {fill_data_i[361]}
ilo_budget input -min 30 {fill_data_i[362]}
ilo_budget input -min 30 {fill_data_i[363]}
ilo_budget input -min 30 {fill_data_i[364]}
ilo_budget input -min 30 {fill_data_i[365]}
ilo_budget input -min 30 {fill_data_i[366]}
ilo_budget input -min 30 {fill_data_i[367]}
ilo_budget input -min 30 {fill_data_i[368]}
ilo_budget input -min 30 {fill_data_i[369]}
ilo_budget input -min 30 {fill_data_i[370]}
ilo_budget input -min 30 {fill_data_i[371]}
ilo_budget input -min 30 {fill_data_i[372]}
ilo_budget input -min 30 {fill_data_i[373]}
ilo_budget input -min 30 {fill_data_i[374]}
ilo_budget input -min 30 {fill_data_i[375]}
ilo_budget input -min 30 {fill_data_i[376]}
ilo_budget input -min 30 {fill_data_i[377]}
ilo_budget input -min 30 {fill_data_i[378]}
ilo_budget input -min 30 {fill_data_i[379]}
ilo_budget input -min 30 {fill_data_i[380]}
ilo_budget input -min 30 {fill_data_i[381]}
ilo_budget input -min 30 {fill_data_i[382]}
ilo_budget input -min 30 {fill_data_i[383]}
ilo_budget input -min 30 {fill_data_i[384]}
ilo_budget input -min 30 {fill_data_i[385]}
ilo_budget input -min 30 {fill_data_i[386]}
ilo_budget input -min 30 {fill_data_i[387]}
ilo_budget input -min 30 {fill_data_i[388]}
ilo_budget input -min 30 {fill_data_i[389]}
ilo_budget input -min 30 {fill_data_i[390]}
ilo_budget input -min 30 {fill_data_i[391]}
ilo_budget input -min 30 {fill_data_i[392]}
ilo_budget input -min 30 {fill_data_i[393]}
ilo_budget input -min 30 {fill_data_i[394]}
ilo_budget input -min 30 {fill_data_i[395]}
ilo_budget input -min 30 {fill_data_i[396]}
ilo_budget input -min 30 {fill_data_i[397]}
ilo_budget input -min 30 {fill_data_i[398]}
ilo_budget input -min 30 {fill_data_i[399]}
ilo_budget input -min 30 {fill_data_i[400]}
ilo_budget input -min 30 {fill_data_i[401]}
ilo_budget input -min 30 {fill_data_i[402]}
ilo_budget input -min 30 {fill_data_i[403]}
ilo_budget input -min 30 {fill_data_i[404]}
ilo_budget input -min 30 {fill_data_i[405]}
ilo_budget input -min 30 {fill_data_i[406]}
ilo_budget input -min 30 {fill_data_i[407]}
ilo_budget input -min 30 {fill_data_i[408]}
ilo_budget input -min 30 {fill_data_i[409]}
ilo_budget input -min 30 {fill_data_i[410]}
ilo_budget input -min 30 {fill_data_i[411]}
ilo_budget input -min 30 {fill_data_i[412]}
ilo_budget input -min 30 {fill_data_i[413]}
ilo_budget input -min 30 {fill_data_i[414]}
ilo_budget input -min 30 {fill_data_i[415]}
ilo_budget input -min 30 {fill_data_i[416]}
ilo_budget input -min 30 {fill_data_i[417]}
ilo_budget input -min 30 {fill_data_i[418]}
ilo_budget input -min 30 {fill_data_i[419]}
ilo_budget input -min 30 {fill_data_i[420]}
ilo_budget input -min 30 {fill_data_i[421]}
ilo_budget input -min 30 {fill_data_i[422]}
ilo_budget input -min 30 {fill_data_i[423]}
ilo_budget input -min 30 {fill_data_i[424]}
ilo_budget input -min 30 {fill_data_i[425]}
ilo_budget input -min 30 {fill_data_i[426]}
ilo_budget input -min 30 {fill_data_i[427]}
ilo_budget input -min 30 {fill_data_i[428]}
ilo_budget input -min 30 {fill_data_i[429]}
ilo_budget input -min 30 {fill_data_i[430]}
ilo_budget input -min 30 {fill_data_i[431]}
ilo_budget input -min 30 {fill_data_i[432]}
ilo_budget input -min 30 {fill_data_i[433]}
ilo_budget input -min 30 {fill_data_i[434]}
ilo_budget input -min 30 {fill_data_i[435]}
ilo_budget input -min 30 {fill_data_i[436]}
ilo_budget input -min 30 {fill_data_i[437]}
ilo_budget input -min 30 {fill_data_i[438]}
ilo_budget input -min 30 {fill_data_i[439]}
ilo_budget input -min 30 {fill_data_i[440]}
ilo_budget input -min 30 {fill_data_i[441]}
ilo_budget input -min 30 {fill_data_i[442]}
ilo_budget input -min 30 {fill_data_i[443]}
ilo_budget input -min 30 {fill_data_i[444]}
ilo_budget input -min 30 {fill_data_i[445]}
ilo_budget input -min 30 {fill_data_i[446]}
ilo_budget input -min 30 {fill_data_i[447]}
ilo_budget input -min 30 {fill_data_i[448]}
ilo_budget input -min 30 {fill_data_i[449]}
ilo_budget input -min 30 {fill_data_i[450]}
ilo_budget input -min 30 {fill_data_i[451]}
ilo_budget input -min 30 {fill_data_i[452]}
ilo_budget input -min 30 {fill_data_i[453]}
ilo_budget input -min 30 {fill_data_i[454]}
ilo_budget input -min 30 {fill_data_i[455]}
ilo_budget input -min 30 {fill_data_i[456]}
ilo_budget input -min 30 {fill_data_i[457]}
ilo_budget input -min 30 {fill_data_i[458]}
ilo_budget input -min 30 {fill_data_i[459]}
ilo_budget input -min 30 {fill_data_i[460]}
ilo_budget input -min 30 {fill_data_i[461]}
ilo_budget input -min 30 {fill_data_i[462]}
ilo_budget input -min 30 {fill_data_i[463]}
ilo_budget input -min 30 {fill_data_i[464]}
ilo_budget input -min 30 {fill_data_i[465]}
ilo_budget input -min 30 {fill_data_i[466]}
ilo_budget input -min 30 {fill_data_i[467]}
ilo_budget input -min 30 {fill_data_i[468]}
ilo_budget input -min 30 {fill_data_i[469]}
ilo_budget input -min 30 {fill_data_i[470]}
ilo_budget input -min 30 {fill_data_i[471]}
ilo_budget input -min 30 {fill_data_i[472]}
ilo_budget input -min 30 {fill_data_i[473]}
ilo_budget input -min 30 {fill_data_i[474]}
ilo_budget input -min 30 {fill_data_i[475]}
ilo_budget input -min 30 {fill_data_i[476]}
ilo_budget input -min 30 {fill_data_i[477]}
ilo_budget input -min 30 {fill_data_i[478]}
ilo_budget input -min 30 {fill_data_i[479]}
ilo_budget input -min 30 {fill_data_i[480]}
ilo_budget input -min 30 {fill_data_i[481]}
ilo_budget input -min 30 {fill_data_i[482]}
ilo_budget input -min 30 {fill_data_i[483]}
ilo_budget input -min 30 {fill_data_i[484]}
ilo_budget input -min 30 {fill_data_i[485]}
ilo_budget input -min 30 {fill_data_i[486]}
ilo_budget input -min 30 {fill_data_i[487]}
ilo_budget input -min 30 {fill_data_i[488]}
ilo_budget input -min 30 {fill_data_i[489]}
ilo_budget input -min 30 {fill_data_i[490]}
ilo_budget input -min 30 {fill_data_i[491]}
ilo_budget input -min 30 {fill_data_i[492]}
ilo_budget input -min 30 {fill_data_i[493]}
ilo_budget input -min 30 {fill_data_i[494]}
ilo_budget input -min 30 {fill_data_i[495]}
ilo_budget input -min 30 {fill_data_i[496]}
ilo_budget input -min 30 {fill_data_i[497]}
ilo_budget input -min 30 {fill_data_i[498]}
ilo_budget input -min 30 {fill_data_i[499]}
ilo_budget input -min 30 {fill_data_i[500]}
ilo_budget input -min 30 {fill_data_i[501]}
ilo_budget input -min 30 {fill_data_i[502]}
ilo_budget input -min 30 {fill_data_i[503]}
ilo_budget input -min 30 {fill_data_i[504]}
ilo_budget input -min 30 {fill_data_i[505]}
ilo_budget input -min 30 {fill_data_i[506]}
ilo_budget input -min 30 {fill_data_i[507]}
ilo_budget input -min 30 {fill_data_i[508]}
ilo_budget input -min 30 {fill_data_i[509]}
ilo_budget input -min 30 {fill_data_i[510]}
ilo_budget input -min 30 {fill_data_i[511]}
ilo_budget input -min -30 {fill_entry_i[0]}
ilo_budget input -min -30 {fill_entry_i[1]}
ilo_budget input -min -30 {fill_entry_i[2]}
ilo_budget input -min -30 {fill_entry_i[3]}
ilo_budget input -min -35 {fill_entry_i[4]}
ilo_budget input -min -35 {fill_entry_i[5]}
ilo_budget input -min 30 {fill_strb_i[0]}
ilo_budget input -min 30 {fill_strb_i[1]}
ilo_budget input -min 30 {fill_strb_i[2]}
ilo_budget input -min 30 {fill_strb_i[3]}
ilo_budget input -min 30 {fill_strb_i[4]}
ilo_budget input -min 30 {fill_strb_i[5]}
ilo_budget input -min 30 {fill_strb_i[6]}
ilo_budget input -min 30 {fill_strb_i[7]}
ilo_budget input -min 30 {fill_strb_i[8]}
ilo_budget input -min 30 {fill_strb_i[9]}
ilo_budget input -min 30 {fill_strb_i[10]}
ilo_budget input -min 30 {fill_strb_i[11]}
ilo_budget input -min 30 {fill_strb_i[12]}
ilo_budget input -min 30 {fill_strb_i[13]}
ilo_budget input -min 30 {fill_strb_i[14]}
ilo_budget input -min 30 {fill_strb_i[15]}
ilo_budget input -min 30 {fill_strb_i[16]}
ilo_budget input -min 30 {fill_strb_i[17]}
ilo_budget input -min 30 {fill_strb_i[18]}
ilo_budget input -min 30 {fill_strb_i[19]}
ilo_budget input -min 30 {fill_strb_i[20]}
ilo_budget input -min 30 {fill_strb_i[21]}
ilo_budget input -min 30 {fill_strb_i[22]}
ilo_budget input -min 30 {fill_strb_i[23]}
ilo_budget input -min 30 {fill_strb_i[24]}
ilo_budget input -min 30 {fill_strb_i[25]}
ilo_budget input -min 30 {fill_strb_i[26]}
ilo_budget input -min 30 {fill_strb_i[27]}
ilo_budget input -min 30 {fill_strb_i[28]}
ilo_budget input -min 30 {fill_strb_i[29]}
ilo_budget input -min 30 {fill_strb_i[30]}
ilo_budget input -min 30 {fill_strb_i[31]}
ilo_budget input -min 30 {fill_strb_i[32]}
ilo_budget input -min 30 {fill_strb_i[33]}
ilo_budget input -min 30 {fill_strb_i[34]}
ilo_budget input -min 30 {fill_strb_i[35]}
ilo_budget input -min 30 {fill_strb_i[36]}
ilo_budget input -min 30 {fill_strb_i[37]}
ilo_budget input -min 30 {fill_strb_i[38]}
ilo_budget input -min 30 {fill_strb_i[39]}
ilo_budget input -min 30 {fill_strb_i[40]}
ilo_budget input -min 30 {fill_strb_i[41]}
ilo_budget input -min 30 {fill_strb_i[42]}
ilo_budget input -min 30 {fill_strb_i[43]}
ilo_budget input -min 30 {fill_strb_i[44]}
ilo_budget input -min 30 {fill_strb_i[45]}
ilo_budget input -min 30 {fill_strb_i[46]}
ilo_budget input -min 30 {fill_strb_i[47]}
ilo_budget input -min 30 {fill_strb_i[48]}
ilo_budget input -min 30 {fill_strb_i[49]}
ilo_budget input -min 30 {fill_strb_i[50]}
ilo_budget input -min 30 {fill_strb_i[51]}
ilo_budget input -min 30 {fill_strb_i[52]}
ilo_budget input -min 30 {fill_strb_i[53]}
ilo_budget input -min 30 {fill_strb_i[54]}
ilo_budget input -min 30 {fill_strb_i[55]}
ilo_budget input -min 30 {fill_strb_i[56]}
ilo_budget input -min 30 {fill_strb_i[57]}
ilo_budget input -min 30 {fill_strb_i[58]}
ilo_budget input -min 30 {fill_strb_i[59]}
ilo_budget input -min 30 {fill_strb_i[60]}
ilo_budget input -min 30 {fill_strb_i[61]}
ilo_budget input -min 30 {fill_strb_i[62]}
ilo_budget input -min 30 {fill_strb_i[63]}
ilo_budget input -min -15 {fill_valid_i}
ilo_budget input -min -15 {merge_data_i[0]}
ilo_budget input -min -10 {merge_data_i[1]}
ilo_budget input -min -15 {merge_data_i[2]}
ilo_budget input -min 45 {merge_data_i[3]}
ilo_budget input -min 45 {merge_data_i[4]}
ilo_budget input -min 45 {merge_data_i[5]}
ilo_budget input -min 45 {merge_data_i[6]}
ilo_budget input -min 45 {merge_data_i[7]}
ilo_budget input -min 45 {merge_data_i[8]}
ilo_budget input -min 45 {merge_data_i[9]}
ilo_budget input -min 45 {merge_data_i[10]}
ilo_budget input -min 45 {merge_data_i[11]}
ilo_budget input -min 45 {merge_data_i[12]}
ilo_budget input -min 45 {merge_data_i[13]}
ilo_budget input -min 45 {merge_data_i[14]}
ilo_budget input -min 45 {merge_data_i[15]}
ilo_budget input -min 45 {merge_data_i[16]}
ilo_budget input -min 45 {merge_data_i[17]}
ilo_budget input -min 45 {merge_data_i[18]}
ilo_budget input -min 45 {merge_data_i[19]}
ilo_budget input -min 45 {merge_data_i[20]}
ilo_budget input -min 45 {merge_data_i[21]}
ilo_budget input -min 45 {merge_data_i[22]}
ilo_budget input -min 45 {merge_data_i[23]}
ilo_budget input -min 45 {merge_data_i[24]}
ilo_budget input -min 45 {merge_data_i[25]}
ilo_budget input -min 45 {merge_data_i[26]}
ilo_budget input -min 45 {merge_data_i[27]}
ilo_budget input -min 45 {merge_data_i[28]}
ilo_budget input -min 45 {merge_data_i[29]}
ilo_budget input -min 45 {merge_data_i[30]}
ilo_budget input -min 45 {merge_data_i[31]}
ilo_budget input -min 45 {merge_data_i[32]}
ilo_budget input -min 45 {merge_data_i[33]}
ilo_budget input -min 45 {merge_data_i[34]}
ilo_budget input -min 45 {merge_data_i[35]}
ilo_budget input -min 45 {merge_data_i[36]}
ilo_budget input -min 45 {merge_data_i[37]}
ilo_budget input -min 45 {merge_data_i[38]}
ilo_budget input -min 45 {merge_data_i[39]}
ilo_budget input -min 45 {merge_data_i[40]}
ilo_budget input -min 45 {merge_data_i[41]}
ilo_budget input -min 45 {merge_data_i[42]}
ilo_budget input -min 45 {merge_data_i[43]}
ilo_budget input -min 45 {merge_data_i[44]}
ilo_budget input -min 45 {merge_data_i[45]}
ilo_budget input -min 45 {merge_data_i[46]}
ilo_budget input -min 45 {merge_data_i[47]}
ilo_budget input -min 45 {merge_data_i[48]}
ilo_budget input -min 45 {merge_data_i[49]}
ilo_budget input -min 45 {merge_data_i[50]}
ilo_budget input -min 45 {merge_data_i[51]}
ilo_budget input -min 45 {merge_data_i[52]}
ilo_budget input -min 45 {merge_data_i[53]}
ilo_budget input -min 45 {merge_data_i[54]}
ilo_budget input -min 45 {merge_data_i[55]}
ilo_budget input -min 45 {merge_data_i[56]}
ilo_budget input -min 45 {merge_data_i[57]}
ilo_budget input -min 45 {merge_data_i[58]}
ilo_budget input -min 45 {merge_data_i[59]}
ilo_budget input -min 45 {merge_data_i[60]}
ilo_budget input -min 45 {merge_data_i[61]}
ilo_budget input -min 45 {merge_data_i[62]}
ilo_budget input -min 45 {merge_data_i[63]}
ilo_budget input -min 45 {merge_data_i[64]}
ilo_budget input -min 45 {merge_data_i[65]}
ilo_budget input -min 45 {merge_data_i[66]}
ilo_budget input -min 45 {merge_data_i[67]}
ilo_budget input -min 45 {merge_data_i[68]}
ilo_budget input -min 45 {merge_data_i[69]}
ilo_budget input -min 45 {merge_data_i[70]}
ilo_budget input -min 45 {merge_data_i[71]}
ilo_budget input -min 45 {merge_data_i[72]}
ilo_budget input -min 45 {merge_data_i[73]}
ilo_budget input -min 45 {merge_data_i[74]}
ilo_budget input -min 45 {merge_data_i[75]}
ilo_budget input -min 45 {merge_data_i[76]}
ilo_budget input -min 45 {merge_data_i[77]}
ilo_budget input -min 45 {merge_data_i[78]}
ilo_budget input -min 45 {merge_data_i[79]}
ilo_budget input -min 45 {merge_data_i[80]}
ilo_budget input -min 45 {merge_data_i[81]}
ilo_budget input -min 45 {merge_data_i[82]}
ilo_budget input -min 45 {merge_data_i[83]}
ilo_budget input -min 45 {merge_data_i[84]}
ilo_budget input -min 45 {merge_data_i[85]}
ilo_budget input -min 45 {merge_data_i[86]}
ilo_budget input -min 45 {merge_data_i[87]}
ilo_budget input -min 45 {merge_data_i[88]}
ilo_budget input -min 45 {merge_data_i[89]}
ilo_budget input -min 45 {merge_data_i[90]}
ilo_budget input -min 45 {merge_data_i[91]}
ilo_budget input -min 45 {merge_data_i[92]}
ilo_budget input -min 45 {merge_data_i[93]}
ilo_budget input -min 45 {merge_data_i[94]}
ilo_budget input -min 45 {merge_data_i[95]}
ilo_budget input -min 45 {merge_data_i[96]}
ilo_budget input -min 45 {merge_data_i[97]}
ilo_budget input -min 45 {merge_data_i[98]}
ilo_budget input -min 45 {merge_data_i[99]}
ilo_budget input -min 45 {merge_data_i[100]}
ilo_budget input -min 45 {merge_data_i[101]}
ilo_budget input -min 45 {merge_data_i[102]}
ilo_budget input -min 45 {merge_data_i[103]}
ilo_budget input -min 45 {merge_data_i[104]}
ilo_budget input -min 45 {merge_data_i[105]}
ilo_budget input -min 45 {merge_data_i[106]}
ilo_budget input -min 45 {merge_data_i[107]}
ilo_budget input -min 45 {merge_data_i[108]}
ilo_budget input -min 45 {merge_data_i[109]}
ilo_budget input -min 45 {merge_data_i[110]}
ilo_budget input -min 45 {merge_data_i[111]}
ilo_budget input -min 45 {merge_data_i[112]}
ilo_budget input -min 45 {merge_data_i[113]}
ilo_budget input -min 45 {merge_data_i[114]}
ilo_budget input -min 45 {merge_data_i[115]}
ilo_budget input -min 45 {merge_data_i[116]}
ilo_budget input -min 45 {merge_data_i[117]}
ilo_budget input -min 45 {merge_data_i[118]}
ilo_budget input -min 45 {merge_data_i[119]}
ilo_budget input -min 45 {merge_data_i[120]}
ilo_budget input -min 45 {merge_data_i[121]}
ilo_budget input -min 45 {merge_data_i[122]}
ilo_budget input -min 45 {merge_data_i[123]}
ilo_budget input -min 45 {merge_data_i[124]}
ilo_budget input -min 45 {merge_data_i[125]}
ilo_budget input -min 45 {merge_data_i[126]}
ilo_budget input -min 45 {merge_data_i[127]}
ilo_budget input -min 45 {merge_data_i[128]}
ilo_budget input -min 45 {merge_data_i[129]}
ilo_budget input -min 45 {merge_data_i[130]}
ilo_budget input -min 45 {merge_data_i[131]}
ilo_budget input -min 45 {merge_data_i[132]}
ilo_budget input -min 45 {merge_data_i[133]}
ilo_budget input -min 45 {merge_data_i[134]}
ilo_budget input -min 45 {merge_data_i[135]}
ilo_budget input -min 45 {merge_data_i[136]}
ilo_budget input -min 45 {merge_data_i[137]}
ilo_budget input -min 45 {merge_data_i[138]}
ilo_budget input -min 45 {merge_data_i[139]}
ilo_budget input -min 45 {merge_data_i[140]}
ilo_budget input -min 45 {merge_data_i[141]}
ilo_budget input -min 45 {merge_data_i[142]}
ilo_budget input -min 45 {merge_data_i[143]}
ilo_budget input -min 45 {merge_data_i[144]}
ilo_budget input -min 45 {merge_data_i[145]}
ilo_budget input -min 45 {merge_data_i[146]}
ilo_budget input -min 45 {merge_data_i[147]}
ilo_budget input -min 45 {merge_data_i[148]}
ilo_budget input -min 45 {merge_data_i[149]}
ilo_budget input -min 45 {merge_data_i[150]}
ilo_budget input -min 45 {merge_data_i[151]}
ilo_budget input -min 45 {merge_data_i[152]}
ilo_budget input -min 45 {merge_data_i[153]}
ilo_budget input -min 45 {merge_data_i[154]}
ilo_budget input -min 45 {merge_data_i[155]}
ilo_budget input -min 45 {merge_data_i[156]}
ilo_budget input -min 45 {merge_data_i[157]}
ilo_budget input -min 45 {merge_data_i[158]}
ilo_budget input -min 45 {merge_data_i[159]}
ilo_budget input -min 45 {merge_data_i[160]}
ilo_budget input -min 45 {merge_data_i[161]}
ilo_budget input -min 45 {merge_data_i[162]}
ilo_budget input -min 45 {merge_data_i[163]}
ilo_budget input -min 45 {merge_data_i[164]}
ilo_budget input -min 45 {merge_data_i[165]}
ilo_budget input -min 45 {merge_data_i[166]}
ilo_budget input -min 45 {merge_data_i[167]}
ilo_budget input -min 45 {merge_data_i[168]}
ilo_budget input -min 45 {merge_data_i[169]}
ilo_budget input -min 45 {merge_data_i[170]}
ilo_budget input -min 45 {merge_data_i[171]}
ilo_budget input -min 45 {merge_data_i[172]}
ilo_budget input -min 45 {merge_data_i[173]}
ilo_budget input -min 45 {merge_data_i[174]}
ilo_budget input -min 45 {merge_data_i[175]}
ilo_budget input -min 45 {merge_data_i[176]}
ilo_budget input -min 45 {merge_data_i[177]}
ilo_budget input -min 45 {merge_data_i[178]}
ilo_budget input -min 45 {merge_data_i[179]}
ilo_budget input -min 45 {merge_data_i[180]}
ilo_budget input -min 45 {merge_data_i[181]}
ilo_budget input -min 45 {merge_data_i[182]}
ilo_budget input -min 45 {merge_data_i[183]}
ilo_budget input -min 45 {merge_data_i[184]}
ilo_budget input -min 45 {merge_data_i[185]}
ilo_budget input -min 45 {merge_data_i[186]}
ilo_budget input -min 45 {merge_data_i[187]}
ilo_budget input -min 45 {merge_data_i[188]}
ilo_budget input -min 45 {merge_data_i[189]}
ilo_budget input -min 45 {merge_data_i[190]}
ilo_budget input -min 45 {merge_data_i[191]}
ilo_budget input -min 45 {merge_data_i[192]}
ilo_budget input -min 45 {merge_data_i[193]}
ilo_budget input -min 45 {merge_data_i[194]}
ilo_budget input -min 45 {merge_data_i[195]}
ilo_budget input -min 45 {merge_data_i[196]}
ilo_budget input -min 45 {merge_data_i[197]}
ilo_budget input -min 45 {merge_data_i[198]}
ilo_budget input -min 45 {merge_data_i[199]}
ilo_budget input -min 45 {merge_data_i[200]}
ilo_budget input -min 45 {merge_data_i[201]}
ilo_budget input -min 45 {merge_data_i[202]}
ilo_budget input -min 45 {merge_data_i[203]}
ilo_budget input -min 45 {merge_data_i[204]}
ilo_budget input -min 45 {merge_data_i[205]}
ilo_budget input -min 45 {merge_data_i[206]}
ilo_budget input -min 45 {merge_data_i[207]}
ilo_budget input -min 45 {merge_data_i[208]}
ilo_budget input -min 45 {merge_data_i[209]}
ilo_budget input -min 45 {merge_data_i[210]}
ilo_budget input -min 45 {merge_data_i[211]}
ilo_budget input -min 45 {merge_data_i[212]}
ilo_budget input -min 45 {merge_data_i[213]}
ilo_budget input -min 45 {merge_data_i[214]}
ilo_budget input -min 45 {merge_data_i[215]}
ilo_budget input -min 45 {merge_data_i[216]}
ilo_budget input -min 45 {merge_data_i[217]}
ilo_budget input -min 45 {merge_data_i[218]}
ilo_budget input -min 45 {merge_data_i[219]}
ilo_budget input -min 45 {merge_data_i[220]}
ilo_budget input -min 45 {merge_data_i[221]}
ilo_budget input -min 45 {merge_data_i[222]}
ilo_budget input -min 45 {merge_data_i[223]}
ilo_budget input -min 45 {merge_data_i[224]}
ilo_budget input -min 45 {merge_data_i[225]}
ilo_budget input -min 45 {merge_data_i[226]}
ilo_budget input -min 45 {merge_data_i[227]}
ilo_budget input -min 45 {merge_data_i[228]}
ilo_budget input -min 45 {merge_data_i[229]}
ilo_budget input -min 45 {merge_data_i[230]}
ilo_budget input -min 45 {merge_data_i[231]}
ilo_budget input -min 45 {merge_data_i[232]}
ilo_budget input -min 45 {merge_data_i[233]}
ilo_budget input -min 45 {merge_data_i[234]}
ilo_budget input -min 45 {merge_data_i[235]}
ilo_budget input -min 45 {merge_data_i[236]}
ilo_budget input -min 45 {merge_data_i[237]}
ilo_budget input -min 45 {merge_data_i[238]}
ilo_budget input -min 45 {merge_data_i[239]}
ilo_budget input -min 45 {merge_data_i[240]}
ilo_budget input -min 45 {merge_data_i[241]}
ilo_budget input -min 45 {merge_data_i[242]}
ilo_budget input -min 45 {merge_data_i[243]}
ilo_budget input -min 45 {merge_data_i[244]}
ilo_budget input -min 45 {merge_data_i[245]}
ilo_budget input -min 45 {merge_data_i[246]}
ilo_budget input -min 45 {merge_data_i[247]}
ilo_budget input -min 45 {merge_data_i[248]}
ilo_budget input -min 45 {merge_data_i[249]}
ilo_budget input -min 45 {merge_data_i[250]}
ilo_budget input -min 45 {merge_data_i[251]}
ilo_budget input -min 45 {merge_data_i[252]}
ilo_budget input -min 45 {merge_data_i[253]}
ilo_budget input -min 45 {merge_data_i[254]}
ilo_budget input -min 45 {merge_data_i[255]}
ilo_budget input -min 45 {merge_data_i[256]}
ilo_budget input -min 45 {merge_data_i[257]}
ilo_budget input -min 45 {merge_data_i[258]}
ilo_budget input -min 45 {merge_data_i[259]}
ilo_budget input -min 45 {merge_data_i[260]}
ilo_budget input -min 45 {merge_data_i[261]}
ilo_budget input -min 45 {merge_data_i[262]}
ilo_budget input -min 45 {merge_data_i[263]}
ilo_budget input -min 45 {merge_data_i[264]}
ilo_budget input -min 45 {merge_data_i[265]}
ilo_budget input -min 45 {merge_data_i[266]}
ilo_budget input -min 45 {merge_data_i[267]}
ilo_budget input -min 45 {merge_data_i[268]}
ilo_budget input -min 45 {merge_data_i[269]}
ilo_budget input -min 45 {merge_data_i[270]}
ilo_budget input -min 45 {merge_data_i[271]}
ilo_budget input -min 45 {merge_data_i[272]}
ilo_budget input -min 45 {merge_data_i[273]}
ilo_budget input -min 45 {merge_data_i[274]}
ilo_budget input -min 45 {merge_data_i[275]}
ilo_budget input -min 45 {merge_data_i[276]}
ilo_budget input -min 45 {merge_data_i[277]}
ilo_budget input -min 45 {merge_data_i[278]}
ilo_budget input -min 45 {merge_data_i[279]}
ilo_budget input -min 45 {merge_data_i[280]}
ilo_budget input -min 45 {merge_data_i[281]}
ilo_budget input -min 45 {merge_data_i[282]}
ilo_budget input -min 45 {merge_data_i[283]}
ilo_budget input -min 45 {merge_data_i[284]}
ilo_budget input -min 45 {merge_data_i[285]}
ilo_budget input -min 45 {merge_data_i[286]}
ilo_budget input -min 45 {merge_data_i[287]}
ilo_budget input -min 45 {merge_data_i[288]}
ilo_budget input -min 45 {merge_data_i[289]}
ilo_budget input -min 45 {merge_data_i[290]}
ilo_budget input -min 45 {merge_data_i[291]}
ilo_budget input -min 45 {merge_data_i[292]}
ilo_budget input -min 45 {merge_data_i[293]}
ilo_budget input -min 45 {merge_data_i[294]}
ilo_budget input -min 45 {merge_data_i[295]}
ilo_budget input -min 45 {merge_data_i[296]}
ilo_budget input -min 45 {merge_data_i[297]}
ilo_budget input -min 45 {merge_data_i[298]}
ilo_budget input -min 45 {merge_data_i[299]}
ilo_budget input -min 45 {merge_data_i[300]}
ilo_budget input -min 45 {merge_data_i[301]}
ilo_budget input -min 45 {merge_data_i[302]}
ilo_budget input -min 45 {merge_data_i[303]}
ilo_budget input -min 45 {merge_data_i[304]}
ilo_budget input -min 45 {merge_data_i[305]}
ilo_budget input -min 45 {merge_data_i[306]}
ilo_budget input -min 45 {merge_data_i[307]}
ilo_budget input -min 45 {merge_data_i[308]}
ilo_budget input -min 45 {merge_data_i[309]}
ilo_budget input -min 45 {merge_data_i[310]}
ilo_budget input -min 45 {merge_data_i[311]}
ilo_budget input -min 45 {merge_data_i[312]}
ilo_budget input -min 45 {merge_data_i[313]}
ilo_budget input -min 45 {merge_data_i[314]}
ilo_budget input -min 45 {merge_data_i[315]}
ilo_budget input -min 45 {merge_data_i[316]}
ilo_budget input -min 45 {merge_data_i[317]}
ilo_budget input -min 45 {merge_data_i[318]}
ilo_budget input -min 45 {merge_data_i[319]}
ilo_budget input -min 45 {merge_data_i[320]}
ilo_budget input -min 45 {merge_data_i[321]}
ilo_budget input -min 45 {merge_data_i[322]}
ilo_budget input -min 45 {merge_data_i[323]}
ilo_budget input -min 45 {merge_data_i[324]}
ilo_budget input -min 45 {merge_data_i[325]}
ilo_budget input -min 45 {merge_data_i[326]}
ilo_budget input -min 45 {merge_data_i[327]}
ilo_budget input -min 45 {merge_data_i[328]}
ilo_budget input -min 45 {merge_data_i[329]}
ilo_budget input -min 45 {merge_data_i[330]}
ilo_budget input -min 45 {merge_data_i[331]}
ilo_budget input -min 45 {merge_data_i[332]}
ilo_budget input -min 45 {merge_data_i[333]}
ilo_budget input -min 45 {merge_data_i[334]}
ilo_budget input -min 45 {merge_data_i[335]}
ilo_budget input -min 45 {merge_data_i[336]}
ilo_budget input -min 45 {merge_data_i[337]}
ilo_budget input -min 45 {merge_data_i[338]}
ilo_budget input -min 45 {merge_data_i[339]}
ilo_budget input -min 45 {merge_data_i[340]}
ilo_budget input -min 45 {merge_data_i[341]}
ilo_budget input -min 45 {merge_data_i[342]}
ilo_budget input -min 45 {merge_data_i[343]}
ilo_budget input -min 45 {merge_data_i[344]}
ilo_budget input -min 45 {merge_data_i[345]}
ilo_budget input -min 45 {merge_data_i[346]}
ilo_budget input -min 45 {merge_data_i[347]}
ilo_budget input -min 45 {merge_data_i[348]}
ilo_budget input -min 45 {merge_data_i[349]}
ilo_budget input -min 45 {merge_data_i[350]}
ilo_budget input -min 45 {merge_data_i[351]}
ilo_budget input -min 45 {merge_data_i[352]}
ilo_budget input -min 45 {merge_data_i[353]}
ilo_budget input -min 45 {merge_data_i[354]}
ilo_budget input -min 45 {merge_data_i[355]}
ilo_budget input -min 45 {merge_data_i[356]}
ilo_budget input -min 45 {merge_data_i[357]}
ilo_budget input -min 45 {merge_data_i[358]}
ilo_budget input -min 45 {merge_data_i[359]}
ilo_budget input -min 45 {merge_data_i[360]}
ilo_budget input -min 45 {merge_data_i[361]}
ilo_budget input -min 45 {merge_data_i[362]}
ilo_budget input -min 45 {merge_data_i[363]}
ilo_budget input -min 45 {merge_data_i[364]}
ilo_budget input -min 45 {merge_data_i[365]}
ilo_budget input -min 45 {merge_data_i[366]}
ilo_budget input -min 45 {merge_data_i[367]}
ilo_budget input -min 45 {merge_data_i[368]}
ilo_budget input -min 45 {merge_data_i[369]}
ilo_budget input -min 45 {merge_data_i[370]}
ilo_budget input -min 45 {merge_data_i[371]}
ilo_budget input -min 45 {merge_data_i[372]}
ilo_budget input -min 45 {merge_data_i[373]}
ilo_budget input -min 45 {merge_data_i[374]}
ilo_budget input -min 45 {merge_data_i[375]}
ilo_budget input -min 45 {merge_data_i[376]}
ilo_budget input -min 45 {merge_data_i[377]}
ilo_budget input -min 45 {merge_data_i[378]}
ilo_budget input -min 45 {merge_data_i[379]}
ilo_budget input -min 45 {merge_data_i[380]}
ilo_budget input -min 45 {merge_data_i[381]}
ilo_budget input -min 45 {merge_data_i[382]}
ilo_budget input -min 45 {merge_data_i[383]}
ilo_budget input -min 45 {merge_data_i[384]}
ilo_budget input -min 45 {merge_data_i[385]}
ilo_budget input -min 45 {merge_data_i[386]}
ilo_budget input -min 45 {merge_data_i[387]}
ilo_budget input -min 45 {merge_data_i[388]}
ilo_budget input -min 45 {merge_data_i[389]}
ilo_budget input -min 45 {merge_data_i[390]}
ilo_budget input -min 45 {merge_data_i[391]}
ilo_budget input -min 45 {merge_data_i[392]}
ilo_budget input -min 45 {merge_data_i[393]}
ilo_budget input -min 45 {merge_data_i[394]}
ilo_budget input -min 45 {merge_data_i[395]}
ilo_budget input -min 45 {merge_data_i[396]}
ilo_budget input -min 45 {merge_data_i[397]}
ilo_budget input -min 45 {merge_data_i[398]}
ilo_budget input -min 45 {merge_data_i[399]}
ilo_budget input -min 45 {merge_data_i[400]}
ilo_budget input -min 45 {merge_data_i[401]}
ilo_budget input -min 45 {merge_data_i[402]}
ilo_budget input -min 45 {merge_data_i[403]}
ilo_budget input -min 45 {merge_data_i[404]}
ilo_budget input -min 45 {merge_data_i[405]}
ilo_budget input -min 45 {merge_data_i[406]}
ilo_budget input -min 45 {merge_data_i[407]}
ilo_budget input -min 45 {merge_data_i[408]}
ilo_budget input -min 45 {merge_data_i[409]}
ilo_budget input -min 45 {merge_data_i[410]}
ilo_budget input -min 45 {merge_data_i[411]}
ilo_budget input -min 45 {merge_data_i[412]}
ilo_budget input -min 45 {merge_data_i[413]}
ilo_budget input -min 45 {merge_data_i[414]}
ilo_budget input -min 45 {merge_data_i[415]}
ilo_budget input -min 45 {merge_data_i[416]}
ilo_budget input -min 45 {merge_data_i[417]}
ilo_budget input -min 45 {merge_data_i[418]}
ilo_budget input -min 45 {merge_data_i[419]}
ilo_budget input -min 45 {merge_data_i[420]}
ilo_budget input -min 45 {merge_data_i[421]}
ilo_budget input -min 45 {merge_data_i[422]}
ilo_budget input -min 45 {merge_data_i[423]}
ilo_budget input -min 45 {merge_data_i[424]}
ilo_budget input -min 45 {merge_data_i[425]}
ilo_budget input -min 45 {merge_data_i[426]}
ilo_budget input -min 45 {merge_data_i[427]}
ilo_budget input -min 45 {merge_data_i[428]}
ilo_budget input -min 45 {merge_data_i[429]}
ilo_budget input -min 45 {merge_data_i[430]}
ilo_budget input -min 45 {merge_data_i[431]}
ilo_budget input -min 45 {merge_data_i[432]}
ilo_budget input -min 45 {merge_data_i[433]}
ilo_budget input -min 45 {merge_data_i[434]}
ilo_budget input -min 45 {merge_data_i[435]}
ilo_budget input -min 45 {merge_data_i[436]}
ilo_budget input -min 45 {merge_data_i[437]}
ilo_budget input -min 45 {merge_data_i[438]}
ilo_budget input -min 45 {merge_data_i[439]}
ilo_budget input -min 45 {merge_data_i[440]}
ilo_budget input -min 45 {merge_data_i[441]}
ilo_budget input -min 45 {merge_data_i[442]}
ilo_budget input -min 45 {merge_data_i[443]}
ilo_budget input -min 45 {merge_data_i[444]}
ilo_budget input -min 45 {merge_data_i[445]}
ilo_budget input -min 45 {merge_data_i[446]}
ilo_budget input -min 45 {merge_data_i[447]}
ilo_budget input -min 45 {merge_data_i[448]}
ilo_budget input -min 45 {merge_data_i[449]}
ilo_budget input -min 45 {merge_data_i[450]}
ilo_budget input -min 45 {merge_data_i[451]}
ilo_budget input -min 45 {merge_data_i[452]}
ilo_budget input -min 45 {merge_data_i[453]}
ilo_budget input -min 45 {merge_data_i[454]}
ilo_budget input -min 45 {merge_data_i[455]}
ilo_budget input -min 45 {merge_data_i[456]}
ilo_budget input -min 45 {merge_data_i[457]}
ilo_budget input -min 45 {merge_data_i[458]}
ilo_budget input -min 45 {merge_data_i[459]}
ilo_budget input -min 45 {merge_data_i[460]}
ilo_budget input -min 45 {merge_data_i[461]}
ilo_budget input -min 45 {merge_data_i[462]}
ilo_budget input -min 45 {merge_data_i[463]}
ilo_budget input -min 45 {merge_data_i[464]}
ilo_budget input -min 45 {merge_data_i[465]}
ilo_budget input -min 45 {merge_data_i[466]}
ilo_budget input -min 45 {merge_data_i[467]}
ilo_budget input -min 45 {merge_data_i[468]}
ilo_budget input -min 45 {merge_data_i[469]}
ilo_budget input -min 45 {merge_data_i[470]}
ilo_budget input -min 45 {merge_data_i[471]}
ilo_budget input -min 45 {merge_data_i[472]}
ilo_budget input -min 45 {merge_data_i[473]}
ilo_budget input -min 45 {merge_data_i[474]}
ilo_budget input -min 45 {merge_data_i[475]}
ilo_budget input -min 45 {merge_data_i[476]}
ilo_budget input -min 45 {merge_data_i[477]}
ilo_budget input -min 45 {merge_data_i[478]}
ilo_budget input -min 45 {merge_data_i[479]}
ilo_budget input -min 45 {merge_data_i[480]}
ilo_budget input -min 45 {merge_data_i[481]}
ilo_budget input -min 45 {merge_data_i[482]}
ilo_budget input -min 45 {merge_data_i[483]}
ilo_budget input -min 45 {merge_data_i[484]}
ilo_budget input -min 45 {merge_data_i[485]}
ilo_budget input -min 45 {merge_data_i[486]}
ilo_budget input -min 45 {merge_data_i[487]}
ilo_budget input -min 45 {merge_data_i[488]}
ilo_budget input -min 45 {merge_data_i[489]}
ilo_budget input -min 45 {merge_data_i[490]}
ilo_budget input -min 45 {merge_data_i[491]}
ilo_budget input -min 45 {merge_data_i[492]}
ilo_budget input -min 45 {merge_data_i[493]}
ilo_budget input -min 45 {merge_data_i[494]}
ilo_budget input -min 45 {merge_data_i[495]}
ilo_budget input -min 45 {merge_data_i[496]}
ilo_budget input -min 45 {merge_data_i[497]}
ilo_budget input -min 45 {merge_data_i[498]}
ilo_budget input -min 45 {merge_data_i[499]}
ilo_budget input -min 45 {merge_data_i[500]}
ilo_budget input -min 45 {merge_data_i[501]}
ilo_budget input -min 45 {merge_data_i[502]}
ilo_budget input -min 45 {merge_data_i[503]}
ilo_budget input -min 45 {merge_data_i[504]}
ilo_budget input -min 45 {merge_data_i[505]}
ilo_budget input -min 45 {merge_data_i[506]}
ilo_budget input -min 45 {merge_data_i[507]}
ilo_budget input -min 45 {merge_data_i[508]}
ilo_budget input -min 45 {merge_data_i[509]}
ilo_budget input -min 45 {merge_data_i[510]}
ilo_budget input -min 45 {merge_data_i[511]}
ilo_budget input -min 45 {merge_data_i[512]}
ilo_budget input -min 45 {merge_data_i[513]}
ilo_budget input -min 45 {merge_data_i[514]}
ilo_budget input -min 5 {merge_data_i[515]}
ilo_budget input -min 5 {merge_data_i[516]}
ilo_budget input -min 5 {merge_data_i[517]}
ilo_budget input -min 5 {merge_data_i[518]}
ilo_budget input -min 5 {merge_data_i[519]}
ilo_budget input -min 5 {merge_data_i[520]}
ilo_budget input -min 95 {merge_data_i[521]}
ilo_budget input -min 100 {phy_wpe_i}
ilo_budget input -min 20 {timing_i[3]}
ilo_budget input -min 10 {timing_i[4]}
ilo_budget input -min 10 {timing_i[5]}
ilo_budget input -min 10 {timing_i[6]}
ilo_budget input -min 10 {timing_i[7]}
ilo_budget input -min 15 {timing_i[13]}
ilo_budget input -min 25 {timing_i[14]}
ilo_budget input -min 20 {timing_i[15]}
ilo_budget input -min 15 {timing_i[16]}
ilo_budget input -min 20 {timing_i[17]}
ilo_budget output -min -35 {fill_ready_o}
ilo_budget output -min -10 {merge_done_o[0]}
ilo_budget output -min -20 {merge_done_o[1]}
ilo_budget output -min -10 {merge_done_o[2]}
ilo_budget output -min -5 {merge_done_o[3]}
ilo_budget output -min -10 {merge_done_o[4]}
ilo_budget output -min -5 {merge_done_o[5]}
ilo_budget output -min -10 {merge_done_o[6]}
ilo_budget output -min -10 {merge_done_o[7]}
ilo_budget output -min -5 {merge_done_o[8]}
ilo_budget output -min -50 {phy_wdata_o[0]}
ilo_budget output -min -50 {phy_wdata_o[1]}
ilo_budget output -min -50 {phy_wdata_o[2]}
ilo_budget output -min -50 {phy_wdata_o[3]}
ilo_budget output -min -50 {phy_wdata_o[4]}
ilo_budget output -min -50 {phy_wdata_o[5]}
ilo_budget output -min -50 {phy_wdata_o[6]}
ilo_budget output -min -50 {phy_wdata_o[7]}
ilo_budget output -min -50 {phy_wdata_o[8]}
ilo_budget output -min -50 {phy_wdata_o[9]}
ilo_budget output -min -50 {phy_wdata_o[10]}
ilo_budget output -min -50 {phy_wdata_o[11]}
ilo_budget output -min -50 {phy_wdata_o[12]}
ilo_budget output -min -50 {phy_wdata_o[13]}
ilo_budget output -min -50 {phy_wdata_o[14]}
ilo_budget output -min -50 {phy_wdata_o[15]}
ilo_budget output -min -50 {phy_wdata_o[16]}
ilo_budget output -min -50 {phy_wdata_o[17]}
ilo_budget output -min -50 {phy_wdata_o[18]}
ilo_budget output -min -50 {phy_wdata_o[19]}
ilo_budget output -min -50 {phy_wdata_o[20]}
ilo_budget output -min -50 {phy_wdata_o[21]}
ilo_budget output -min -50 {phy_wdata_o[22]}
ilo_budget output -min -50 {phy_wdata_o[23]}
ilo_budget output -min -50 {phy_wdata_o[24]}
ilo_budget output -min -50 {phy_wdata_o[25]}
ilo_budget output -min -50 {phy_wdata_o[26]}
ilo_budget output -min -50 {phy_wdata_o[27]}
ilo_budget output -min -50 {phy_wdata_o[28]}
ilo_budget output -min -50 {phy_wdata_o[29]}
ilo_budget output -min -50 {phy_wdata_o[30]}
ilo_budget output -min -50 {phy_wdata_o[31]}
ilo_budget output -min -50 {phy_wdata_o[32]}
ilo_budget output -min -50 {phy_wdata_o[33]}
ilo_budget output -min -50 {phy_wdata_o[34]}
ilo_budget output -min -50 {phy_wdata_o[35]}
ilo_budget output -min -50 {phy_wdata_o[36]}
ilo_budget output -min -50 {phy_wdata_o[37]}
ilo_budget output -min -50 {phy_wdata_o[38]}
ilo_budget output -min -50 {phy_wdata_o[39]}
ilo_budget output -min -50 {phy_wdata_o[40]}
ilo_budget output -min -50 {phy_wdata_o[41]}
ilo_budget output -min -50 {phy_wdata_o[42]}
ilo_budget output -min -50 {phy_wdata_o[43]}
ilo_budget output -min -50 {phy_wdata_o[44]}
ilo_budget output -min -50 {phy_wdata_o[45]}
ilo_budget output -min -50 {phy_wdata_o[46]}
ilo_budget output -min -50 {phy_wdata_o[47]}
ilo_budget output -min -50 {phy_wdata_o[48]}
ilo_budget output -min -50 {phy_wdata_o[49]}
ilo_budget output -min -50 {phy_wdata_o[50]}
ilo_budget output -min -50 {phy_wdata_o[51]}
ilo_budget output -min -50 {phy_wdata_o[52]}
ilo_budget output -min -50 {phy_wdata_o[53]}
ilo_budget output -min -50 {phy_wdata_o[54]}
ilo_budget output -min -50 {phy_wdata_o[55]}
ilo_budget output -min -50 {phy_wdata_o[56]}
ilo_budget output -min -50 {phy_wdata_o[57]}
ilo_budget output -min -50 {phy_wdata_o[58]}
ilo_budget output -min -50 {phy_wdata_o[59]}
ilo_budget output -min -50 {phy_wdata_o[60]}
ilo_budget output -min -50 {phy_wdata_o[61]}
ilo_budget output -min -50 {phy_wdata_o[62]}
ilo_budget output -min -50 {phy_wdata_o[63]}
ilo_budget output -min -50 {phy_wdata_o[64]}
ilo_budget output -min -50 {phy_wdata_o[65]}
ilo_budget output -min -50 {phy_wdata_o[66]}
ilo_budget output -min -50 {phy_wdata_o[67]}
ilo_budget output -min -50 {phy_wdata_o[68]}
ilo_budget output -min -50 {phy_wdata_o[69]}
ilo_budget output -min -50 {phy_wdata_o[70]}
ilo_budget output -min -50 {phy_wdata_o[71]}
ilo_budget output -min -50 {phy_wdata_o[72]}
ilo_budget output -min -50 {phy_wdata_o[73]}
ilo_budget output -min -50 {phy_wdata_o[74]}
ilo_budget output -min -50 {phy_wdata_o[75]}
ilo_budget output -min -50 {phy_wdata_o[76]}
ilo_budget output -min -50 {phy_wdata_o[77]}
ilo_budget output -min -50 {phy_wdata_o[78]}
ilo_budget output -min -50 {phy_wdata_o[79]}
ilo_budget output -min -50 {phy_wdata_o[80]}
ilo_budget output -min -50 {phy_wdata_o[81]}
ilo_budget output -min -50 {phy_wdata_o[82]}
ilo_budget output -min -50 {phy_wdata_o[83]}
ilo_budget output -min -50 {phy_wdata_o[84]}
ilo_budget output -min -50 {phy_wdata_o[85]}
ilo_budget output -min -50 {phy_wdata_o[86]}
ilo_budget output -min -50 {phy_wdata_o[87]}
ilo_budget output -min -50 {phy_wdata_o[88]}
ilo_budget output -min -50 {phy_wdata_o[89]}
ilo_budget output -min -50 {phy_wdata_o[90]}
ilo_budget output -min -50 {phy_wdata_o[91]}
ilo_budget output -min -50 {phy_wdata_o[92]}
ilo_budget output -min -50 {phy_wdata_o[93]}
ilo_budget output -min -50 {phy_wdata_o[94]}
ilo_budget output -min -50 {phy_wdata_o[95]}
ilo_budget output -min -50 {phy_wdata_o[96]}
ilo_budget output -min -50 {phy_wdata_o[97]}
ilo_budget output -min -50 {phy_wdata_o[98]}
ilo_budget output -min -50 {phy_wdata_o[99]}
ilo_budget output -min -50 {phy_wdata_o[100]}
ilo_budget output -min -50 {phy_wdata_o[101]}
ilo_budget output -min -50 {phy_wdata_o[102]}
ilo_budget output -min -50 {phy_wdata_o[103]}
ilo_budget output -min -50 {phy_wdata_o[104]}
ilo_budget output -min -50 {phy_wdata_o[105]}
ilo_budget output -min -50 {phy_wdata_o[106]}
ilo_budget output -min -50 {phy_wdata_o[107]}
ilo_budget output -min -50 {phy_wdata_o[108]}
ilo_budget output -min -50 {phy_wdata_o[109]}
ilo_budget output -min -50 {phy_wdata_o[110]}
ilo_budget output -min -50 {phy_wdata_o[111]}
ilo_budget output -min -50 {phy_wdata_o[112]}
ilo_budget output -min -50 {phy_wdata_o[113]}
ilo_budget output -min -50 {phy_wdata_o[114]}
ilo_budget output -min -50 {phy_wdata_o[115]}
ilo_budget output -min -50 {phy_wdata_o[116]}
ilo_budget output -min -50 {phy_wdata_o[117]}
ilo_budget output -min -50 {phy_wdata_o[118]}
ilo_budget output -min -50 {phy_wdata_o[119]}
ilo_budget output -min -50 {phy_wdata_o[120]}
ilo_budget output -min -50 {phy_wdata_o[121]}
ilo_budget output -min -50 {phy_wdata_o[122]}
ilo_budget output -min -50 {phy_wdata_o[123]}
ilo_budget output -min -50 {phy_wdata_o[124]}
ilo_budget output -min -50 {phy_wdata_o[125]}
ilo_budget output -min -50 {phy_wdata_o[126]}
ilo_budget output -min -50 {phy_wdata_o[127]}
ilo_budget output -min -50 {phy_wdata_o[128]}
ilo_budget output -min -50 {phy_wdata_o[129]}
ilo_budget output -min -50 {phy_wdata_o[130]}
ilo_budget output -min -50 {phy_wdata_o[131]}
ilo_budget output -min -50 {phy_wdata_o[132]}
ilo_budget output -min -50 {phy_wdata_o[133]}
ilo_budget output -min -50 {phy_wdata_o[134]}
ilo_budget output -min -50 {phy_wdata_o[135]}
ilo_budget output -min -50 {phy_wdata_o[136]}
ilo_budget output -min -50 {phy_wdata_o[137]}
ilo_budget output -min -50 {phy_wdata_o[138]}
ilo_budget output -min -50 {phy_wdata_o[139]}
ilo_budget output -min -50 {phy_wdata_o[140]}
ilo_budget output -min -50 {phy_wdata_o[141]}
ilo_budget output -min -50 {phy_wdata_o[142]}
ilo_budget output -min -50 {phy_wdata_o[143]}
ilo_budget output -min -50 {phy_wdata_o[144]}
ilo_budget output -min -50 {phy_wdata_o[145]}
ilo_budget output -min -50 {phy_wdata_o[146]}
ilo_budget output -min -50 {phy_wdata_o[147]}
ilo_budget output -min -50 {phy_wdata_o[148]}
ilo_budget output -min -50 {phy_wdata_o[149]}
ilo_budget output -min -50 {phy_wdata_o[150]}
ilo_budget output -min -50 {phy_wdata_o[151]}
ilo_budget output -min -50 {phy_wdata_o[152]}
ilo_budget output -min -50 {phy_wdata_o[153]}
ilo_budget output -min -50 {phy_wdata_o[154]}
ilo_budget output -min -50 {phy_wdata_o[155]}
ilo_budget output -min -50 {phy_wdata_o[156]}
ilo_budget output -min -50 {phy_wdata_o[157]}
ilo_budget output -min -50 {phy_wdata_o[158]}
ilo_budget output -min -50 {phy_wdata_o[159]}
ilo_budget output -min -50 {phy_wdata_o[160]}
ilo_budget output -min -50 {phy_wdata_o[161]}
ilo_budget output -min -50 {phy_wdata_o[162]}
ilo_budget output -min -50 {phy_wdata_o[163]}
ilo_budget output -min -50 {phy_wdata_o[164]}
ilo_budget output -min -50 {phy_wdata_o[165]}
ilo_budget output -min -50 {phy_wdata_o[166]}
ilo_budget output -min -50 {phy_wdata_o[167]}
ilo_budget output -min -50 {phy_wdata_o[168]}
ilo_budget output -min -50 {phy_wdata_o[169]}
ilo_budget output -min -50 {phy_wdata_o[170]}
ilo_budget output -min -50 {phy_wdata_o[171]}
ilo_budget output -min -50 {phy_wdata_o[172]}
ilo_budget output -min -50 {phy_wdata_o[173]}
ilo_budget output -min -50 {phy_wdata_o[174]}
ilo_budget output -min -50 {phy_wdata_o[175]}
ilo_budget output -min -50 {phy_wdata_o[176]}
ilo_budget output -min -50 {phy_wdata_o[177]}
ilo_budget output -min -50 {phy_wdata_o[178]}
ilo_budget output -min -50 {phy_wdata_o[179]}
ilo_budget output -min -50 {phy_wdata_o[180]}
ilo_budget output -min -50 {phy_wdata_o[181]}
ilo_budget output -min -50 {phy_wdata_o[182]}
ilo_budget output -min -50 {phy_wdata_o[183]}
ilo_budget output -min -50 {phy_wdata_o[184]}
ilo_budget output -min -50 {phy_wdata_o[185]}
ilo_budget output -min -50 {phy_wdata_o[186]}
ilo_budget output -min -50 {phy_wdata_o[187]}
ilo_budget output -min -50 {phy_wdata_o[188]}
ilo_budget output -min -50 {phy_wdata_o[189]}
ilo_budget output -min -50 {phy_wdata_o[190]}
ilo_budget output -min -50 {phy_wdata_o[191]}
ilo_budget output -min -50 {phy_wdata_o[192]}
ilo_budget output -min -50 {phy_wdata_o[193]}
ilo_budget output -min -50 {phy_wdata_o[194]}
ilo_budget output -min -50 {phy_wdata_o[195]}
ilo_budget output -min -50 {phy_wdata_o[196]}
ilo_budget output -min -50 {phy_wdata_o[197]}
ilo_budget output -min -50 {phy_wdata_o[198]}
ilo_budget output -min -50 {phy_wdata_o[199]}
ilo_budget output -min -50 {phy_wdata_o[200]}
ilo_budget output -min -50 {phy_wdata_o[201]}
ilo_budget output -min -50 {phy_wdata_o[202]}
ilo_budget output -min -50 {phy_wdata_o[203]}
ilo_budget output -min -50 {phy_wdata_o[204]}
ilo_budget output -min -50 {phy_wdata_o[205]}
ilo_budget output -min -50 {phy_wdata_o[206]}
ilo_budget output -min -50 {phy_wdata_o[207]}
ilo_budget output -min -50 {phy_wdata_o[208]}
ilo_budget output -min -50 {phy_wdata_o[209]}
ilo_budget output -min -50 {phy_wdata_o[210]}
ilo_budget output -min -50 {phy_wdata_o[211]}
ilo_budget output -min -50 {phy_wdata_o[212]}
ilo_budget output -min -50 {phy_wdata_o[213]}
ilo_budget output -min -50 {phy_wdata_o[214]}
ilo_budget output -min -50 {phy_wdata_o[215]}
ilo_budget output -min -50 {phy_wdata_o[216]}
ilo_budget output -min -50 {phy_wdata_o[217]}
ilo_budget output -min -50 {phy_wdata_o[218]}
ilo_budget output -min -50 {phy_wdata_o[219]}
ilo_budget output -min -50 {phy_wdata_o[220]}
ilo_budget output -min -50 {phy_wdata_o[221]}
ilo_budget output -min -50 {phy_wdata_o[222]}
ilo_budget output -min -50 {phy_wdata_o[223]}
ilo_budget output -min -50 {phy_wdata_o[224]}
ilo_budget output -min -50 {phy_wdata_o[225]}
ilo_budget output -min -50 {phy_wdata_o[226]}
ilo_budget output -min -50 {phy_wdata_o[227]}
ilo_budget output -min -50 {phy_wdata_o[228]}
ilo_budget output -min -50 {phy_wdata_o[229]}
ilo_budget output -min -50 {phy_wdata_o[230]}
ilo_budget output -min -50 {phy_wdata_o[231]}
ilo_budget output -min -50 {phy_wdata_o[232]}
ilo_budget output -min -50 {phy_wdata_o[233]}
ilo_budget output -min -50 {phy_wdata_o[234]}
ilo_budget output -min -50 {phy_wdata_o[235]}
ilo_budget output -min -50 {phy_wdata_o[236]}
ilo_budget output -min -50 {phy_wdata_o[237]}
ilo_budget output -min -50 {phy_wdata_o[238]}
ilo_budget output -min -50 {phy_wdata_o[239]}
ilo_budget output -min -50 {phy_wdata_o[240]}
ilo_budget output -min -50 {phy_wdata_o[241]}
ilo_budget output -min -50 {phy_wdata_o[242]}
ilo_budget output -min -50 {phy_wdata_o[243]}
ilo_budget output -min -50 {phy_wdata_o[244]}
ilo_budget output -min -50 {phy_wdata_o[245]}
ilo_budget output -min -50 {phy_wdata_o[246]}
ilo_budget output -min -50 {phy_wdata_o[247]}
ilo_budget output -min -50 {phy_wdata_o[248]}
ilo_budget output -min -50 {phy_wdata_o[249]}
ilo_budget output -min -50 {phy_wdata_o[250]}
ilo_budget output -min -50 {phy_wdata_o[251]}
ilo_budget output -min -50 {phy_wdata_o[252]}
ilo_budget output -min -50 {phy_wdata_o[253]}
ilo_budget output -min -50 {phy_wdata_o[254]}
ilo_budget output -min -50 {phy_wdata_o[255]}
ilo_budget output -min -50 {phy_wdata_o[256]}
ilo_budget output -min -50 {phy_wdata_o[257]}
ilo_budget output -min -50 {phy_wdata_o[258]}
ilo_budget output -min -50 {phy_wdata_o[259]}
ilo_budget output -min -50 {phy_wdata_o[260]}
ilo_budget output -min -50 {phy_wdata_o[261]}
ilo_budget output -min -50 {phy_wdata_o[262]}
ilo_budget output -min -50 {phy_wdata_o[263]}
ilo_budget output -min -50 {phy_wdata_o[264]}
ilo_budget output -min -50 {phy_wdata_o[265]}
ilo_budget output -min -50 {phy_wdata_o[266]}
ilo_budget output -min -50 {phy_wdata_o[267]}
ilo_budget output -min -50 {phy_wdata_o[268]}
ilo_budget output -min -50 {phy_wdata_o[269]}
ilo_budget output -min -50 {phy_wdata_o[270]}
ilo_budget output -min -50 {phy_wdata_o[271]}
ilo_budget output -min -50 {phy_wdata_o[272]}
ilo_budget output -min -50 {phy_wdata_o[273]}
ilo_budget output -min -50 {phy_wdata_o[274]}
ilo_budget output -min -50 {phy_wdata_o[275]}
ilo_budget output -min -50 {phy_wdata_o[276]}
ilo_budget output -min -50 {phy_wdata_o[277]}
ilo_budget output -min -50 {phy_wdata_o[278]}
ilo_budget output -min -50 {phy_wdata_o[279]}
ilo_budget output -min -50 {phy_wdata_o[280]}
ilo_budget output -min -50 {phy_wdata_o[281]}
ilo_budget output -min -50 {phy_wdata_o[282]}
ilo_budget output -min -50 {phy_wdata_o[283]}
ilo_budget output -min -50 {phy_wdata_o[284]}
ilo_budget output -min -50 {phy_wdata_o[285]}
ilo_budget output -min -50 {phy_wdata_o[286]}
ilo_budget output -min -50 {phy_wdata_o[287]}
ilo_budget output -min -50 {phy_wdata_o[288]}
ilo_budget output -min -50 {phy_wdata_o[289]}
ilo_budget output -min -50 {phy_wdata_o[290]}
ilo_budget output -min -50 {phy_wdata_o[291]}
ilo_budget output -min -50 {phy_wdata_o[292]}
ilo_budget output -min -50 {phy_wdata_o[293]}
ilo_budget output -min -50 {phy_wdata_o[294]}
ilo_budget output -min -50 {phy_wdata_o[295]}
ilo_budget output -min -50 {phy_wdata_o[296]}
ilo_budget output -min -50 {phy_wdata_o[297]}
ilo_budget output -min -50 {phy_wdata_o[298]}
ilo_budget output -min -50 {phy_wdata_o[299]}
ilo_budget output -min -50 {phy_wdata_o[300]}
ilo_budget output -min -50 {phy_wdata_o[301]}
ilo_budget output -min -50 {phy_wdata_o[302]}
ilo_budget output -min -50 {phy_wdata_o[303]}
ilo_budget output -min -50 {phy_wdata_o[304]}
ilo_budget output -min -50 {phy_wdata_o[305]}
ilo_budget output -min -50 {phy_wdata_o[306]}
ilo_budget output -min -50 {phy_wdata_o[307]}
ilo_budget output -min -50 {phy_wdata_o[308]}
ilo_budget output -min -50 {phy_wdata_o[309]}
ilo_budget output -min -50 {phy_wdata_o[310]}
ilo_budget output -min -50 {phy_wdata_o[311]}
ilo_budget output -min -50 {phy_wdata_o[312]}
ilo_budget output -min -50 {phy_wdata_o[313]}
ilo_budget output -min -50 {phy_wdata_o[314]}
ilo_budget output -min -50 {phy_wdata_o[315]}
ilo_budget output -min -50 {phy_wdata_o[316]}
ilo_budget output -min -50 {phy_wdata_o[317]}
ilo_budget output -min -50 {phy_wdata_o[318]}
ilo_budget output -min -50 {phy_wdata_o[319]}
ilo_budget output -min -50 {phy_wdata_o[320]}
ilo_budget output -min -50 {phy_wdata_o[321]}
ilo_budget output -min -50 {phy_wdata_o[322]}
ilo_budget output -min -50 {phy_wdata_o[323]}
ilo_budget output -min -50 {phy_wdata_o[324]}
ilo_budget output -min -50 {phy_wdata_o[325]}
ilo_budget output -min -50 {phy_wdata_o[326]}
ilo_budget output -min -50 {phy_wdata_o[327]}
ilo_budget output -min -50 {phy_wdata_o[328]}
ilo_budget output -min -50 {phy_wdata_o[329]}
ilo_budget output -min -50 {phy_wdata_o[330]}
ilo_budget output -min -50 {phy_wdata_o[331]}
ilo_budget output -min -50 {phy_wdata_o[332]}
ilo_budget output -min -50 {phy_wdata_o[333]}
ilo_budget output -min -50 {phy_wdata_o[334]}
ilo_budget output -min -50 {phy_wdata_o[335]}
ilo_budget output -min -50 {phy_wdata_o[336]}
ilo_budget output -min -50 {phy_wdata_o[337]}
ilo_budget output -min -50 {phy_wdata_o[338]}
ilo_budget output -min -50 {phy_wdata_o[339]}
ilo_budget output -min -50 {phy_wdata_o[340]}
ilo_budget output -min -50 {phy_wdata_o[341]}
ilo_budget output -min -50 {phy_wdata_o[342]}
ilo_budget output -min -50 {phy_wdata_o[343]}
ilo_budget output -min -50 {phy_wdata_o[344]}
ilo_budget output -min -50 {phy_wdata_o[345]}
ilo_budget output -min -50 {phy_wdata_o[346]}
ilo_budget output -min -50 {phy_wdata_o[347]}
ilo_budget output -min -50 {phy_wdata_o[348]}
ilo_budget output -min -50 {phy_wdata_o[349]}
ilo_budget output -min -50 {phy_wdata_o[350]}
ilo_budget output -min -50 {phy_wdata_o[351]}
ilo_budget output -min -50 {phy_wdata_o[352]}
ilo_budget output -min -50 {phy_wdata_o[353]}
ilo_budget output -min -50 {phy_wdata_o[354]}
ilo_budget output -min -50 {phy_wdata_o[355]}
ilo_budget output -min -50 {phy_wdata_o[356]}
ilo_budget output -min -50 {phy_wdata_o[357]}
ilo_budget output -min -50 {phy_wdata_o[358]}
ilo_budget output -min -50 {phy_wdata_o[359]}
ilo_budget output -min -50 {phy_wdata_o[360]}
ilo_budget output -min -50 {phy_wdata_o[361]}
ilo_budget output -min -50 {phy_wdata_o[362]}
ilo_budget output -min -50 {phy_wdata_o[363]}
ilo_budget output -min -50 {phy_wdata_o[364]}
ilo_budget output -min -50 {phy_wdata_o[365]}
ilo_budget output -min -50 {phy_wdata_o[366]}
ilo_budget output -min -50 {phy_wdata_o[367]}
ilo_budget output -min -50 {phy_wdata_o[368]}
ilo_budget output -min -50 {phy_wdata_o[369]}
ilo_budget output -min -50 {phy_wdata_o[370]}
ilo_budget output -min -50 {phy_wdata_o[371]}
ilo_budget output -min -50 {phy_wdata_o[372]}
ilo_budget output -min -50 {phy_wdata_o[373]}
ilo_budget output -min -50 {phy_wdata_o[374]}
ilo_budget output -min -50 {phy_wdata_o[375]}
ilo_budget output -min -50 {phy_wdata_o[376]}
ilo_budget output -min -50 {phy_wdata_o[377]}
ilo_budget output -min -50 {phy_wdata_o[378]}
ilo_budget output -min -50 {phy_wdata_o[379]}
ilo_budget output -min -50 {phy_wdata_o[380]}
ilo_budget output -min -50 {phy_wdata_o[381]}
ilo_budget output -min -50 {phy_wdata_o[382]}
ilo_budget output -min -50 {phy_wdata_o[383]}
ilo_budget output -min -50 {phy_wdata_o[384]}
ilo_budget output -min -50 {phy_wdata_o[385]}
ilo_budget output -min -50 {phy_wdata_o[386]}
ilo_budget output -min -50 {phy_wdata_o[387]}
ilo_budget output -min -50 {phy_wdata_o[388]}
ilo_budget output -min -50 {phy_wdata_o[389]}
ilo_budget output -min -50 {phy_wdata_o[390]}
ilo_budget output -min -50 {phy_wdata_o[391]}
ilo_budget output -min -50 {phy_wdata_o[392]}
ilo_budget output -min -50 {phy_wdata_o[393]}
ilo_budget output -min -50 {phy_wdata_o[394]}
ilo_budget output -min -50 {phy_wdata_o[395]}
ilo_budget output -min -50 {phy_wdata_o[396]}
ilo_budget output -min -50 {phy_wdata_o[397]}
ilo_budget output -min -50 {phy_wdata_o[398]}
ilo_budget output -min -50 {phy_wdata_o[399]}
ilo_budget output -min -50 {phy_wdata_o[400]}
ilo_budget output -min -50 {phy_wdata_o[401]}
ilo_budget output -min -50 {phy_wdata_o[402]}
ilo_budget output -min -50 {phy_wdata_o[403]}
ilo_budget output -min -50 {phy_wdata_o[404]}
ilo_budget output -min -50 {phy_wdata_o[405]}
ilo_budget output -min -50 {phy_wdata_o[406]}
ilo_budget output -min -50 {phy_wdata_o[407]}
ilo_budget output -min -50 {phy_wdata_o[408]}
ilo_budget output -min -50 {phy_wdata_o[409]}
ilo_budget output -min -50 {phy_wdata_o[410]}
ilo_budget output -min -50 {phy_wdata_o[411]}
ilo_budget output -min -50 {phy_wdata_o[412]}
ilo_budget output -min -50 {phy_wdata_o[413]}
ilo_budget output -min -50 {phy_wdata_o[414]}
ilo_budget output -min -50 {phy_wdata_o[415]}
ilo_budget output -min -50 {phy_wdata_o[416]}
ilo_budget output -min -50 {phy_wdata_o[417]}
ilo_budget output -min -50 {phy_wdata_o[418]}
ilo_budget output -min -50 {phy_wdata_o[419]}
ilo_budget output -min -50 {phy_wdata_o[420]}
ilo_budget output -min -50 {phy_wdata_o[421]}
ilo_budget output -min -50 {phy_wdata_o[422]}
ilo_budget output -min -50 {phy_wdata_o[423]}
ilo_budget output -min -50 {phy_wdata_o[424]}
ilo_budget output -min -50 {phy_wdata_o[425]}
ilo_budget output -min -50 {phy_wdata_o[426]}
ilo_budget output -min -50 {phy_wdata_o[427]}
ilo_budget output -min -50 {phy_wdata_o[428]}
ilo_budget output -min -50 {phy_wdata_o[429]}
ilo_budget output -min -50 {phy_wdata_o[430]}
ilo_budget output -min -50 {phy_wdata_o[431]}
ilo_budget output -min -50 {phy_wdata_o[432]}
ilo_budget output -min -50 {phy_wdata_o[433]}
ilo_budget output -min -50 {phy_wdata_o[434]}
ilo_budget output -min -50 {phy_wdata_o[435]}
ilo_budget output -min -50 {phy_wdata_o[436]}
ilo_budget output -min -50 {phy_wdata_o[437]}
ilo_budget output -min -50 {phy_wdata_o[438]}
ilo_budget output -min -50 {phy_wdata_o[439]}
ilo_budget output -min -50 {phy_wdata_o[440]}
ilo_budget output -min -50 {phy_wdata_o[441]}
ilo_budget output -min -50 {phy_wdata_o[442]}
ilo_budget output -min -50 {phy_wdata_o[443]}
ilo_budget output -min -50 {phy_wdata_o[444]}
ilo_budget output -min -50 {phy_wdata_o[445]}
ilo_budget output -min -50 {phy_wdata_o[446]}
ilo_budget output -min -50 {phy_wdata_o[447]}
ilo_budget output -min -50 {phy_wdata_o[448]}
ilo_budget output -min -50 {phy_wdata_o[449]}
ilo_budget output -min -50 {phy_wdata_o[450]}
ilo_budget output -min -50 {phy_wdata_o[451]}
ilo_budget output -min -50 {phy_wdata_o[452]}
ilo_budget output -min -50 {phy_wdata_o[453]}
ilo_budget output -min -50 {phy_wdata_o[454]}
ilo_budget output -min -50 {phy_wdata_o[455]}
ilo_budget output -min -50 {phy_wdata_o[456]}
ilo_budget output -min -50 {phy_wdata_o[457]}
ilo_budget output -min -50 {phy_wdata_o[458]}
ilo_budget output -min -50 {phy_wdata_o[459]}
ilo_budget output -min -50 {phy_wdata_o[460]}
ilo_budget output -min -50 {phy_wdata_o[461]}
ilo_budget output -min -50 {phy_wdata_o[462]}
ilo_budget output -min -50 {phy_wdata_o[463]}
ilo_budget output -min -50 {phy_wdata_o[464]}
ilo_budget output -min -50 {phy_wdata_o[465]}
ilo_budget output -min -50 {phy_wdata_o[466]}
ilo_budget output -min -50 {phy_wdata_o[467]}
ilo_budget output -min -50 {phy_wdata_o[468]}
ilo_budget output -min -50 {phy_wdata_o[469]}
ilo_budget output -min -50 {phy_wdata_o[470]}
ilo_budget output -min -50 {phy_wdata_o[471]}
ilo_budget output -min -50 {phy_wdata_o[472]}
ilo_budget output -min -50 {phy_wdata_o[473]}
ilo_budget output -min -50 {phy_wdata_o[474]}
ilo_budget output -min -50 {phy_wdata_o[475]}
ilo_budget output -min -50 {phy_wdata_o[476]}
ilo_budget output -min -50 {phy_wdata_o[477]}
ilo_budget output -min -50 {phy_wdata_o[478]}
ilo_budget output -min -50 {phy_wdata_o[479]}
ilo_budget output -min -50 {phy_wdata_o[480]}
ilo_budget output -min -50 {phy_wdata_o[481]}
ilo_budget output -min -50 {phy_wdata_o[482]}
ilo_budget output -min -50 {phy_wdata_o[483]}
ilo_budget output -min -50 {phy_wdata_o[484]}
ilo_budget output -min -50 {phy_wdata_o[485]}
ilo_budget output -min -50 {phy_wdata_o[486]}
ilo_budget output -min -50 {phy_wdata_o[487]}
ilo_budget output -min -50 {phy_wdata_o[488]}
ilo_budget output -min -50 {phy_wdata_o[489]}
ilo_budget output -min -50 {phy_wdata_o[490]}
ilo_budget output -min -50 {phy_wdata_o[491]}
ilo_budget output -min -50 {phy_wdata_o[492]}
ilo_budget output -min -50 {phy_wdata_o[493]}
ilo_budget output -min -50 {phy_wdata_o[494]}
ilo_budget output -min -50 {phy_wdata_o[495]}
ilo_budget output -min -50 {phy_wdata_o[496]}
ilo_budget output -min -50 {phy_wdata_o[497]}
ilo_budget output -min -50 {phy_wdata_o[498]}
ilo_budget output -min -50 {phy_wdata_o[499]}
ilo_budget output -min -50 {phy_wdata_o[500]}
ilo_budget output -min -50 {phy_wdata_o[501]}
ilo_budget output -min -50 {phy_wdata_o[502]}
ilo_budget output -min -50 {phy_wdata_o[503]}
ilo_budget output -min -50 {phy_wdata_o[504]}
ilo_budget output -min -50 {phy_wdata_o[505]}
ilo_budget output -min -50 {phy_wdata_o[506]}
ilo_budget output -min -50 {phy_wdata_o[507]}
ilo_budget output -min -50 {phy_wdata_o[508]}
ilo_budget output -min -50 {phy_wdata_o[509]}
ilo_budget output -min -50 {phy_wdata_o[510]}
ilo_budget output -min -50 {phy_wdata_o[511]}
ilo_budget output -min -50 {phy_wdata_o[512]}
ilo_budget output -min -50 {phy_wdata_o[513]}
ilo_budget output -min -50 {phy_wdata_o[514]}
ilo_budget output -min -50 {phy_wdata_o[515]}
ilo_budget output -min -50 {phy_wdata_o[516]}
ilo_budget output -min -50 {phy_wdata_o[517]}
ilo_budget output -min -50 {phy_wdata_o[518]}
ilo_budget output -min -50 {phy_wdata_o[519]}
ilo_budget output -min -50 {phy_wdata_o[520]}
ilo_budget output -min -50 {phy_wdata_o[521]}
ilo_budget output -min -50 {phy_wdata_o[522]}
ilo_budget output -min -50 {phy_wdata_o[523]}
ilo_budget output -min -50 {phy_wdata_o[524]}
ilo_budget output -min -50 {phy_wdata_o[525]}
ilo_budget output -min -50 {phy_wdata_o[526]}
ilo_budget output -min -50 {phy_wdata_o[527]}
ilo_budget output -min -50 {phy_wdata_o[528]}
ilo_budget output -min -50 {phy_wdata_o[529]}
ilo_budget output -min -50 {phy_wdata_o[530]}
ilo_budget output -min -50 {phy_wdata_o[531]}
ilo_budget output -min -50 {phy_wdata_o[532]}
ilo_budget output -min -50 {phy_wdata_o[533]}
ilo_budget output -min -50 {phy_wdata_o[534]}
ilo_budget output -min -50 {phy_wdata_o[535]}
ilo_budget output -min -50 {phy_wdata_o[536]}
ilo_budget output -min -50 {phy_wdata_o[537]}
ilo_budget output -min -50 {phy_wdata_o[538]}
ilo_budget output -min -50 {phy_wdata_o[539]}
ilo_budget output -min -50 {phy_wdata_o[540]}
ilo_budget output -min -50 {phy_wdata_o[541]}
ilo_budget output -min -50 {phy_wdata_o[542]}
ilo_budget output -min -50 {phy_wdata_o[543]}
ilo_budget output -min -50 {phy_wdata_o[544]}
ilo_budget output -min -50 {phy_wdata_o[545]}
ilo_budget output -min -50 {phy_wdata_o[546]}
ilo_budget output -min -50 {phy_wdata_o[547]}
ilo_budget output -min -50 {phy_wdata_o[548]}
ilo_budget output -min -50 {phy_wdata_o[549]}
ilo_budget output -min -50 {phy_wdata_o[550]}
ilo_budget output -min -50 {phy_wdata_o[551]}
ilo_budget output -min -50 {phy_wdata_o[552]}
ilo_budget output -min -50 {phy_wdata_o[553]}
ilo_budget output -min -50 {phy_wdata_o[554]}
ilo_budget output -min -50 {phy_wdata_o[555]}
ilo_budget output -min -50 {phy_wdata_o[556]}
ilo_budget output -min -50 {phy_wdata_o[557]}
ilo_budget output -min -50 {phy_wdata_o[558]}
ilo_budget output -min -50 {phy_wdata_o[559]}
ilo_budget output -min -50 {phy_wdata_o[560]}
ilo_budget output -min -50 {phy_wdata_o[561]}
ilo_budget output -min -50 {phy_wdata_o[562]}
ilo_budget output -min -50 {phy_wdata_o[563]}
ilo_budget output -min -50 {phy_wdata_o[564]}
ilo_budget output -min -50 {phy_wdata_o[565]}
ilo_budget output -min -50 {phy_wdata_o[566]}
ilo_budget output -min -50 {phy_wdata_o[567]}
ilo_budget output -min -50 {phy_wdata_o[568]}
ilo_budget output -min -50 {phy_wdata_o[569]}
ilo_budget output -min -50 {phy_wdata_o[570]}
ilo_budget output -min -50 {phy_wdata_o[571]}
ilo_budget output -min -50 {phy_wdata_o[572]}
ilo_budget output -min -50 {phy_wdata_o[573]}
ilo_budget output -min -50 {phy_wdata_o[574]}
ilo_budget output -min -50 {phy_wdata_o[575]}
ilo_budget output -min -50 {phy_wdata_o[576]}
ilo_budget output -min -50 {phy_wdata_o[577]}
ilo_budget output -min -50 {phy_wdata_o[578]}
ilo_budget output -min -50 {phy_wdata_o[579]}
ilo_budget output -min -50 {phy_wdata_o[580]}
ilo_budget output -min -30 {wr_pick_hold_o}
