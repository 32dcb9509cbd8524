# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -min port budgets of ilo_phy_seq from the whole small build, 0 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {phy_alert_i[0]}
ilo_untimed input {phy_alert_i[1]}
ilo_untimed input {phy_cmd_i[0]}
ilo_untimed input {phy_cmd_i[1]}
ilo_untimed input {phy_cmd_i[2]}
ilo_untimed input {phy_cmd_i[3]}
ilo_untimed input {phy_cmd_i[4]}
ilo_untimed input {phy_cmd_i[5]}
ilo_untimed input {phy_cmd_i[6]}
ilo_untimed input {phy_cmd_i[7]}
ilo_untimed input {phy_cmd_i[8]}
ilo_untimed input {phy_cmd_i[9]}
ilo_untimed input {phy_cmd_i[10]}
ilo_untimed input {phy_cmd_i[11]}
ilo_untimed input {phy_cmd_i[12]}
ilo_untimed input {phy_cmd_i[13]}
ilo_untimed input {phy_cmd_i[14]}
ilo_untimed input {phy_cmd_i[15]}
ilo_untimed input {phy_cmd_i[16]}
ilo_untimed input {phy_cmd_i[17]}
ilo_untimed input {phy_cmd_i[18]}
ilo_untimed input {phy_cmd_i[19]}
ilo_untimed input {phy_cmd_i[20]}
ilo_untimed input {phy_cmd_i[21]}
ilo_untimed input {phy_cmd_i[22]}
ilo_untimed input {phy_cmd_i[23]}
ilo_untimed input {phy_cmd_i[24]}
ilo_untimed input {phy_cmd_i[25]}
ilo_untimed input {phy_cmd_i[26]}
ilo_untimed input {phy_cmd_i[27]}
ilo_untimed input {phy_cmd_i[28]}
ilo_untimed input {phy_cmd_i[29]}
ilo_untimed input {phy_cmd_i[30]}
ilo_untimed input {phy_cmd_i[31]}
ilo_untimed input {phy_cmd_i[43]}
ilo_untimed input {phy_cmd_i[44]}
ilo_untimed input {phy_cmd_i[45]}
ilo_untimed input {phy_cmd_i[46]}
ilo_untimed input {phy_cmd_i[47]}
ilo_untimed input {phy_cmd_i[48]}
ilo_untimed input {phy_cmd_i[49]}
ilo_untimed input {phy_cmd_i[50]}
ilo_untimed input {phy_cmd_i[51]}
ilo_untimed input {phy_cmd_i[52]}
ilo_untimed input {phy_cmd_i[53]}
ilo_untimed input {phy_cmd_i[54]}
ilo_untimed input {phy_cmd_i[55]}
ilo_untimed input {phy_cmd_i[56]}
ilo_untimed input {phy_cmd_i[57]}
ilo_untimed input {phy_cmd_i[58]}
ilo_untimed input {phy_cmd_i[59]}
ilo_untimed input {phy_cmd_i[60]}
ilo_untimed input {phy_cmd_i[61]}
ilo_untimed input {phy_cmd_i[62]}
ilo_untimed input {phy_cmd_i[63]}
ilo_untimed input {phy_cmd_i[64]}
ilo_untimed input {phy_cmd_i[65]}
ilo_untimed input {phy_cmd_i[66]}
ilo_untimed input {phy_cmd_i[67]}
ilo_untimed input {phy_cmd_i[68]}
ilo_untimed input {phy_cmd_i[69]}
ilo_untimed input {phy_cmd_i[70]}
ilo_untimed input {phy_cmd_i[71]}
ilo_untimed input {phy_cmd_i[72]}
ilo_untimed input {phy_cmd_i[73]}
ilo_untimed input {phy_cmd_i[74]}
ilo_untimed input {phy_cmd_i[75]}
ilo_untimed input {phy_cmd_i[76]}
ilo_untimed input {phy_cmd_i[77]}
ilo_untimed input {phy_cmd_i[78]}
ilo_untimed input {phy_cmd_i[79]}
ilo_untimed input {phy_cmd_i[80]}
ilo_untimed input {phy_cmd_i[81]}
ilo_untimed input {phy_cmd_i[82]}
ilo_untimed input {phy_cmd_i[83]}
ilo_untimed input {phy_cmd_i[84]}
ilo_untimed input {phy_cmd_i[85]}
ilo_untimed input {phy_cmd_i[86]}
ilo_untimed input {phy_cmd_i[87]}
ilo_untimed input {phy_cmd_i[88]}
ilo_untimed input {phy_cmd_i[89]}
ilo_untimed input {phy_cmd_i[90]}
ilo_untimed input {phy_cmd_i[91]}
ilo_untimed input {phy_cmd_i[92]}
ilo_untimed input {phy_cmd_i[93]}
ilo_untimed input {phy_cmd_i[94]}
ilo_untimed input {phy_cmd_i[95]}
ilo_untimed input {phy_cmd_i[96]}
ilo_untimed input {phy_cmd_i[97]}
ilo_untimed input {phy_cmd_i[98]}
ilo_untimed input {phy_cmd_i[99]}
ilo_untimed input {phy_cmd_i[100]}
ilo_untimed input {phy_cmd_i[101]}
ilo_untimed input {phy_cmd_i[102]}
ilo_untimed input {phy_cmd_i[103]}
ilo_untimed input {phy_cmd_i[104]}
ilo_untimed input {phy_cmd_i[105]}
ilo_untimed input {phy_cmd_i[106]}
ilo_untimed input {phy_cmd_i[107]}
ilo_untimed input {phy_cmd_i[108]}
ilo_untimed input {phy_cmd_i[109]}
ilo_untimed input {phy_cmd_i[110]}
ilo_untimed input {phy_cmd_i[111]}
ilo_untimed input {phy_cmd_i[112]}
ilo_untimed input {phy_cmd_i[113]}
ilo_untimed input {phy_cmd_i[114]}
ilo_untimed input {phy_cmd_i[115]}
ilo_untimed input {phy_cmd_i[116]}
ilo_untimed input {phy_cmd_i[117]}
ilo_untimed input {phy_cmd_i[118]}
ilo_untimed input {phy_cmd_i[119]}
ilo_untimed input {phy_cmd_i[120]}
ilo_untimed input {phy_cmd_i[121]}
ilo_untimed input {phy_cmd_i[122]}
ilo_untimed input {phy_cmd_i[123]}
ilo_untimed input {phy_cmd_i[129]}
ilo_untimed input {phy_cmd_i[130]}
ilo_untimed input {phy_cmd_i[131]}
ilo_untimed input {phy_cmd_i[132]}
ilo_untimed input {phy_cmd_i[133]}
ilo_untimed input {phy_cmd_i[134]}
ilo_untimed input {phy_cmd_i[135]}
ilo_untimed input {phy_cmd_i[136]}
ilo_untimed input {phy_cmd_i[137]}
ilo_untimed input {phy_cmd_i[138]}
ilo_untimed input {phy_cmd_i[139]}
ilo_untimed input {phy_cmd_i[140]}
ilo_untimed input {phy_cmd_i[141]}
ilo_untimed input {phy_cmd_i[142]}
ilo_untimed input {phy_cmd_i[143]}
ilo_untimed input {phy_cmd_i[144]}
ilo_untimed input {phy_cmd_i[145]}
ilo_untimed input {phy_cmd_i[146]}
ilo_untimed input {phy_cmd_i[147]}
ilo_untimed input {phy_cmd_i[148]}
ilo_untimed input {phy_cmd_i[149]}
ilo_untimed input {phy_cmd_i[150]}
ilo_untimed input {phy_cmd_i[151]}
ilo_untimed input {phy_cmd_i[152]}
ilo_untimed input {phy_cmd_i[153]}
ilo_untimed input {phy_cmd_i[154]}
ilo_untimed input {phy_cmd_i[155]}
ilo_untimed input {phy_cmd_i[156]}
ilo_untimed input {phy_cmd_i[157]}
ilo_untimed input {phy_cmd_i[158]}
ilo_untimed input {phy_cmd_i[159]}
ilo_untimed input {phy_cmd_i[160]}
ilo_untimed input {phy_cmd_i[161]}
ilo_untimed input {phy_cmd_i[162]}
ilo_untimed input {phy_cmd_i[163]}
ilo_untimed input {phy_cmd_i[164]}
ilo_untimed input {phy_cmd_i[165]}
ilo_untimed input {phy_cmd_i[166]}
ilo_untimed input {phy_cmd_i[167]}
ilo_untimed input {phy_cmd_i[168]}
ilo_untimed input {phy_cmd_i[169]}
ilo_untimed input {phy_cmd_i[170]}
ilo_untimed input {phy_cmd_i[171]}
ilo_untimed input {sched_cfg_i[0]}
ilo_untimed input {sched_cfg_i[1]}
ilo_untimed input {sched_cfg_i[2]}
ilo_untimed input {sched_cfg_i[3]}
ilo_untimed input {sched_cfg_i[4]}
ilo_untimed input {sched_cfg_i[5]}
ilo_untimed input {sched_cfg_i[6]}
ilo_untimed input {sched_cfg_i[7]}
ilo_untimed input {sched_cfg_i[8]}
ilo_untimed input {sched_cfg_i[9]}
ilo_untimed input {sched_cfg_i[10]}
ilo_untimed input {sched_cfg_i[11]}
ilo_untimed input {sched_cfg_i[12]}
ilo_untimed input {sched_cfg_i[13]}
ilo_untimed input {sched_cfg_i[14]}
ilo_untimed input {sched_cfg_i[15]}
ilo_untimed input {sched_cfg_i[16]}
ilo_untimed input {sched_cfg_i[17]}
ilo_untimed input {sched_cfg_i[18]}
ilo_untimed input {sched_cfg_i[19]}
ilo_untimed input {sched_cfg_i[20]}
ilo_untimed input {sched_cfg_i[21]}
ilo_untimed input {sched_cfg_i[22]}
ilo_untimed input {sched_cfg_i[23]}
ilo_untimed input {sched_cfg_i[24]}
ilo_untimed input {sched_cfg_i[25]}
ilo_untimed input {sched_cfg_i[26]}
ilo_untimed input {sched_cfg_i[27]}
ilo_untimed input {sched_cfg_i[28]}
ilo_untimed input {sched_cfg_i[29]}
ilo_untimed input {sched_cfg_i[30]}
ilo_untimed input {sched_cfg_i[31]}
ilo_untimed input {sched_cfg_i[32]}
ilo_untimed input {sched_cfg_i[33]}
ilo_untimed input {sched_cfg_i[34]}
ilo_untimed input {sched_cfg_i[35]}
ilo_untimed input {sched_cfg_i[36]}
ilo_untimed input {sched_cfg_i[37]}
ilo_untimed input {sched_cfg_i[38]}
ilo_untimed input {sched_cfg_i[39]}
ilo_untimed input {sched_cfg_i[40]}
ilo_untimed input {sched_cfg_i[41]}
ilo_untimed input {sched_cfg_i[42]}
ilo_untimed input {sched_cfg_i[43]}
ilo_untimed input {sched_cfg_i[44]}
ilo_untimed input {sched_cfg_i[45]}
ilo_untimed input {sched_cfg_i[46]}
ilo_untimed input {sched_cfg_i[47]}
ilo_untimed input {sched_cfg_i[48]}
ilo_untimed input {sched_cfg_i[49]}
ilo_untimed input {sched_cfg_i[50]}
ilo_untimed input {sched_cfg_i[51]}
ilo_untimed input {sched_cfg_i[52]}
ilo_untimed input {sched_cfg_i[53]}
ilo_untimed input {sched_cfg_i[54]}
ilo_untimed input {sched_cfg_i[55]}
ilo_untimed input {sched_cfg_i[56]}
ilo_untimed input {sched_cfg_i[61]}
ilo_untimed input {sched_cfg_i[62]}
ilo_untimed input {sched_cfg_i[63]}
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
ilo_untimed output {seq_cmd_o[0]}
ilo_untimed output {seq_cmd_o[13]}
ilo_untimed output {seq_cmd_o[14]}
ilo_untimed output {seq_cmd_o[15]}
ilo_untimed output {seq_cmd_o[16]}
ilo_untimed output {seq_cmd_o[17]}
ilo_untimed output {seq_cmd_o[18]}
ilo_untimed output {seq_cmd_o[19]}
ilo_untimed output {seq_cmd_o[20]}
ilo_untimed output {seq_cmd_o[21]}
ilo_untimed output {seq_cmd_o[22]}
ilo_untimed output {seq_cmd_o[23]}
ilo_untimed output {seq_cmd_o[24]}
ilo_untimed output {seq_cmd_o[25]}
ilo_untimed output {seq_cmd_o[26]}
ilo_untimed output {seq_cmd_o[27]}
ilo_untimed output {seq_cmd_o[28]}
ilo_untimed output {seq_cmd_o[29]}
ilo_untimed output {seq_cmd_o[30]}
ilo_untimed output {seq_cmd_o[31]}
ilo_untimed output {seq_cmd_o[32]}
ilo_untimed output {seq_cmd_o[33]}
ilo_untimed output {seq_cmd_o[34]}
ilo_untimed output {seq_cmd_o[35]}
ilo_untimed output {seq_cmd_o[36]}
ilo_untimed output {seq_cmd_o[37]}
ilo_budget input -min 5 {mr_table_i[0]}
ilo_budget input -min -5 {mr_table_i[1]}
ilo_budget input -min 5 {mr_table_i[2]}
ilo_budget input -min 5 {mr_table_i[3]}
ilo_budget input -min 5 {mr_table_i[4]}
ilo_budget input -min 0 {mr_table_i[5]}
ilo_budget input -min 5 {mr_table_i[6]}
ilo_budget input -min 0 {mr_table_i[7]}
ilo_budget input -min 5 {mr_table_i[8]}
ilo_budget input -min -5 {mr_table_i[9]}
ilo_budget input -min 5 {mr_table_i[10]}
ilo_budget input -min 5 {mr_table_i[11]}
ilo_budget input -min 5 {mr_table_i[12]}
ilo_budget input -min 0 {mr_table_i[13]}
ilo_budget input -min 5 {mr_table_i[14]}
ilo_budget input -min 0 {mr_table_i[15]}
ilo_budget input -min 5 {mr_table_i[16]}
ilo_budget input -min 0 {mr_table_i[17]}
ilo_budget input -min 0 {mr_table_i[18]}
ilo_budget input -min 0 {mr_table_i[19]}
ilo_budget input -min 5 {mr_table_i[20]}
ilo_budget input -min 0 {mr_table_i[21]}
ilo_budget input -min 5 {mr_table_i[22]}
ilo_budget input -min 0 {mr_table_i[23]}
ilo_budget input -min 5 {mr_table_i[24]}
ilo_budget input -min -5 {mr_table_i[25]}
ilo_budget input -min 5 {mr_table_i[26]}
ilo_budget input -min 5 {mr_table_i[27]}
ilo_budget input -min 5 {mr_table_i[28]}
ilo_budget input -min -5 {mr_table_i[29]}
ilo_budget input -min 5 {mr_table_i[30]}
ilo_budget input -min 0 {mr_table_i[31]}
ilo_budget input -min 5 {mr_table_i[32]}
ilo_budget input -min -5 {mr_table_i[33]}
ilo_budget input -min 5 {mr_table_i[34]}
ilo_budget input -min 5 {mr_table_i[35]}
ilo_budget input -min 5 {mr_table_i[36]}
ilo_budget input -min 0 {mr_table_i[37]}
ilo_budget input -min 5 {mr_table_i[38]}
ilo_budget input -min 0 {mr_table_i[39]}
ilo_budget input -min 5 {mr_table_i[40]}
ilo_budget input -min -5 {mr_table_i[41]}
ilo_budget input -min 5 {mr_table_i[42]}
ilo_budget input -min 5 {mr_table_i[43]}
ilo_budget input -min 5 {mr_table_i[44]}
ilo_budget input -min 0 {mr_table_i[45]}
ilo_budget input -min 5 {mr_table_i[46]}
ilo_budget input -min 0 {mr_table_i[47]}
ilo_budget input -min 5 {mr_table_i[48]}
ilo_budget input -min 0 {mr_table_i[49]}
ilo_budget input -min 0 {mr_table_i[50]}
ilo_budget input -min 5 {mr_table_i[51]}
ilo_budget input -min 0 {mr_table_i[52]}
ilo_budget input -min 0 {mr_table_i[53]}
ilo_budget input -min 5 {mr_table_i[54]}
ilo_budget input -min 0 {mr_table_i[55]}
ilo_budget input -min 5 {mr_table_i[56]}
ilo_budget input -min 0 {mr_table_i[57]}
ilo_budget input -min 5 {mr_table_i[58]}
ilo_budget input -min 5 {mr_table_i[59]}
ilo_budget input -min 5 {mr_table_i[60]}
ilo_budget input -min 0 {mr_table_i[61]}
ilo_budget input -min 5 {mr_table_i[62]}
ilo_budget input -min 0 {mr_table_i[63]}
ilo_budget input -min 5 {mr_table_i[64]}
ilo_budget input -min -5 {mr_table_i[65]}
ilo_budget input -min 5 {mr_table_i[66]}
ilo_budget input -min 5 {mr_table_i[67]}
ilo_budget input -min 5 {mr_table_i[68]}
ilo_budget input -min 0 {mr_table_i[69]}
ilo_budget input -min 5 {mr_table_i[70]}
ilo_budget input -min 0 {mr_table_i[71]}
ilo_budget input -min 5 {mr_table_i[72]}
ilo_budget input -min 0 {mr_table_i[73]}
ilo_budget input -min 5 {mr_table_i[74]}
ilo_budget input -min 5 {mr_table_i[75]}
ilo_budget input -min 5 {mr_table_i[76]}
ilo_budget input -min 0 {mr_table_i[77]}
ilo_budget input -min 5 {mr_table_i[78]}
ilo_budget input -min 0 {mr_table_i[79]}
ilo_budget input -min 5 {mr_table_i[80]}
ilo_budget input -min 0 {mr_table_i[81]}
ilo_budget input -min 5 {mr_table_i[82]}
ilo_budget input -min 5 {mr_table_i[83]}
ilo_budget input -min 5 {mr_table_i[84]}
ilo_budget input -min 0 {mr_table_i[85]}
ilo_budget input -min 5 {mr_table_i[86]}
ilo_budget input -min 0 {mr_table_i[87]}
ilo_budget input -min 5 {mr_table_i[88]}
ilo_budget input -min 0 {mr_table_i[89]}
ilo_budget input -min 5 {mr_table_i[90]}
ilo_budget input -min 5 {mr_table_i[91]}
ilo_budget input -min 5 {mr_table_i[92]}
ilo_budget input -min 0 {mr_table_i[93]}
ilo_budget input -min 5 {mr_table_i[94]}
ilo_budget input -min 0 {mr_table_i[95]}
ilo_budget input -min 5 {mr_table_i[96]}
ilo_budget input -min -5 {mr_table_i[97]}
ilo_budget input -min 5 {mr_table_i[98]}
ilo_budget input -min 5 {mr_table_i[99]}
ilo_budget input -min 5 {mr_table_i[100]}
ilo_budget input -min 0 {mr_table_i[101]}
ilo_budget input -min 5 {mr_table_i[102]}
ilo_budget input -min 0 {mr_table_i[103]}
ilo_budget input -min 5 {mr_table_i[104]}
ilo_budget input -min -5 {mr_table_i[105]}
ilo_budget input -min 5 {mr_table_i[106]}
ilo_budget input -min 5 {mr_table_i[107]}
ilo_budget input -min 5 {mr_table_i[108]}
ilo_budget input -min 0 {mr_table_i[109]}
ilo_budget input -min 5 {mr_table_i[110]}
ilo_budget input -min 0 {mr_table_i[111]}
ilo_budget input -min 5 {mr_table_i[112]}
ilo_budget input -min 0 {mr_table_i[113]}
ilo_budget input -min 0 {mr_table_i[114]}
ilo_budget input -min 0 {mr_table_i[115]}
ilo_budget input -min 5 {mr_table_i[116]}
ilo_budget input -min 0 {mr_table_i[117]}
ilo_budget input -min 5 {mr_table_i[118]}
ilo_budget input -min 0 {mr_table_i[119]}
ilo_budget input -min 5 {mr_table_i[120]}
ilo_budget input -min 0 {mr_table_i[121]}
ilo_budget input -min 5 {mr_table_i[122]}
ilo_budget input -min 5 {mr_table_i[123]}
ilo_budget input -min 5 {mr_table_i[124]}
ilo_budget input -min 0 {mr_table_i[125]}
ilo_budget input -min 5 {mr_table_i[126]}
ilo_budget input -min 0 {mr_table_i[127]}
ilo_budget input -min 25 {mrw_addr_i[0]}
ilo_budget input -min 30 {mrw_addr_i[1]}
ilo_budget input -min 20 {mrw_addr_i[2]}
ilo_budget input -min 20 {mrw_addr_i[3]}
ilo_budget input -min 30 {mrw_data_i[0]}
ilo_budget input -min 20 {mrw_data_i[1]}
ilo_budget input -min 25 {mrw_data_i[2]}
ilo_budget input -min 30 {mrw_data_i[3]}
ilo_budget input -min 25 {mrw_data_i[4]}
ilo_budget input -min 20 {mrw_data_i[5]}
ilo_budget input -min 25 {mrw_data_i[6]}
ilo_budget input -min 20 {mrw_data_i[7]}
ilo_budget input -min 0 {mrw_pc_mask_i}
ilo_budget input -min 15 {mrw_req_i}
ilo_budget input -min 100 {phy_alert_i[2]}
ilo_budget input -min -5 {phy_cmd_i[32]}
ilo_budget input -min -10 {phy_cmd_i[33]}
ilo_budget input -min -5 {phy_cmd_i[34]}
ilo_budget input -min -10 {phy_cmd_i[35]}
ilo_budget input -min -15 {phy_cmd_i[36]}
ilo_budget input -min -15 {phy_cmd_i[37]}
ilo_budget input -min -10 {phy_cmd_i[38]}
ilo_budget input -min 5 {phy_cmd_i[39]}
ilo_budget input -min -10 {phy_cmd_i[40]}
ilo_budget input -min -10 {phy_cmd_i[41]}
ilo_budget input -min -10 {phy_cmd_i[42]}
ilo_budget input -min 40 {phy_cmd_i[124]}
ilo_budget input -min 35 {phy_cmd_i[125]}
ilo_budget input -min 35 {phy_cmd_i[126]}
ilo_budget input -min 35 {phy_cmd_i[127]}
ilo_budget input -min 40 {phy_cmd_i[128]}
ilo_budget input -min 100 {phy_init_done_i}
ilo_budget input -min 100 {phy_train_ack_i}
ilo_budget input -min 50 {rd_data_valid_i}
ilo_budget input -min 35 {ref_owed_i}
ilo_budget input -min 15 {sched_cfg_i[57]}
ilo_budget input -min 20 {sched_cfg_i[58]}
ilo_budget input -min 20 {sched_cfg_i[59]}
ilo_budget input -min 10 {sched_cfg_i[60]}
ilo_budget input -min 30 {seq_gnt_i}
ilo_budget input -min 5 {settle_cycles_i[0]}
ilo_budget input -min 5 {settle_cycles_i[1]}
ilo_budget input -min 5 {settle_cycles_i[2]}
ilo_budget input -min 15 {settle_cycles_i[3]}
ilo_budget input -min 10 {settle_cycles_i[4]}
ilo_budget input -min 5 {settle_cycles_i[5]}
ilo_budget input -min 15 {settle_cycles_i[6]}
ilo_budget input -min 10 {settle_cycles_i[7]}
ilo_budget input -min 5 {settle_cycles_i[8]}
ilo_budget input -min 10 {settle_cycles_i[9]}
ilo_budget input -min 10 {settle_cycles_i[10]}
ilo_budget input -min 20 {settle_cycles_i[11]}
ilo_budget input -min 10 {settle_cycles_i[12]}
ilo_budget input -min 20 {settle_cycles_i[13]}
ilo_budget input -min 20 {settle_cycles_i[14]}
ilo_budget input -min 5 {settle_cycles_i[15]}
ilo_budget input -min 15 {timing_i[0]}
ilo_budget input -min 0 {timing_i[1]}
ilo_budget input -min 5 {timing_i[2]}
ilo_budget input -min 0 {timing_i[18]}
ilo_budget input -min 5 {timing_i[19]}
ilo_budget input -min 10 {timing_i[20]}
ilo_budget input -min 5 {timing_i[21]}
ilo_budget input -min 15 {timing_i[22]}
ilo_budget input -min 5 {timing_i[23]}
ilo_budget input -min 10 {timing_i[24]}
ilo_budget input -min 10 {timing_i[25]}
ilo_budget input -min 10 {timing_i[26]}
ilo_budget input -min 15 {timing_i[27]}
ilo_budget input -min 10 {timing_i[28]}
ilo_budget input -min 5 {timing_i[29]}
ilo_budget input -min 5 {timing_i[30]}
ilo_budget input -min 5 {timing_i[31]}
ilo_budget input -min 5 {timing_i[32]}
ilo_budget input -min 15 {timing_i[33]}
ilo_budget input -min 20 {timing_i[34]}
ilo_budget input -min 20 {timing_i[35]}
ilo_budget input -min 25 {timing_i[36]}
ilo_budget input -min 20 {timing_i[37]}
ilo_budget input -min 20 {timing_i[38]}
ilo_budget input -min 10 {train_req_i}
ilo_budget output -min -40 {align_fail_o}
ilo_budget output -min -60 {busy_o}
ilo_budget output -min -50 {init_done_o}
ilo_budget output -min -40 {issue_hold_o}
ilo_budget output -min -30 {mrw_done_o}
ilo_budget output -min -30 {pc_cleared_o}
ilo_budget output -min -35 {pc_refresh_on_o}
ilo_budget output -min -50 {phy_init_start_o}
ilo_budget output -min -50 {phy_train_req_o}
ilo_budget output -min -25 {rd_delay_o[0]}
ilo_budget output -min -25 {rd_delay_o[1]}
ilo_budget output -min -25 {rd_delay_o[2]}
ilo_budget output -min -20 {rd_delay_valid_o}
ilo_budget output -min -15 {ref_hold_o}
ilo_budget output -min -40 {seq_busy_o}
ilo_budget output -min -25 {seq_cmd_o[1]}
ilo_budget output -min -25 {seq_cmd_o[2]}
ilo_budget output -min -35 {seq_cmd_o[3]}
ilo_budget output -min -35 {seq_cmd_o[4]}
ilo_budget output -min -35 {seq_cmd_o[5]}
ilo_budget output -min -25 {seq_cmd_o[6]}
ilo_budget output -min -35 {seq_cmd_o[7]}
ilo_budget output -min -25 {seq_cmd_o[8]}
ilo_budget output -min -20 {seq_cmd_o[9]}
ilo_budget output -min -25 {seq_cmd_o[10]}
ilo_budget output -min -25 {seq_cmd_o[11]}
ilo_budget output -min -20 {seq_cmd_o[12]}
ilo_budget output -min -55 {seq_cmd_o[38]}
ilo_budget output -min -40 {seq_cmd_o[39]}
ilo_budget output -min -55 {seq_cmd_o[40]}
ilo_budget output -min -45 {seq_cmd_o[41]}
ilo_budget output -min 15 {seq_cmd_o[42]}
ilo_budget output -min -45 {seq_timeout_o}
ilo_budget output -min -60 {seq_valid_o}
ilo_budget output -min -30 {train_busy_o}
ilo_budget output -min -10 {train_done_o}
ilo_budget output -min -10 {train_timeout_o}
