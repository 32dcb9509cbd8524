# Written by syn/check_budgets.py for make pnr-budgets. Do not edit.
# -min port budgets of ilo_refresh from the whole small build, 0 ps guard toward the tight side on a 5 ps grid
ilo_untimed input {owed_back_i[0]}
ilo_untimed input {owed_back_i[1]}
ilo_untimed input {owed_back_i[2]}
ilo_untimed input {owed_back_i[3]}
ilo_untimed input {owed_back_i[4]}
ilo_untimed input {owed_back_i[5]}
ilo_untimed input {owed_back_i[6]}
ilo_untimed input {owed_back_i[7]}
ilo_untimed input {owed_back_i[8]}
ilo_untimed input {owed_back_i[9]}
ilo_untimed input {owed_back_i[10]}
ilo_untimed input {owed_back_i[11]}
ilo_untimed input {owed_back_i[12]}
ilo_untimed input {owed_back_i[13]}
ilo_untimed input {owed_back_i[14]}
ilo_untimed input {owed_back_i[15]}
ilo_untimed input {owed_back_i[16]}
ilo_untimed input {owed_back_i[17]}
ilo_untimed input {owed_back_i[18]}
ilo_untimed input {owed_back_i[19]}
ilo_untimed input {owed_back_i[20]}
ilo_untimed input {owed_back_i[21]}
ilo_untimed input {owed_back_i[22]}
ilo_untimed input {owed_back_i[23]}
ilo_untimed input {owed_back_i[24]}
ilo_untimed input {owed_back_i[25]}
ilo_untimed input {owed_back_i[26]}
ilo_untimed input {owed_back_i[27]}
ilo_untimed input {owed_back_i[28]}
ilo_untimed input {owed_back_i[29]}
ilo_untimed input {owed_back_i[30]}
ilo_untimed input {owed_back_i[31]}
ilo_untimed input {owed_back_i[36]}
ilo_untimed input {owed_back_i[37]}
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
ilo_untimed input {sched_cfg_i[63]}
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
ilo_untimed input {slots_i[77]}
ilo_untimed input {slots_i[78]}
ilo_untimed input {slots_i[79]}
ilo_untimed input {slots_i[80]}
ilo_untimed input {slots_i[81]}
ilo_untimed input {slots_i[82]}
ilo_untimed input {slots_i[83]}
ilo_untimed input {slots_i[84]}
ilo_untimed input {slots_i[85]}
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
ilo_untimed input {slots_i[120]}
ilo_untimed input {slots_i[121]}
ilo_untimed input {slots_i[122]}
ilo_untimed input {slots_i[123]}
ilo_untimed input {slots_i[124]}
ilo_untimed input {slots_i[125]}
ilo_untimed input {slots_i[126]}
ilo_untimed input {slots_i[127]}
ilo_untimed input {slots_i[128]}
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
ilo_untimed output {ref_cmd_o[0]}
ilo_untimed output {ref_cmd_o[1]}
ilo_untimed output {ref_cmd_o[2]}
ilo_untimed output {ref_cmd_o[3]}
ilo_untimed output {ref_cmd_o[4]}
ilo_untimed output {ref_cmd_o[5]}
ilo_untimed output {ref_cmd_o[6]}
ilo_untimed output {ref_cmd_o[7]}
ilo_untimed output {ref_cmd_o[8]}
ilo_untimed output {ref_cmd_o[9]}
ilo_untimed output {ref_cmd_o[10]}
ilo_untimed output {ref_cmd_o[11]}
ilo_untimed output {ref_cmd_o[12]}
ilo_untimed output {ref_cmd_o[13]}
ilo_untimed output {ref_cmd_o[14]}
ilo_untimed output {ref_cmd_o[15]}
ilo_untimed output {ref_cmd_o[16]}
ilo_untimed output {ref_cmd_o[17]}
ilo_untimed output {ref_cmd_o[18]}
ilo_untimed output {ref_cmd_o[19]}
ilo_untimed output {ref_cmd_o[20]}
ilo_untimed output {ref_cmd_o[21]}
ilo_untimed output {ref_cmd_o[22]}
ilo_untimed output {ref_cmd_o[23]}
ilo_untimed output {ref_cmd_o[24]}
ilo_untimed output {ref_cmd_o[25]}
ilo_untimed output {ref_cmd_o[26]}
ilo_untimed output {ref_cmd_o[27]}
ilo_untimed output {ref_cmd_o[28]}
ilo_untimed output {ref_cmd_o[29]}
ilo_untimed output {ref_cmd_o[30]}
ilo_untimed output {ref_cmd_o[31]}
ilo_untimed output {ref_cmd_o[36]}
ilo_untimed output {ref_cmd_o[37]}
ilo_untimed output {ref_cmd_o[41]}
ilo_untimed output {ref_cmd_o[42]}
ilo_untimed output {ref_pre_o[0]}
ilo_untimed output {ref_pre_o[1]}
ilo_untimed output {ref_pre_o[2]}
ilo_untimed output {ref_pre_o[3]}
ilo_untimed output {ref_pre_o[4]}
ilo_untimed output {ref_pre_o[5]}
ilo_untimed output {ref_pre_o[6]}
ilo_untimed output {ref_pre_o[7]}
ilo_untimed output {ref_pre_o[8]}
ilo_untimed output {ref_pre_o[9]}
ilo_untimed output {ref_pre_o[10]}
ilo_untimed output {ref_pre_o[11]}
ilo_untimed output {ref_pre_o[12]}
ilo_untimed output {ref_pre_o[13]}
ilo_untimed output {ref_pre_o[14]}
ilo_untimed output {ref_pre_o[15]}
ilo_untimed output {ref_pre_o[16]}
ilo_untimed output {ref_pre_o[17]}
ilo_untimed output {ref_pre_o[18]}
ilo_untimed output {ref_pre_o[19]}
ilo_untimed output {ref_pre_o[20]}
ilo_untimed output {ref_pre_o[21]}
ilo_untimed output {ref_pre_o[22]}
ilo_untimed output {ref_pre_o[23]}
ilo_untimed output {ref_pre_o[24]}
ilo_untimed output {ref_pre_o[25]}
ilo_untimed output {ref_pre_o[26]}
ilo_untimed output {ref_pre_o[27]}
ilo_untimed output {ref_pre_o[28]}
ilo_untimed output {ref_pre_o[29]}
ilo_untimed output {ref_pre_o[30]}
ilo_untimed output {ref_pre_o[31]}
ilo_untimed output {ref_pre_o[36]}
ilo_untimed output {ref_pre_o[37]}
ilo_untimed output {ref_pre_o[40]}
ilo_untimed output {ref_pre_o[41]}
ilo_untimed output {ref_pre_o[42]}
ilo_budget input -min 15 {bank_pending_i[0]}
ilo_budget input -min 15 {bank_pending_i[1]}
ilo_budget input -min 15 {bank_pending_i[2]}
ilo_budget input -min 15 {bank_pending_i[3]}
ilo_budget input -min 15 {bank_pending_i[4]}
ilo_budget input -min 15 {bank_pending_i[5]}
ilo_budget input -min 15 {bank_pending_i[6]}
ilo_budget input -min 15 {bank_pending_i[7]}
ilo_budget input -min 15 {bank_pending_i[8]}
ilo_budget input -min 15 {bank_pending_i[9]}
ilo_budget input -min 15 {bank_pending_i[10]}
ilo_budget input -min 15 {bank_pending_i[11]}
ilo_budget input -min 15 {bank_pending_i[12]}
ilo_budget input -min 15 {bank_pending_i[13]}
ilo_budget input -min 15 {bank_pending_i[14]}
ilo_budget input -min 15 {bank_pending_i[15]}
ilo_budget input -min -10 {bank_pre_legal_i[0]}
ilo_budget input -min -20 {bank_pre_legal_i[1]}
ilo_budget input -min -20 {bank_pre_legal_i[2]}
ilo_budget input -min -20 {bank_pre_legal_i[3]}
ilo_budget input -min -20 {bank_pre_legal_i[4]}
ilo_budget input -min -10 {bank_pre_legal_i[5]}
ilo_budget input -min -20 {bank_pre_legal_i[6]}
ilo_budget input -min -20 {bank_pre_legal_i[7]}
ilo_budget input -min -10 {bank_pre_legal_i[8]}
ilo_budget input -min -20 {bank_pre_legal_i[9]}
ilo_budget input -min -15 {bank_pre_legal_i[10]}
ilo_budget input -min 0 {bank_pre_legal_i[11]}
ilo_budget input -min -10 {bank_pre_legal_i[12]}
ilo_budget input -min -10 {bank_pre_legal_i[13]}
ilo_budget input -min -15 {bank_pre_legal_i[14]}
ilo_budget input -min -5 {bank_pre_legal_i[15]}
ilo_budget input -min -10 {bank_prea_legal_i}
ilo_budget input -min 0 {bank_ready_i[0]}
ilo_budget input -min 10 {bank_ready_i[1]}
ilo_budget input -min 10 {bank_ready_i[2]}
ilo_budget input -min 10 {bank_ready_i[3]}
ilo_budget input -min 10 {bank_ready_i[4]}
ilo_budget input -min 10 {bank_ready_i[5]}
ilo_budget input -min 5 {bank_ready_i[6]}
ilo_budget input -min 10 {bank_ready_i[7]}
ilo_budget input -min 0 {bank_ready_i[8]}
ilo_budget input -min 0 {bank_ready_i[9]}
ilo_budget input -min 0 {bank_ready_i[10]}
ilo_budget input -min 5 {bank_ready_i[11]}
ilo_budget input -min 5 {bank_ready_i[12]}
ilo_budget input -min 0 {bank_ready_i[13]}
ilo_budget input -min 0 {bank_ready_i[14]}
ilo_budget input -min 10 {bank_ready_i[15]}
ilo_budget input -min 0 {bank_settled_i}
ilo_budget input -min 25 {hold_i}
ilo_budget input -min 30 {init_done_i}
ilo_budget input -min -5 {owed_back_i[32]}
ilo_budget input -min -10 {owed_back_i[33]}
ilo_budget input -min -10 {owed_back_i[34]}
ilo_budget input -min -15 {owed_back_i[35]}
ilo_budget input -min -10 {owed_back_i[38]}
ilo_budget input -min -10 {owed_back_i[39]}
ilo_budget input -min -10 {owed_back_i[40]}
ilo_budget input -min -10 {owed_back_i[41]}
ilo_budget input -min -10 {owed_back_i[42]}
ilo_budget input -min -5 {quiet_legal_i}
ilo_budget input -min 55 {recovery_block_i}
ilo_budget input -min 30 {ref_gnt_i}
ilo_budget input -min 30 {ref_hold_i}
ilo_budget input -min 30 {ref_pre_gnt_i}
ilo_budget input -min 10 {refpb_legal_i[0]}
ilo_budget input -min 25 {refpb_legal_i[1]}
ilo_budget input -min 25 {refpb_legal_i[2]}
ilo_budget input -min 25 {refpb_legal_i[3]}
ilo_budget input -min 25 {refpb_legal_i[4]}
ilo_budget input -min 25 {refpb_legal_i[5]}
ilo_budget input -min 30 {refpb_legal_i[6]}
ilo_budget input -min 30 {refpb_legal_i[7]}
ilo_budget input -min 30 {refpb_legal_i[8]}
ilo_budget input -min 25 {refpb_legal_i[9]}
ilo_budget input -min 25 {refpb_legal_i[10]}
ilo_budget input -min 25 {refpb_legal_i[11]}
ilo_budget input -min 25 {refpb_legal_i[12]}
ilo_budget input -min 25 {refpb_legal_i[13]}
ilo_budget input -min 30 {refpb_legal_i[14]}
ilo_budget input -min 30 {refpb_legal_i[15]}
ilo_budget input -min 35 {sched_cfg_i[57]}
ilo_budget input -min 25 {sched_cfg_i[58]}
ilo_budget input -min 25 {sched_cfg_i[59]}
ilo_budget input -min 25 {sched_cfg_i[60]}
ilo_budget input -min 30 {sched_cfg_i[61]}
ilo_budget input -min 50 {sched_cfg_i[62]}
ilo_budget input -min 20 {slots_i[32]}
ilo_budget input -min 20 {slots_i[33]}
ilo_budget input -min 20 {slots_i[34]}
ilo_budget input -min 15 {slots_i[35]}
ilo_budget input -min 0 {slots_i[38]}
ilo_budget input -min 0 {slots_i[39]}
ilo_budget input -min 0 {slots_i[40]}
ilo_budget input -min 0 {slots_i[41]}
ilo_budget input -min 0 {slots_i[42]}
ilo_budget input -min 10 {slots_i[161]}
ilo_budget input -min 10 {slots_i[162]}
ilo_budget input -min 5 {slots_i[163]}
ilo_budget input -min 5 {slots_i[164]}
ilo_budget input -min -5 {slots_i[167]}
ilo_budget input -min -5 {slots_i[168]}
ilo_budget input -min -5 {slots_i[169]}
ilo_budget input -min -10 {slots_i[170]}
ilo_budget input -min -5 {slots_i[171]}
ilo_budget input -min 5 {timing_i[23]}
ilo_budget input -min -5 {timing_i[24]}
ilo_budget input -min 30 {timing_i[25]}
ilo_budget input -min 35 {timing_i[26]}
ilo_budget input -min 35 {timing_i[27]}
ilo_budget input -min 25 {timing_i[28]}
ilo_budget input -min 30 {timing_i[29]}
ilo_budget input -min 30 {timing_i[30]}
ilo_budget input -min 35 {timing_i[31]}
ilo_budget input -min 30 {timing_i[32]}
ilo_budget input -min 40 {timing_i[33]}
ilo_budget input -min 35 {timing_i[34]}
ilo_budget input -min 40 {timing_i[35]}
ilo_budget input -min 40 {timing_i[36]}
ilo_budget input -min 35 {timing_i[37]}
ilo_budget input -min 35 {timing_i[38]}
ilo_budget output -min 5 {ref_block_o[0]}
ilo_budget output -min 5 {ref_block_o[1]}
ilo_budget output -min 5 {ref_block_o[2]}
ilo_budget output -min 5 {ref_block_o[3]}
ilo_budget output -min 5 {ref_block_o[4]}
ilo_budget output -min 5 {ref_block_o[5]}
ilo_budget output -min 0 {ref_block_o[6]}
ilo_budget output -min 5 {ref_block_o[7]}
ilo_budget output -min 5 {ref_block_o[8]}
ilo_budget output -min 0 {ref_block_o[9]}
ilo_budget output -min 5 {ref_block_o[10]}
ilo_budget output -min 0 {ref_block_o[11]}
ilo_budget output -min 0 {ref_block_o[12]}
ilo_budget output -min 0 {ref_block_o[13]}
ilo_budget output -min 10 {ref_block_o[14]}
ilo_budget output -min 5 {ref_block_o[15]}
ilo_budget output -min -25 {ref_claim_o[0]}
ilo_budget output -min -25 {ref_claim_o[1]}
ilo_budget output -min -25 {ref_claim_o[2]}
ilo_budget output -min -25 {ref_claim_o[3]}
ilo_budget output -min -25 {ref_claim_o[4]}
ilo_budget output -min -25 {ref_claim_o[5]}
ilo_budget output -min -25 {ref_claim_o[6]}
ilo_budget output -min -25 {ref_claim_o[7]}
ilo_budget output -min -25 {ref_claim_o[8]}
ilo_budget output -min -25 {ref_claim_o[9]}
ilo_budget output -min -25 {ref_claim_o[10]}
ilo_budget output -min -25 {ref_claim_o[11]}
ilo_budget output -min -25 {ref_claim_o[12]}
ilo_budget output -min -25 {ref_claim_o[13]}
ilo_budget output -min -25 {ref_claim_o[14]}
ilo_budget output -min -25 {ref_claim_o[15]}
ilo_budget output -min -10 {ref_cmd_o[32]}
ilo_budget output -min -10 {ref_cmd_o[33]}
ilo_budget output -min -30 {ref_cmd_o[34]}
ilo_budget output -min -20 {ref_cmd_o[35]}
ilo_budget output -min -35 {ref_cmd_o[38]}
ilo_budget output -min -45 {ref_cmd_o[39]}
ilo_budget output -min -65 {ref_cmd_o[40]}
ilo_budget output -min -40 {ref_owed_o}
ilo_budget output -min -10 {ref_pre_o[32]}
ilo_budget output -min -10 {ref_pre_o[33]}
ilo_budget output -min -10 {ref_pre_o[34]}
ilo_budget output -min -15 {ref_pre_o[35]}
ilo_budget output -min -30 {ref_pre_o[38]}
ilo_budget output -min -40 {ref_pre_o[39]}
ilo_budget output -min -35 {ref_pre_urgent_o}
ilo_budget output -min -25 {ref_pre_valid_o}
ilo_budget output -min -30 {ref_urgent_o}
ilo_budget output -min -5 {ref_valid_o}
