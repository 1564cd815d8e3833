# ==============================================================================
# dbl_repl.sdc
# Port budgets of dbl_repl, generated
# ==============================================================================

# Written by syn/port_budgets.tcl (make budgets), do not edit. Each value
# is the time in ps after the clock edge at which the signal crosses the
# port, and syn/dbl_top.sdc turns it into port delays. make pnr checks
# that the RTL below is the one it lays out.

# RTL d3918b8

set budget_inputs {
   300 {i_draw_part[0] i_draw_part[1] i_draw_part[2] i_draw_part[3] i_part_bitmap[39] i_part_bitmap[40] i_part_bitmap[42] i_part_bitmap[171] i_part_bitmap[251]}
   305 {i_part_bitmap[30] i_part_bitmap[72] i_part_bitmap[73] i_part_bitmap[178] i_part_bitmap[230]}
   310 {i_part_bitmap[12] i_part_bitmap[31] i_part_bitmap[33] i_part_bitmap[35] i_part_bitmap[36] i_part_bitmap[37] i_part_bitmap[38] i_part_bitmap[66] i_part_bitmap[69] i_part_bitmap[88] i_part_bitmap[89] i_part_bitmap[94] i_part_bitmap[138] i_part_bitmap[140] i_part_bitmap[162] i_part_bitmap[168] i_part_bitmap[184] i_part_bitmap[185] i_part_bitmap[187] i_part_bitmap[210] i_part_bitmap[225] i_part_bitmap[226] i_part_bitmap[227] i_part_bitmap[228] i_part_bitmap[255]}
   315 {i_part_bitmap[3] i_part_bitmap[8] i_part_bitmap[15] i_part_bitmap[20] i_part_bitmap[21] i_part_bitmap[22] i_part_bitmap[24] i_part_bitmap[25] i_part_bitmap[26] i_part_bitmap[27] i_part_bitmap[34] i_part_bitmap[41] i_part_bitmap[43] i_part_bitmap[46] i_part_bitmap[75] i_part_bitmap[76] i_part_bitmap[85] i_part_bitmap[92] i_part_bitmap[120] i_part_bitmap[124] i_part_bitmap[136] i_part_bitmap[143] i_part_bitmap[151] i_part_bitmap[155] i_part_bitmap[160] i_part_bitmap[164] i_part_bitmap[165] i_part_bitmap[167] i_part_bitmap[170] i_part_bitmap[172] i_part_bitmap[173] i_part_bitmap[174] i_part_bitmap[177] i_part_bitmap[180] i_part_bitmap[181] i_part_bitmap[188] i_part_bitmap[189] i_part_bitmap[193] i_part_bitmap[194] i_part_bitmap[208] i_part_bitmap[219] i_part_bitmap[229] i_part_bitmap[252]}
   320 {i_part_bitmap[11] i_part_bitmap[19] i_part_bitmap[23] i_part_bitmap[28] i_part_bitmap[29] i_part_bitmap[44] i_part_bitmap[45] i_part_bitmap[62] i_part_bitmap[70] i_part_bitmap[71] i_part_bitmap[74] i_part_bitmap[78] i_part_bitmap[81] i_part_bitmap[82] i_part_bitmap[87] i_part_bitmap[90] i_part_bitmap[91] i_part_bitmap[95] i_part_bitmap[112] i_part_bitmap[123] i_part_bitmap[127] i_part_bitmap[130] i_part_bitmap[135] i_part_bitmap[147] i_part_bitmap[152] i_part_bitmap[156] i_part_bitmap[161] i_part_bitmap[163] i_part_bitmap[166] i_part_bitmap[169] i_part_bitmap[179] i_part_bitmap[183] i_part_bitmap[211] i_part_bitmap[212] i_part_bitmap[213] i_part_bitmap[220] i_part_bitmap[233]}
   325 {i_part_bitmap[1] i_part_bitmap[5] i_part_bitmap[7] i_part_bitmap[10] i_part_bitmap[13] i_part_bitmap[14] i_part_bitmap[17] i_part_bitmap[18] i_part_bitmap[32] i_part_bitmap[47] i_part_bitmap[48] i_part_bitmap[50] i_part_bitmap[53] i_part_bitmap[56] i_part_bitmap[57] i_part_bitmap[59] i_part_bitmap[65] i_part_bitmap[67] i_part_bitmap[68] i_part_bitmap[77] i_part_bitmap[79] i_part_bitmap[84] i_part_bitmap[86] i_part_bitmap[93] i_part_bitmap[103] i_part_bitmap[104] i_part_bitmap[107] i_part_bitmap[108] i_part_bitmap[117] i_part_bitmap[129] i_part_bitmap[131] i_part_bitmap[132] i_part_bitmap[133] i_part_bitmap[134] i_part_bitmap[137] i_part_bitmap[139] i_part_bitmap[141] i_part_bitmap[142] i_part_bitmap[158] i_part_bitmap[175] i_part_bitmap[186] i_part_bitmap[190] i_part_bitmap[191] i_part_bitmap[195] i_part_bitmap[196] i_part_bitmap[209] i_part_bitmap[231] i_part_bitmap[232] i_part_bitmap[234] i_part_bitmap[239] i_part_bitmap[242] i_part_bitmap[245] i_part_bitmap[253] i_part_bitmap[254] i_rel_valid}
   330 {i_part_bitmap[0] i_part_bitmap[6] i_part_bitmap[9] i_part_bitmap[16] i_part_bitmap[49] i_part_bitmap[51] i_part_bitmap[64] i_part_bitmap[83] i_part_bitmap[99] i_part_bitmap[110] i_part_bitmap[113] i_part_bitmap[114] i_part_bitmap[115] i_part_bitmap[118] i_part_bitmap[121] i_part_bitmap[125] i_part_bitmap[126] i_part_bitmap[128] i_part_bitmap[146] i_part_bitmap[149] i_part_bitmap[150] i_part_bitmap[153] i_part_bitmap[154] i_part_bitmap[157] i_part_bitmap[159] i_part_bitmap[182] i_part_bitmap[203] i_part_bitmap[214] i_part_bitmap[215] i_part_bitmap[216] i_part_bitmap[217] i_part_bitmap[218] i_part_bitmap[221] i_part_bitmap[222] i_part_bitmap[223] i_part_bitmap[224] i_part_bitmap[237] i_part_bitmap[238] i_part_bitmap[240] i_part_bitmap[243] i_part_bitmap[244] i_part_bitmap[246]}
   335 {i_part_bitmap[2] i_part_bitmap[4] i_part_bitmap[52] i_part_bitmap[54] i_part_bitmap[55] i_part_bitmap[60] i_part_bitmap[61] i_part_bitmap[96] i_part_bitmap[97] i_part_bitmap[98] i_part_bitmap[100] i_part_bitmap[101] i_part_bitmap[102] i_part_bitmap[109] i_part_bitmap[116] i_part_bitmap[122] i_part_bitmap[144] i_part_bitmap[145] i_part_bitmap[148] i_part_bitmap[176] i_part_bitmap[192] i_part_bitmap[201] i_part_bitmap[205] i_part_bitmap[206] i_part_bitmap[241] i_part_bitmap[248] i_part_bitmap[250]}
   340 {i_part_bitmap[58] i_part_bitmap[63] i_part_bitmap[80] i_part_bitmap[105] i_part_bitmap[106] i_part_bitmap[111] i_part_bitmap[119] i_part_bitmap[197] i_part_bitmap[198] i_part_bitmap[200] i_part_bitmap[204] i_part_bitmap[207] i_part_bitmap[235] i_part_bitmap[236] i_part_bitmap[247] i_part_bitmap[249]}
   345 {i_part_bitmap[199] i_part_bitmap[202] i_rcmd_valid}
   390 {i_maint_ready}
   420 {i_rcmd[90] i_rel_fptr[7] i_rel_fptr[9] i_rel_fptr[10]}
   425 {i_rcmd[86] i_rcmd[87] i_rcmd[88] i_rcmd[89]}
   435 {i_rel_fptr[6] i_rel_fptr[8]}
   440 {i_rel_fptr[5] i_walk_rd_fptr[6]}
   445 {i_rcmd[84] i_rcmd[85]}
   450 {i_move_fptr[6]}
   455 {i_rel_fptr[4]}
   460 {i_walk_rd_fptr[4] i_walk_rd_fptr[5]}
   465 {i_gen_key[58]}
   470 {i_gen_key[44] i_gen_key[62]}
   475 {i_gen_key[60] i_move_fptr[4] i_move_fptr[5] i_move_fptr[9] i_move_fptr[10] i_move_valid i_rel_fptr[1]}
   480 {i_gen_key[0] i_gen_key[10] i_gen_key[26] i_gen_key[47] i_gen_key[54]}
   485 {i_gen_key[5] i_gen_key[15] i_gen_key[22] i_gen_key[25] i_gen_key[40] i_hold i_rcmd[81]}
   490 {i_conflict_valid i_gen_key[13] i_gen_key[36] i_gen_key[48] i_gen_key[49]}
   495 {i_gen_key[11] i_gen_key[16] i_gen_key[55] i_walk_rd_fptr[1]}
   500 {i_gen_key[27] i_gen_key[29] i_gen_key[33] i_gen_key[38] i_gen_key[45]}
   505 {i_gen_key[1] i_gen_key[4] i_gen_key[37] i_gen_key[59] i_move_fptr[7] i_rcmd[80]}
   510 {i_gen_key[2] i_gen_key[3] i_gen_key[23] i_gen_key[24] i_gen_key[32] i_gen_key[46] i_gen_key[51] i_gen_key[57] i_move_fptr[1] i_rel_fptr[0] i_walk_rd_fptr[0]}
   515 {i_gen_key[7] i_gen_key[9] i_gen_key[28] i_gen_key[31] i_gen_key[50] i_gen_key[53] i_gen_key[61] i_move_fptr[8]}
   520 {i_gen_key[8] i_gen_key[14] i_gen_key[39] i_gen_key[63]}
   525 {i_gen_key[17] i_gen_key[19] i_gen_key[21] i_gen_key[30] i_gen_key[35] i_gen_key[41] i_gen_key[43] i_gen_key[52] i_gen_key[56]}
   530 {i_gen_key[12] i_gen_key[34] i_move_fptr[0]}
   535 {i_gen_key[6] i_gen_key[18] i_gen_key[20] i_gen_key[42]}
   550 {i_walk_rd_valid}
   565 {i_walk_rd_fptr[8]}
   570 {i_walk_rd_fptr[9]}
   575 {i_walk_rd_fptr[10]}
   600 {i_walk_rd_fptr[7]}
   985 {i_gen_reseed}
  1100 {i_rcmd[102]}
  1120 {i_rcmd[16]}
  1125 {i_rcmd[0] i_rcmd[1] i_rcmd[3] i_rcmd[4] i_rcmd[5] i_rcmd[14] i_rcmd[15] i_rcmd[92] i_rcmd[93] i_rcmd[94] i_rcmd[95] i_rcmd[97] i_rcmd[99] i_rcmd[100] i_rcmd[101] i_rcmd[103] i_rel_fptr[3]}
  1135 {i_rcmd[9]}
  1140 {i_rel_fptr[2]}
  1150 {i_rcmd[6] i_rcmd[7] i_walk_rd_fptr[2] i_walk_rd_fptr[3]}
  1155 {i_rcmd[104]}
  1165 {i_move_fptr[2] i_move_fptr[3]}
  1175 {i_rcmd[91] i_rcmd[96]}
  1190 {i_rcmd[68] i_rcmd[69] i_rcmd[70] i_rcmd[71] i_rcmd[72] i_rcmd[73] i_rcmd[74] i_rcmd[75] i_rcmd[77] i_rcmd[78] i_rcmd[79]}
  1195 {i_dcmd_ready i_rcmd[18] i_rcmd[19] i_rcmd[20] i_rcmd[21] i_rcmd[22] i_rcmd[23] i_rcmd[24] i_rcmd[25] i_rcmd[26] i_rcmd[27] i_rcmd[28] i_rcmd[29] i_rcmd[30] i_rcmd[31] i_rcmd[32] i_rcmd[33] i_rcmd[34] i_rcmd[35] i_rcmd[36] i_rcmd[37] i_rcmd[38] i_rcmd[39] i_rcmd[40] i_rcmd[41] i_rcmd[42] i_rcmd[43] i_rcmd[44] i_rcmd[45] i_rcmd[46] i_rcmd[47] i_rcmd[48] i_rcmd[49] i_rcmd[50] i_rcmd[51] i_rcmd[52] i_rcmd[53] i_rcmd[54] i_rcmd[55] i_rcmd[56] i_rcmd[57] i_rcmd[58] i_rcmd[59] i_rcmd[60] i_rcmd[61] i_rcmd[62] i_rcmd[63] i_rcmd[64] i_rcmd[65] i_rcmd[66] i_rcmd[67]}
  1200 {i_move_to[0] i_move_to[2] i_rcmd[76]}
  1205 {i_move_to[1] i_move_to[3] i_move_to[4] i_move_to[5] i_move_to[6] i_move_to[7] i_move_to[8] i_move_to[9] i_move_to[10]}
  1210 {i_rcmd[98]}
  1220 {i_conflict_clear i_dom_cnt_rd_dom[0] i_dom_cnt_rd_dom[1] i_lock_fptr[349] i_move_to[11] i_rcmd[82] i_rcmd[83]}
  1225 {i_lock_fptr[163] i_rcmd[2] i_rcmd[8] i_rcmd[10] i_rcmd[11] i_rcmd[12] i_rcmd[13] i_rcmd[17]}
  1230 {i_lock_fptr[152] i_lock_fptr[348]}
  1235 {i_lock_fptr[86]}
  1240 {i_lock_fptr[174] i_lock_fptr[381]}
  1245 {i_lock_fptr[85] i_lock_fptr[228] i_lock_fptr[229] i_lock_fptr[372] i_lock_fptr[382] i_lock_fptr[438]}
  1250 {i_lock_fptr[84] i_lock_fptr[227] i_lock_fptr[240] i_lock_fptr[249] i_lock_fptr[250] i_lock_fptr[350] i_lock_fptr[383] i_lock_fptr[393]}
  1255 {i_lock_fptr[64] i_lock_fptr[206] i_lock_fptr[261] i_lock_fptr[360] i_lock_fptr[370] i_lock_fptr[371] i_move_addr[0] i_move_addr[2] i_move_addr[4] i_move_addr[5] i_move_addr[6] i_move_addr[7] i_move_addr[8] i_move_addr[10] i_move_addr[15] i_move_addr[17] i_move_addr[19] i_move_addr[20] i_move_addr[21] i_move_addr[22] i_move_addr[24] i_move_addr[26] i_move_addr[29] i_move_addr[30] i_move_addr[31] i_move_addr[32] i_move_addr[35] i_move_addr[37] i_move_addr[39] i_move_dom[3] i_move_dom[4] i_move_dom[6]}
  1260 {i_lock_fptr[30] i_lock_fptr[74] i_lock_fptr[106] i_lock_fptr[107] i_lock_fptr[108] i_lock_fptr[205] i_lock_fptr[306] i_lock_fptr[316] i_lock_fptr[342] i_lock_fptr[344] i_lock_fptr[346] i_move_addr[1] i_move_addr[3] i_move_addr[11] i_move_addr[14] i_move_addr[16] i_move_addr[18] i_move_addr[23] i_move_addr[36] i_move_addr[38] i_move_dom[7]}
  1265 {i_dom_cnt_rd_valid i_lock_fptr[31] i_lock_fptr[207] i_lock_fptr[262] i_lock_fptr[304] i_lock_fptr[305] i_lock_fptr[315] i_lock_fptr[317] i_lock_fptr[326] i_lock_fptr[327] i_lock_fptr[359] i_lock_fptr[361] i_lock_fptr[375] i_lock_fptr[394] i_lock_fptr[403] i_lock_fptr[425] i_lock_fptr[426] i_move_addr[12] i_move_addr[25] i_move_addr[27]}
  1270 {i_lock_fptr[29] i_lock_fptr[40] i_lock_fptr[73] i_lock_fptr[75] i_lock_fptr[118] i_lock_fptr[151] i_lock_fptr[161] i_lock_fptr[162] i_lock_fptr[184] i_lock_fptr[218] i_lock_fptr[260] i_lock_fptr[328] i_lock_fptr[369] i_lock_fptr[378] i_lock_fptr[379] i_lock_fptr[392]}
  1275 {i_lock_fptr[8] i_lock_fptr[41] i_lock_fptr[119] i_lock_fptr[139] i_lock_fptr[140] i_lock_fptr[141] i_lock_fptr[150] i_lock_fptr[221] i_lock_fptr[224] i_lock_fptr[225] i_lock_fptr[251] i_lock_fptr[293] i_lock_fptr[313] i_lock_fptr[357] i_lock_fptr[365] i_lock_fptr[437] i_move_addr[9] i_move_addr[13] i_move_addr[28] i_move_addr[33] i_move_addr[34] i_move_addr[40] i_move_addr[41] i_move_dom[0] i_move_dom[1] i_move_dom[2] i_move_dom[5]}
  1280 {i_lock_fptr[96] i_lock_fptr[117] i_lock_fptr[173] i_lock_fptr[183] i_lock_fptr[185] i_lock_fptr[203] i_lock_fptr[294] i_lock_fptr[295] i_lock_fptr[298] i_lock_fptr[300] i_lock_fptr[302] i_lock_fptr[427]}
  1285 {i_dom_cnt_rd_dom[4] i_lock_fptr[9] i_lock_fptr[63] i_lock_fptr[95] i_lock_fptr[190] i_lock_fptr[193] i_lock_fptr[299] i_lock_fptr[303] i_lock_fptr[314] i_lock_fptr[338] i_lock_fptr[347] i_lock_fptr[355] i_lock_fptr[364] i_lock_fptr[391] i_lock_fptr[434] i_lock_fptr[436]}
  1290 {i_lock_fptr[7] i_lock_fptr[42] i_lock_fptr[97] i_lock_fptr[129] i_lock_fptr[130] i_lock_fptr[172] i_lock_fptr[189] i_lock_fptr[199] i_lock_fptr[201] i_lock_fptr[204] i_lock_fptr[247] i_lock_fptr[312] i_lock_fptr[324] i_lock_fptr[337] i_lock_fptr[343] i_lock_fptr[345] i_lock_fptr[353] i_lock_fptr[366] i_lock_fptr[368] i_lock_fptr[404] i_lock_fptr[405] i_lock_fptr[415] i_rcmd[106]}
  1295 {i_lock_fptr[62] i_lock_fptr[128] i_lock_fptr[135] i_lock_fptr[137] i_lock_fptr[194] i_lock_fptr[223] i_lock_fptr[243] i_lock_fptr[245] i_lock_fptr[272] i_lock_fptr[287] i_lock_fptr[289] i_lock_fptr[331] i_lock_fptr[333] i_lock_fptr[335] i_lock_fptr[336] i_lock_fptr[339] i_lock_fptr[388] i_rcmd[105]}
  1300 {i_dom_cnt_rd_dom[3] i_lock_fptr[14] i_lock_fptr[18] i_lock_fptr[53] i_lock_fptr[126] i_lock_fptr[133] i_lock_fptr[254] i_lock_fptr[256] i_lock_fptr[257] i_lock_fptr[258] i_lock_fptr[273] i_lock_fptr[309] i_lock_fptr[320] i_lock_fptr[322] i_lock_fptr[358] i_lock_fptr[377] i_lock_fptr[414] i_lock_fptr[416] i_lock_fptr[419] i_lock_fptr[421] i_lock_fptr[423]}
  1305 {i_lock_fptr[5] i_lock_fptr[17] i_lock_fptr[19] i_lock_fptr[20] i_lock_fptr[35] i_lock_fptr[36] i_lock_fptr[39] i_lock_fptr[44] i_lock_fptr[60] i_lock_fptr[61] i_lock_fptr[102] i_lock_fptr[104] i_lock_fptr[105] i_lock_fptr[122] i_lock_fptr[124] i_lock_fptr[196] i_lock_fptr[200] i_lock_fptr[291] i_lock_fptr[323] i_lock_fptr[332] i_lock_fptr[341] i_lock_fptr[363] i_lock_fptr[376] i_lock_fptr[380] i_lock_fptr[420] i_lock_fptr[424]}
  1310 {i_lock_fptr[48] i_lock_fptr[57] i_lock_fptr[59] i_lock_fptr[89] i_lock_fptr[92] i_lock_fptr[100] i_lock_fptr[127] i_lock_fptr[170] i_lock_fptr[195] i_lock_fptr[208] i_lock_fptr[226] i_lock_fptr[271] i_lock_fptr[284] i_lock_fptr[356] i_lock_fptr[390] i_lock_fptr[433] i_lock_valid[4]}
  1315 {i_lock_fptr[52] i_lock_fptr[56] i_lock_fptr[166] i_lock_fptr[169] i_lock_fptr[222] i_lock_fptr[283] i_lock_fptr[301] i_lock_fptr[374] i_lock_fptr[430] i_lock_valid[1]}
  1320 {i_lock_fptr[1] i_lock_fptr[2] i_lock_fptr[4] i_lock_fptr[24] i_lock_fptr[25] i_lock_fptr[47] i_lock_fptr[50] i_lock_fptr[51] i_lock_fptr[58] i_lock_fptr[93] i_lock_fptr[144] i_lock_fptr[146] i_lock_fptr[148] i_lock_fptr[155] i_lock_fptr[156] i_lock_fptr[157] i_lock_fptr[159] i_lock_fptr[192] i_lock_fptr[282] i_lock_fptr[367] i_lock_fptr[373] i_lock_fptr[432]}
  1325 {i_conflict_dom[0] i_conflict_dom[1] i_conflict_dom[2] i_conflict_dom[3] i_conflict_dom[4] i_conflict_dom[5] i_conflict_dom[6] i_conflict_dom[7] i_lock_fptr[6] i_lock_fptr[149] i_lock_fptr[188] i_lock_fptr[191] i_lock_fptr[202] i_lock_fptr[220] i_lock_fptr[248] i_lock_fptr[259] i_lock_fptr[269] i_lock_fptr[288] i_lock_fptr[297] i_lock_fptr[321] i_lock_fptr[325] i_lock_fptr[354] i_lock_fptr[386] i_lock_fptr[408]}
  1330 {i_lock_fptr[16] i_lock_fptr[112] i_lock_fptr[113] i_lock_fptr[115] i_lock_fptr[138] i_lock_fptr[181] i_lock_fptr[239] i_lock_fptr[244] i_lock_fptr[246] i_lock_fptr[292] i_lock_fptr[308] i_lock_fptr[310] i_lock_fptr[311] i_lock_fptr[334] i_lock_fptr[385] i_lock_fptr[387] i_lock_fptr[412]}
  1335 {i_lock_fptr[0] i_lock_fptr[3] i_lock_fptr[78] i_lock_fptr[80] i_lock_fptr[82] i_lock_fptr[134] i_lock_fptr[136] i_lock_fptr[171] i_lock_fptr[177] i_lock_fptr[179] i_lock_fptr[187] i_lock_fptr[198] i_lock_fptr[238] i_lock_fptr[255] i_lock_fptr[352] i_lock_fptr[389] i_lock_fptr[397] i_lock_fptr[399] i_lock_fptr[401] i_lock_fptr[411] i_lock_fptr[422]}
  1340 {i_lock_fptr[13] i_lock_fptr[15] i_lock_fptr[34] i_lock_fptr[38] i_lock_fptr[99] i_lock_fptr[111] i_lock_fptr[121] i_lock_fptr[123] i_lock_fptr[125] i_lock_fptr[167] i_lock_fptr[217] i_lock_fptr[265] i_lock_fptr[268] i_lock_fptr[276] i_lock_fptr[279] i_lock_fptr[290] i_lock_fptr[330] i_lock_fptr[435] i_lock_valid[28] i_lock_valid[35]}
  1345 {i_lock_fptr[11] i_lock_fptr[12] i_lock_fptr[23] i_lock_fptr[27] i_lock_fptr[37] i_lock_fptr[91] i_lock_fptr[94] i_lock_fptr[101] i_lock_fptr[103] i_lock_fptr[242] i_lock_fptr[253] i_lock_fptr[280] i_lock_fptr[307] i_lock_fptr[319] i_lock_fptr[351] i_lock_fptr[362] i_lock_fptr[384] i_lock_fptr[409] i_lock_fptr[413] i_lock_valid[33]}
  1350 {i_lock_fptr[26] i_lock_fptr[90] i_lock_fptr[132] i_lock_fptr[216] i_lock_fptr[286] i_lock_fptr[318] i_lock_fptr[329] i_lock_fptr[398] i_lock_fptr[400] i_lock_fptr[418] i_lock_fptr[431] i_lock_valid[9] i_move_from[5] i_move_from[7] i_move_from[8] i_move_from[9] i_move_from[10]}
  1355 {i_lock_fptr[22] i_lock_fptr[33] i_lock_fptr[49] i_lock_fptr[79] i_lock_fptr[83] i_lock_fptr[145] i_lock_fptr[147] i_lock_fptr[154] i_lock_fptr[158] i_lock_fptr[160] i_lock_fptr[168] i_lock_fptr[230] i_lock_fptr[236] i_lock_fptr[396] i_lock_valid[10] i_move_from[4] i_move_from[6]}
  1360 {i_lock_fptr[28] i_lock_fptr[46] i_lock_fptr[55] i_lock_fptr[65] i_lock_fptr[67] i_lock_fptr[70] i_lock_fptr[71] i_lock_fptr[77] i_lock_fptr[81] i_lock_fptr[87] i_lock_fptr[88] i_lock_fptr[142] i_lock_fptr[143] i_lock_fptr[165] i_lock_fptr[232] i_lock_fptr[235] i_lock_fptr[252] i_lock_fptr[410] i_lock_fptr[428] i_lock_fptr[429] i_lock_valid[2]}
  1365 {i_lock_fptr[43] i_lock_fptr[45] i_lock_fptr[72] i_lock_fptr[110] i_lock_fptr[114] i_lock_fptr[116] i_lock_fptr[182] i_lock_fptr[263] i_lock_fptr[270] i_lock_fptr[278] i_lock_fptr[296] i_lock_fptr[407] i_lock_valid[13] i_lock_valid[14] i_lock_valid[32]}
  1370 {i_dom_cnt_rd_dom[5] i_lock_fptr[109] i_lock_fptr[197] i_lock_fptr[211] i_lock_fptr[212] i_lock_fptr[215] i_lock_fptr[402]}
  1375 {i_dom_cnt_rd_dom[2] i_lock_fptr[131] i_lock_fptr[178] i_lock_fptr[180] i_lock_fptr[266] i_lock_fptr[267]}
  1380 {i_lock_fptr[32] i_lock_fptr[66] i_lock_fptr[68] i_lock_fptr[69] i_lock_fptr[153] i_lock_fptr[164] i_lock_fptr[175] i_lock_fptr[219] i_lock_fptr[395] i_lock_fptr[439] i_lock_valid[0] i_lock_valid[11] i_lock_valid[12] i_lock_valid[31] i_move_from[2]}
  1385 {i_lock_fptr[21] i_lock_fptr[76] i_lock_fptr[176] i_lock_fptr[210] i_lock_fptr[214] i_lock_fptr[277] i_lock_fptr[281] i_lock_fptr[340] i_lock_valid[23] i_lock_valid[30] i_lock_valid[34] i_move_from[3]}
  1390 {i_lock_fptr[10] i_lock_fptr[120] i_lock_fptr[186] i_lock_fptr[264] i_lock_fptr[275] i_lock_valid[3] i_lock_valid[17] i_lock_valid[22] i_lock_valid[27] i_lock_valid[29]}
  1395 {i_lock_fptr[233] i_lock_fptr[234] i_lock_fptr[237] i_lock_fptr[406] i_lock_fptr[417] i_lock_valid[26] i_lock_valid[37] i_lock_valid[38] i_move_from[0] i_move_from[1]}
  1400 {i_lock_valid[15] i_lock_valid[18]}
  1405 {i_lock_fptr[54] i_lock_fptr[231] i_lock_valid[24] i_lock_valid[25] i_lock_valid[36]}
  1410 {i_lock_fptr[98] i_lock_fptr[213] i_lock_valid[5] i_lock_valid[8] i_lock_valid[39]}
  1415 {i_lock_valid[21]}
  1420 {i_lock_fptr[209] i_lock_valid[20]}
  1425 {i_lock_fptr[241] i_lock_fptr[274] i_lock_fptr[285] i_lock_valid[6]}
  1430 {i_lock_valid[7] i_lock_valid[16]}
  1440 {i_lock_valid[19]}
  1445 {i_move_from[11]}
  1515 {i_dom_cnt_rd_dom[6]}
  1535 {i_draw_take}
  1585 {i_wbb_alloc_idx[3]}
  1620 {i_wbb_alloc_idx[2]}
  1665 {i_dom_cnt_rd_dom[7] i_wbb_alloc_idx[1]}
  1670 {i_wbb_alloc_idx[0]}
  1830 {i_maint_rdata[11] i_maint_rdata[12] i_maint_rdata[13] i_maint_rdata[14]}
  1845 {i_maint_rdata[34]}
  1850 {i_maint_rdata[15] i_maint_rdata[16] i_maint_rdata[17] i_maint_rdata[18] i_maint_rdata[19] i_maint_rdata[20] i_maint_rdata[21] i_maint_rdata[22] i_maint_rdata[23] i_maint_rdata[24] i_maint_rdata[25] i_maint_rdata[26] i_maint_rdata[27] i_maint_rdata[28] i_maint_rdata[29] i_maint_rdata[30] i_maint_rdata[31] i_maint_rdata[32] i_maint_rdata[33] i_maint_rdata[35] i_maint_rdata[36] i_maint_rdata[37] i_maint_rdata[38] i_maint_rdata[39] i_maint_rdata[40] i_maint_rdata[41] i_maint_rdata[42] i_maint_rdata[43] i_maint_rdata[44] i_maint_rdata[45] i_maint_rdata[46] i_maint_rdata[47] i_maint_rdata[48] i_maint_rdata[49] i_maint_rdata[50] i_maint_rdata[51] i_maint_rdata[52]}
  1865 {i_maint_rdata[53]}
  1870 {i_maint_rdata[58]}
  1875 {i_maint_rdata[54] i_maint_rdata[55] i_maint_rdata[56] i_maint_rdata[57] i_maint_rdata[59] i_maint_rdata[60]}
}

set budget_outputs {
   320 {o_maint[296]}
   335 {o_maint[294] o_maint[295]}
   340 {o_maint[301] o_resolved_valid}
   345 {o_maint[297] o_maint[298] o_maint[299] o_maint[300]}
   355 {o_maint[220]}
   360 {o_dcmd_valid}
   365 {o_maint[143] o_maint[144]}
   370 {o_maint[218] o_maint[219] o_maint[293]}
   375 {o_maint[290] o_maint[291] o_maint[292]}
   380 {o_maint[142]}
   385 {o_maint[145] o_maint[147] o_maint[149] o_maint[225]}
   390 {o_maint[68] o_maint[82] o_maint[146] o_maint[148] o_maint[221] o_maint[222] o_maint[223] o_maint[224] o_maint[303]}
   395 {o_maint[230] o_maint[234] o_maint[236]}
   400 {o_maint[66] o_maint[67] o_maint[76] o_maint[78] o_maint[84] o_maint[150] o_maint[151]}
   405 {o_maint[73] o_maint[80] o_maint[226] o_maint[228] o_maint[229] o_maint[231] o_maint[302]}
   410 {o_maint[2] o_maint[4] o_maint[70] o_maint[72] o_maint[140] o_maint[141] o_maint[154] o_maint[216] o_maint[217] o_maint[232] o_maint[233] o_maint[235] o_maint[237] o_maint[238]}
   415 {o_events[7] o_events[8] o_maint[8] o_maint[69] o_maint[71] o_maint[77] o_maint[79] o_maint[138] o_maint[156] o_maint[158] o_maint[214] o_maint[215]}
   420 {o_maint[6] o_maint[74] o_maint[81] o_maint[83] o_maint[85]}
   425 {o_maint[0] o_maint[5] o_maint[7] o_maint[75] o_maint[157]}
   430 {o_maint[9] o_maint[139] o_maint[152] o_maint[153] o_maint[194] o_maint[284]}
   435 {o_maint[1] o_maint[3] o_maint[10] o_maint[64] o_maint[160] o_maint[171] o_maint[179] o_maint[184]}
   440 {o_maint[86] o_maint[155] o_maint[167] o_maint[176] o_maint[180]}
   445 {o_maint[62] o_maint[63] o_maint[65] o_maint[89] o_maint[159] o_maint[161] o_maint[174] o_maint[186] o_maint[204] o_maint[209] o_maint[280]}
   450 {o_maint[162] o_maint[196] o_maint[201] o_maint[203] o_maint[267] o_maint[270] o_maint[275] o_maint[277] o_maint[285]}
   455 {o_maint[91] o_maint[126] o_maint[164] o_maint[169] o_maint[172] o_maint[177] o_maint[178] o_maint[183] o_maint[191] o_maint[205] o_maint[227] o_maint[262] o_maint[279] o_maint[287]}
   460 {o_maint[59] o_maint[92] o_maint[108] o_maint[115] o_maint[123] o_maint[130] o_maint[132] o_maint[182] o_maint[193] o_maint[199] o_maint[202] o_maint[206] o_maint[211] o_maint[213] o_maint[274]}
   465 {o_maint[93] o_maint[95] o_maint[96] o_maint[98] o_maint[107] o_maint[109] o_maint[110] o_maint[120] o_maint[133] o_maint[134] o_maint[166] o_maint[175] o_maint[185] o_maint[192] o_maint[208] o_maint[247] o_maint[248] o_maint[250] o_maint[257] o_maint[260] o_maint[269]}
   470 {o_maint[12] o_maint[14] o_maint[19] o_maint[32] o_maint[102] o_maint[116] o_maint[163] o_maint[165] o_maint[168] o_maint[170] o_maint[173] o_maint[181] o_maint[187] o_maint[190] o_maint[195] o_maint[197] o_maint[200] o_maint[207] o_maint[243] o_maint[255] o_maint[265] o_maint[266] o_maint[276] o_maint[282] o_maint[283]}
   475 {o_maint[29] o_maint[52] o_maint[88] o_maint[90] o_maint[94] o_maint[119] o_maint[122] o_maint[188] o_maint[198] o_maint[246] o_maint[249] o_maint[256] o_maint[273] o_maint[278] o_maint[281]}
   480 {o_maint[18] o_maint[30] o_maint[56] o_maint[100] o_maint[131] o_maint[189] o_maint[210] o_maint[263]}
   485 {o_maint[17] o_maint[20] o_maint[22] o_maint[31] o_maint[37] o_maint[39] o_maint[42] o_maint[49] o_maint[50] o_maint[87] o_maint[99] o_maint[105] o_maint[106] o_maint[112] o_maint[128] o_maint[240] o_maint[245] o_maint[251] o_maint[254] o_maint[261] o_maint[264] o_maint[271] o_maint[272] o_maint[286]}
   490 {o_maint[15] o_maint[23] o_maint[33] o_maint[58] o_maint[97] o_maint[101] o_maint[103] o_maint[125] o_maint[129] o_maint[212] o_maint[252] o_maint[259]}
   495 {o_maint[16] o_maint[40] o_maint[57] o_maint[104] o_maint[114] o_maint[121] o_maint[127] o_maint[135] o_maint[239] o_maint[242] o_maint[253] o_maint[288]}
   500 {o_maint[11] o_maint[36] o_maint[46] o_maint[61] o_maint[111] o_maint[117] o_maint[118]}
   505 {o_draw_scale[5] o_draw_scale[6] o_maint[13] o_maint[21] o_maint[27] o_maint[28] o_maint[47] o_maint[54]}
   510 {o_draw_scale[2] o_draw_scale[3] o_draw_scale[7] o_maint[24] o_maint[25] o_maint[113] o_maint[124] o_maint[136] o_maint[241] o_maint[268]}
   515 {o_draw_scale[1] o_draw_scale[4] o_maint[26] o_maint[34] o_maint[53] o_maint[55] o_maint[137] o_maint[244]}
   520 {o_maint[51] o_maint[60]}
   525 {o_draw_scale[0] o_maint[35] o_maint[38] o_maint[41] o_maint[43] o_maint[44] o_maint[258]}
   530 {o_draw_scale[9] o_maint[45] o_maint[48] o_maint[289]}
   540 {o_draw_scale[8]}
   545 {o_conflict_count[1] o_rcmd_ready}
   550 {o_conflict_count[2] o_dcmd[41]}
   560 {o_dcmd[33] o_draw_scale[11]}
   565 {o_resolved_seq[0] o_resolved_seq[1]}
   570 {o_conflict_count[3] o_dcmd[34] o_dcmd[36]}
   575 {o_dcmd[32] o_dcmd[38] o_dcmd[39] o_draw_scale[10]}
   580 {o_conflict_count[4] o_dcmd[31] o_dcmd[40] o_rel_done o_wbb_giveback}
   585 {o_conflict_count[0] o_resolved_seq[2]}
   590 {o_dcmd[37] o_draw_scale[13]}
   595 {o_resolved_seq[3] o_wbb_alloc_addr[24] o_wbb_alloc_addr[29]}
   600 {o_dcmd[35] o_wbb_alloc_addr[23] o_wbb_alloc_addr[26]}
   605 {o_conflict_count[5] o_conflict_count[6] o_draw_scale[12] o_wbb_alloc_addr[3] o_wbb_alloc_addr[7] o_wbb_alloc_addr[9] o_wbb_alloc_addr[13]}
   615 {o_conflict_count[7] o_draw_scale[14]}
   620 {o_resolved_seq[4] o_wbb_alloc_addr[19] o_wbb_alloc_addr[22]}
   625 {o_wbb_alloc_addr[16] o_wbb_alloc_addr[25] o_wbb_alloc_addr[38]}
   630 {o_dcmd[0] o_resolved_seq[5] o_wbb_alloc_addr[4] o_wbb_alloc_addr[8] o_wbb_alloc_addr[17] o_wbb_alloc_addr[18] o_wbb_alloc_addr[20] o_wbb_alloc_addr[21] o_wbb_alloc_addr[28]}
   635 {o_wbb_alloc_addr[2] o_wbb_alloc_addr[5] o_wbb_alloc_addr[6] o_wbb_alloc_addr[12] o_wbb_alloc_addr[15] o_wbb_alloc_addr[27] o_wbb_alloc_addr[33]}
   640 {o_conflict_count[8] o_conflict_count[9]}
   650 {o_dcmd[42] o_dcmd[43] o_wbb_alloc_addr[0] o_wbb_alloc_addr[1] o_wbb_alloc_addr[14] o_wbb_alloc_addr[34]}
   655 {o_wbb_alloc_addr[31] o_wbb_alloc_addr[32] o_wbb_alloc_addr[36]}
   660 {o_dcmd[25] o_dcmd[26] o_resolved_seq[6]}
   665 {o_conflict_count[10] o_dcmd[27]}
   670 {o_conflict_count[11] o_draw_scale[15] o_wbb_alloc_addr[11] o_wbb_alloc_addr[30] o_wbb_alloc_addr[35]}
   675 {o_maint_retire[1] o_resolved_seq[7] o_wbb_alloc_addr[10]}
   680 {o_wbb_alloc_addr[37] o_wbb_alloc_addr[40] o_wbb_alloc_addr[41]}
   685 {o_conflict_count[12]}
   700 {o_wbb_alloc_addr[39]}
   710 {o_conflict_count[13] o_maint_retire[0]}
   720 {o_conflict_count[14]}
   760 {o_conflict_count[15] o_conflict_count[17] o_dcmd[28]}
   765 {o_conflict_count[18]}
   785 {o_dcmd[29]}
   795 {o_wbb_alloc_trk[5]}
   810 {o_conflict_count[16]}
   815 {o_wbb_alloc_owned}
   820 {o_dcmd[30] o_wbb_alloc_trk[4]}
   850 {o_conflict_count[20]}
   855 {o_wbb_alloc_valid}
   860 {o_conflict_count[19]}
   865 {o_walk_rsp_line}
   870 {o_wbb_alloc_trk[1] o_wbb_alloc_trk[2]}
   875 {o_wbb_alloc_trk[0]}
   890 {o_walk_rsp_valid}
   915 {o_conflict_count[22]}
   920 {o_clear_done o_conflict_count[21] o_wbb_alloc_trk[3]}
   925 {o_dom_cnt_rsp_valid o_draw_fptr[0]}
   935 {o_draw_fptr[2]}
   940 {o_conflict_count[23]}
   960 {o_draw_fptr[6]}
   970 {o_conflict_count[24]}
   975 {o_draw_next_fptr[5]}
   980 {o_draw_next_fptr[4]}
   985 {o_conflict_count[25]}
   990 {o_draw_next_fptr[2]}
   995 {o_draw_fptr[4] o_draw_next_fptr[6]}
  1000 {o_draw_fptr[1]}
  1005 {o_conflict_count[26]}
  1015 {o_draw_fptr[5]}
  1020 {o_draw_next_fptr[0] o_move_done}
  1030 {o_draw_fptr[3]}
  1035 {o_draw_next_fptr[1] o_draw_next_fptr[3]}
  1075 {o_conflict_count[27]}
  1080 {o_draw_valid}
  1090 {o_conflict_count[28]}
  1115 {o_conflict_count[29]}
  1120 {o_dom_cnt_rsp_data[18] o_dom_cnt_rsp_data[20] o_dom_cnt_rsp_data[21] o_dom_cnt_rsp_data[23] o_dom_cnt_rsp_data[25] o_dom_cnt_rsp_data[27] o_dom_cnt_rsp_data[28] o_dom_cnt_rsp_data[31]}
  1130 {o_conflict_count[30] o_dom_cnt_rsp_data[24]}
  1140 {o_quiet}
  1180 {o_dcmd[1] o_dcmd[2] o_dcmd[3] o_dcmd[4] o_dcmd[5] o_dcmd[6] o_dcmd[7] o_dcmd[8] o_dom_cnt_rsp_data[1] o_dom_cnt_rsp_data[2] o_dom_cnt_rsp_data[6] o_dom_cnt_rsp_data[7] o_dom_cnt_rsp_data[9] o_draw_tie}
  1185 {o_dcmd[9] o_dcmd[11] o_dcmd[12] o_dcmd[15] o_dcmd[16] o_dcmd[24]}
  1195 {o_dom_cnt_rsp_data[12]}
  1200 {o_dcmd[10] o_dcmd[17] o_dcmd[18] o_dcmd[19] o_dcmd[20] o_dcmd[21] o_dcmd[22] o_dcmd[23]}
  1205 {o_dom_cnt_rsp_data[3] o_draw_next_tie}
  1210 {o_dom_cnt_rsp_data[10] o_dom_cnt_rsp_data[11]}
  1220 {o_conflict_count[31]}
  1240 {o_dom_cnt_rsp_data[14] o_dom_cnt_rsp_data[16] o_dom_cnt_rsp_data[17] o_dom_cnt_rsp_data[19] o_dom_cnt_rsp_data[29]}
  1245 {o_dom_cnt_rsp_data[13] o_dom_cnt_rsp_data[15]}
  1260 {o_dom_cnt_rsp_data[4] o_dom_cnt_rsp_data[26]}
  1265 {o_dom_cnt_rsp_data[8] o_dom_cnt_rsp_data[22] o_dom_cnt_rsp_data[30]}
  1295 {o_dom_cnt_rsp_data[0]}
  1315 {o_walk_rsp_addr[5] o_walk_rsp_dom[0] o_walk_rsp_dom[1] o_walk_rsp_dom[2] o_walk_rsp_dom[3] o_walk_rsp_dom[4] o_walk_rsp_dom[6] o_walk_rsp_dom[7]}
  1320 {o_walk_rsp_addr[0] o_walk_rsp_addr[1] o_walk_rsp_addr[2] o_walk_rsp_addr[3] o_walk_rsp_addr[4] o_walk_rsp_addr[6] o_walk_rsp_addr[7] o_walk_rsp_addr[8] o_walk_rsp_addr[9] o_walk_rsp_addr[10] o_walk_rsp_addr[11] o_walk_rsp_addr[12] o_walk_rsp_addr[13] o_walk_rsp_addr[14] o_walk_rsp_addr[15] o_walk_rsp_addr[16] o_walk_rsp_addr[17] o_walk_rsp_addr[18] o_walk_rsp_addr[19] o_walk_rsp_addr[20] o_walk_rsp_addr[21] o_walk_rsp_addr[22] o_walk_rsp_addr[23] o_walk_rsp_addr[24] o_walk_rsp_addr[25] o_walk_rsp_addr[26] o_walk_rsp_addr[27] o_walk_rsp_addr[28] o_walk_rsp_addr[29] o_walk_rsp_addr[30] o_walk_rsp_addr[31] o_walk_rsp_addr[32] o_walk_rsp_addr[33] o_walk_rsp_addr[34] o_walk_rsp_addr[35] o_walk_rsp_addr[36] o_walk_rsp_addr[37] o_walk_rsp_addr[38] o_walk_rsp_addr[39] o_walk_rsp_addr[40] o_walk_rsp_addr[41] o_walk_rsp_dom[5]}
  1345 {o_dom_cnt_rsp_data[5]}
  1545 {o_draw_next_valid}
  1575 {o_draw_empty}
  1705 {o_draw_next_fptr[8]}
  1730 {o_draw_next_fptr[7]}
  1755 {o_draw_fptr[8]}
  1765 {o_draw_next_fptr[9]}
  1790 {o_draw_fptr[7]}
  1800 {o_draw_fptr[9]}
  1825 {o_draw_next_fptr[10]}
  1840 {o_draw_fptr[10]}
  1895 {o_walk_rd_ready}
  1980 {o_move_ready}
  2045 {o_draw_locked}
  2065 {o_draw_next_locked}
  2175 {o_rel_ready}
}

