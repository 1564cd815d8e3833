# ==============================================================================
# dbl_data.sdc
# Port budgets of dbl_data, generated
# ==============================================================================

# Written by syn/port_budgets.tcl (make budgets), do not edit. Each value
# is the time in ps after the clock edge at which the signal crosses the
# port, and syn/dbl_top.sdc turns it into port delays. make pnr checks
# that the RTL below is the one it lays out.

# RTL d3918b8

set budget_inputs {
   340 {i_dec_valid}
   345 {i_trk_valid}
   360 {i_rep_valid}
   500 {i_slot_internal[33] i_slot_internal[35] i_slot_internal[38] i_slot_internal[41] i_slot_internal[43] i_slot_internal[46]}
   505 {i_slot_internal[34] i_slot_internal[42]}
   510 {i_slot_internal[36] i_slot_internal[39] i_slot_internal[44]}
   515 {i_slot_internal[32] i_slot_internal[47]}
   520 {i_slot_internal[37] i_slot_internal[40] i_slot_internal[45]}
   525 {i_slot_internal[1] i_slot_internal[3] i_slot_internal[6] i_slot_internal[9] i_slot_internal[11] i_slot_internal[14] i_slot_internal[17] i_slot_internal[19] i_slot_internal[25] i_slot_internal[27] i_slot_internal[30] i_slot_internal[49] i_slot_internal[51] i_slot_internal[57]}
   530 {i_slot_internal[2] i_slot_internal[10] i_slot_internal[18] i_slot_internal[22] i_slot_internal[23] i_slot_internal[26] i_slot_internal[31] i_slot_internal[50] i_slot_internal[54] i_slot_internal[58] i_slot_internal[59] i_slot_internal[62]}
   535 {i_slot_internal[4] i_slot_internal[7] i_slot_internal[15] i_slot_internal[20] i_slot_internal[28] i_slot_internal[52] i_slot_internal[55] i_slot_internal[60] i_slot_internal[63]}
   540 {i_slot_internal[0] i_slot_internal[12] i_slot_internal[16] i_slot_internal[24] i_slot_internal[48] i_slot_internal[56] i_trk_cmd[33]}
   545 {i_dec_cmd[33] i_dec_cmd[41] i_slot_internal[5] i_slot_internal[8] i_slot_internal[13] i_slot_internal[21] i_slot_internal[29] i_slot_internal[53] i_slot_internal[61] i_trk_cmd[41]}
   550 {i_rep_cmd[41]}
   555 {i_dec_cmd[34] i_dec_cmd[36]}
   560 {i_rep_cmd[33] i_trk_cmd[32] i_trk_cmd[34] i_trk_cmd[36]}
   565 {i_dec_cmd[31] i_dec_cmd[32] i_trk_cmd[31]}
   570 {i_dec_cmd[38] i_dec_cmd[40] i_rep_cmd[34] i_rep_cmd[36]}
   575 {i_dec_cmd[39] i_rep_cmd[32] i_rep_cmd[38] i_rep_cmd[39] i_trk_cmd[38] i_trk_cmd[39]}
   580 {i_rep_cmd[31] i_rep_cmd[40] i_trk_cmd[35]}
   585 {i_dec_cmd[35] i_dec_cmd[37] i_trk_cmd[40]}
   590 {i_rep_cmd[37]}
   595 {i_trk_cmd[37]}
   600 {i_rep_cmd[35]}
   625 {i_dec_cmd[0] i_dec_cmd[42]}
   630 {i_dec_cmd[44] i_rep_cmd[0]}
   635 {i_trk_cmd[25]}
   640 {i_trk_cmd[26] i_trk_cmd[27]}
   645 {i_dec_cmd[25] i_dec_cmd[26] i_dec_cmd[27]}
   650 {i_rep_cmd[42] i_rep_cmd[43]}
   660 {i_rep_cmd[25] i_rep_cmd[26]}
   665 {i_rep_cmd[27]}
   705 {i_rbeat_valid}
   735 {i_trk_cmd[28]}
   745 {i_dec_cmd[28]}
   755 {i_trk_cmd[29]}
   760 {i_rep_cmd[28]}
   765 {i_dec_cmd[29]}
   785 {i_rep_cmd[29]}
   795 {i_trk_cmd[30]}
   800 {i_dec_cmd[30]}
   820 {i_rep_cmd[30]}
   850 {i_trk_cmd[42]}
  1005 {i_rbeat[15] i_rbeat[16]}
  1140 {i_rbeat[26]}
  1145 {i_rbeat[28] i_rbeat[29] i_rbeat[30] i_rbeat[31] i_rbeat[32] i_rbeat[33] i_rbeat[34] i_rbeat[35] i_rbeat[36] i_rbeat[37] i_rbeat[38] i_rbeat[39] i_rbeat[40] i_rbeat[41] i_rbeat[42] i_rbeat[43] i_rbeat[44] i_rbeat[45] i_rbeat[46] i_rbeat[47] i_rbeat[48] i_rbeat[49] i_rbeat[50] i_rbeat[51] i_rbeat[52] i_rbeat[53] i_rbeat[54] i_rbeat[55] i_rbeat[56] i_rbeat[57] i_rbeat[58] i_rbeat[59] i_rbeat[60] i_rbeat[61] i_rbeat[62] i_rbeat[63] i_rbeat[64] i_rbeat[65] i_rbeat[66] i_rbeat[67] i_rbeat[68] i_rbeat[69] i_rbeat[70] i_rbeat[71] i_rbeat[72] i_rbeat[73] i_rbeat[74] i_rbeat[75] i_rbeat[76] i_rbeat[77] i_rbeat[78] i_rbeat[79] i_rbeat[80] i_rbeat[81] i_rbeat[82] i_rbeat[83] i_rbeat[84] i_rbeat[85] i_rbeat[86] i_rbeat[87] i_rbeat[88] i_rbeat[89] i_rbeat[90] i_rbeat[91] i_rbeat[92] i_rbeat[93] i_rbeat[94] i_rbeat[95] i_rbeat[96] i_rbeat[97] i_rbeat[98] i_rbeat[99] i_rbeat[100] i_rbeat[101] i_rbeat[102] i_rbeat[103] i_rbeat[104] i_rbeat[105] i_rbeat[106] i_rbeat[107] i_rbeat[108] i_rbeat[109] i_rbeat[110] i_rbeat[111] i_rbeat[112] i_rbeat[113] i_rbeat[114] i_rbeat[115] i_rbeat[116] i_rbeat[117] i_rbeat[118] i_rbeat[119] i_rbeat[120] i_rbeat[121] i_rbeat[122] i_rbeat[123] i_rbeat[124] i_rbeat[125] i_rbeat[126] i_rbeat[127] i_rbeat[128] i_rbeat[129] i_rbeat[130] i_rbeat[131] i_rbeat[132] i_rbeat[133] i_rbeat[134] i_rbeat[135] i_rbeat[136] i_rbeat[137] i_rbeat[138] i_rbeat[139] i_rbeat[140] i_rbeat[141] i_rbeat[142] i_rbeat[143] i_rbeat[144] i_rbeat[145] i_rbeat[146] i_rbeat[147] i_rbeat[148] i_rbeat[149] i_rbeat[150] i_rbeat[151] i_rbeat[152] i_rbeat[153] i_rbeat[154] i_rbeat[155] i_rbeat[156] i_rbeat[157] i_rbeat[158] i_rbeat[159] i_rbeat[160] i_rbeat[161] i_rbeat[162] i_rbeat[163] i_rbeat[164] i_rbeat[165] i_rbeat[166] i_rbeat[167] i_rbeat[168] i_rbeat[169] i_rbeat[170] i_rbeat[171] i_rbeat[172] i_rbeat[173] i_rbeat[174] i_rbeat[175] i_rbeat[176] i_rbeat[177] i_rbeat[178] i_rbeat[179] i_rbeat[180] i_rbeat[181] i_rbeat[182] i_rbeat[183] i_rbeat[184] i_rbeat[185] i_rbeat[186] i_rbeat[187] i_rbeat[188] i_rbeat[189] i_rbeat[190] i_rbeat[191] i_rbeat[192] i_rbeat[193] i_rbeat[194] i_rbeat[195] i_rbeat[196] i_rbeat[197] i_rbeat[198] i_rbeat[199] i_rbeat[200] i_rbeat[201] i_rbeat[202] i_rbeat[203] i_rbeat[204] i_rbeat[205] i_rbeat[206] i_rbeat[207] i_rbeat[208] i_rbeat[209] i_rbeat[210] i_rbeat[211] i_rbeat[212] i_rbeat[213] i_rbeat[214] i_rbeat[215] i_rbeat[216] i_rbeat[217] i_rbeat[218] i_rbeat[219] i_rbeat[220] i_rbeat[221] i_rbeat[222] i_rbeat[223] i_rbeat[224] i_rbeat[225] i_rbeat[226] i_rbeat[227] i_rbeat[228] i_rbeat[229] i_rbeat[230] i_rbeat[231] i_rbeat[232] i_rbeat[233] i_rbeat[234] i_rbeat[235] i_rbeat[236] i_rbeat[237] i_rbeat[238] i_rbeat[239] i_rbeat[240] i_rbeat[241] i_rbeat[242] i_rbeat[243] i_rbeat[244] i_rbeat[245] i_rbeat[246] i_rbeat[247] i_rbeat[248] i_rbeat[249] i_rbeat[250] i_rbeat[251] i_rbeat[252] i_rbeat[253] i_rbeat[254] i_rbeat[255] i_rbeat[256] i_rbeat[257] i_rbeat[258] i_rbeat[259] i_rbeat[260] i_rbeat[261] i_rbeat[262] i_rbeat[263] i_rbeat[264] i_rbeat[265] i_rbeat[266] i_rbeat[267] i_rbeat[268] i_rbeat[269] i_rbeat[270] i_rbeat[271] i_rbeat[272] i_rbeat[273] i_rbeat[274] i_rbeat[275] i_rbeat[276] i_rbeat[277] i_rbeat[278] i_rbeat[279] i_rbeat[280] i_rbeat[281] i_rbeat[282] i_rbeat[283]}
  1170 {i_dec_cmd[13]}
  1175 {i_dec_cmd[1] i_dec_cmd[2] i_dec_cmd[3] i_dec_cmd[4] i_dec_cmd[5] i_dec_cmd[6] i_dec_cmd[7] i_dec_cmd[8] i_dec_cmd[14] i_dec_cmd[15] i_dec_cmd[16] i_dec_cmd[17] i_dec_cmd[18] i_dec_cmd[19] i_dec_cmd[20] i_dec_cmd[21] i_dec_cmd[22] i_dec_cmd[23] i_dec_cmd[24] i_trk_cmd[1] i_trk_cmd[6] i_trk_cmd[7] i_trk_cmd[13] i_trk_cmd[15] i_trk_cmd[16] i_trk_cmd[17] i_trk_cmd[18] i_trk_cmd[20] i_trk_cmd[21]}
  1180 {i_rep_cmd[1] i_rep_cmd[2] i_rep_cmd[3] i_rep_cmd[4] i_rep_cmd[5] i_rep_cmd[6] i_rep_cmd[7] i_rep_cmd[8]}
  1185 {i_rep_cmd[9] i_rep_cmd[11] i_rep_cmd[12] i_rep_cmd[15] i_rep_cmd[16] i_rep_cmd[24] i_trk_cmd[2] i_trk_cmd[5]}
  1195 {i_trk_cmd[3] i_trk_cmd[4] i_trk_cmd[8] i_trk_cmd[9] i_trk_cmd[10] i_trk_cmd[11] i_trk_cmd[12] i_trk_cmd[19] i_trk_cmd[22] i_trk_cmd[23]}
  1200 {i_rep_cmd[10] i_rep_cmd[17] i_rep_cmd[18] i_rep_cmd[19] i_rep_cmd[20] i_rep_cmd[21] i_rep_cmd[22] i_rep_cmd[23] i_trk_cmd[24]}
  1225 {i_rbeat[285] i_rbeat[286] i_rbeat[287] i_rbeat[288] i_rbeat[289]}
  1320 {i_rbeat[27]}
  1395 {i_rbeat[284]}
  1555 {i_rbeat[14]}
  1600 {i_pool_rd_data[36] i_pool_rd_data[44] i_pool_rd_data[50] i_pool_rd_data[57]}
  1605 {i_pool_rd_data[53] i_pool_rd_data[244] i_pool_rd_data[255] i_pool_rd_data[382]}
  1615 {i_pool_rd_be[1] i_pool_rd_be[3] i_pool_rd_be[4] i_pool_rd_be[5] i_pool_rd_be[7] i_pool_rd_be[10] i_pool_rd_be[11] i_pool_rd_be[12] i_pool_rd_be[13] i_pool_rd_be[14] i_pool_rd_be[16] i_pool_rd_be[19] i_pool_rd_be[21] i_pool_rd_be[22] i_pool_rd_be[23] i_pool_rd_be[24] i_pool_rd_be[25] i_pool_rd_be[26] i_pool_rd_be[27] i_pool_rd_be[31] i_pool_rd_data[66] i_pool_rd_data[89]}
  1620 {i_pool_rd_be[0] i_pool_rd_be[9] i_pool_rd_be[32] i_pool_rd_be[34] i_pool_rd_be[35] i_pool_rd_be[39] i_pool_rd_be[41] i_pool_rd_be[43] i_pool_rd_be[45] i_pool_rd_be[46] i_pool_rd_be[47] i_pool_rd_be[48] i_pool_rd_be[51] i_pool_rd_be[52] i_pool_rd_be[53] i_pool_rd_be[55] i_pool_rd_be[56] i_pool_rd_be[57] i_pool_rd_be[60] i_pool_rd_be[61] i_pool_rd_be[63] i_pool_rd_data[336] i_pool_rd_data[352] i_pool_rd_data[363] i_pool_rd_data[364] i_pool_rd_data[371] i_pool_rd_data[476] i_pool_rd_data[486] i_pool_rd_data[503] i_pool_rd_data[507] i_pool_rd_data[508]}
  1625 {i_pool_rd_data[101] i_pool_rd_data[110] i_pool_rd_data[111] i_pool_rd_data[120] i_pool_rd_data[159] i_pool_rd_data[205] i_pool_rd_data[221] i_pool_rd_data[231] i_pool_rd_data[236] i_pool_rd_data[254] i_rbeat[25]}
  1630 {i_pool_rd_be[2] i_pool_rd_be[6] i_pool_rd_be[8] i_pool_rd_be[15] i_pool_rd_be[17] i_pool_rd_be[18] i_pool_rd_be[20] i_pool_rd_be[28] i_pool_rd_be[29] i_pool_rd_be[30] i_pool_rd_data[2] i_pool_rd_data[3] i_pool_rd_data[5] i_pool_rd_data[6] i_pool_rd_data[10] i_pool_rd_data[11] i_pool_rd_data[12] i_pool_rd_data[13] i_pool_rd_data[15] i_pool_rd_data[16] i_pool_rd_data[17] i_pool_rd_data[18] i_pool_rd_data[22] i_pool_rd_data[26] i_pool_rd_data[27] i_pool_rd_data[29] i_pool_rd_data[30] i_pool_rd_data[31] i_pool_rd_data[33] i_pool_rd_data[35] i_pool_rd_data[37] i_pool_rd_data[40] i_pool_rd_data[41] i_pool_rd_data[43] i_pool_rd_data[45] i_pool_rd_data[46] i_pool_rd_data[47] i_pool_rd_data[48] i_pool_rd_data[49] i_pool_rd_data[51] i_pool_rd_data[54] i_pool_rd_data[56] i_pool_rd_data[59] i_pool_rd_data[60] i_pool_rd_data[62] i_pool_rd_data[65] i_pool_rd_data[67] i_pool_rd_data[68] i_pool_rd_data[69] i_pool_rd_data[70] i_pool_rd_data[71] i_pool_rd_data[72] i_pool_rd_data[73] i_pool_rd_data[74] i_pool_rd_data[77] i_pool_rd_data[80] i_pool_rd_data[82] i_pool_rd_data[83] i_pool_rd_data[84] i_pool_rd_data[85] i_pool_rd_data[86] i_pool_rd_data[87] i_pool_rd_data[88] i_pool_rd_data[92] i_pool_rd_data[93] i_pool_rd_data[95] i_pool_rd_data[96] i_pool_rd_data[97] i_pool_rd_data[98] i_pool_rd_data[99] i_pool_rd_data[100] i_pool_rd_data[102] i_pool_rd_data[103] i_pool_rd_data[104] i_pool_rd_data[105] i_pool_rd_data[107] i_pool_rd_data[108] i_pool_rd_data[109] i_pool_rd_data[113] i_pool_rd_data[114] i_pool_rd_data[115] i_pool_rd_data[116] i_pool_rd_data[117] i_pool_rd_data[118] i_pool_rd_data[119] i_pool_rd_data[121] i_pool_rd_data[122] i_pool_rd_data[123] i_pool_rd_data[125] i_pool_rd_data[127] i_pool_rd_data[128] i_pool_rd_data[129] i_pool_rd_data[131] i_pool_rd_data[132] i_pool_rd_data[134] i_pool_rd_data[137] i_pool_rd_data[138] i_pool_rd_data[139] i_pool_rd_data[141] i_pool_rd_data[144] i_pool_rd_data[146] i_pool_rd_data[147] i_pool_rd_data[148] i_pool_rd_data[150] i_pool_rd_data[153] i_pool_rd_data[155] i_pool_rd_data[157] i_pool_rd_data[158] i_pool_rd_data[160] i_pool_rd_data[161] i_pool_rd_data[162] i_pool_rd_data[165] i_pool_rd_data[167] i_pool_rd_data[168] i_pool_rd_data[171] i_pool_rd_data[175] i_pool_rd_data[176] i_pool_rd_data[177] i_pool_rd_data[181] i_pool_rd_data[182] i_pool_rd_data[183] i_pool_rd_data[184] i_pool_rd_data[186] i_pool_rd_data[192] i_pool_rd_data[193] i_pool_rd_data[194] i_pool_rd_data[195] i_pool_rd_data[196] i_pool_rd_data[197] i_pool_rd_data[198] i_pool_rd_data[199] i_pool_rd_data[200] i_pool_rd_data[201] i_pool_rd_data[202] i_pool_rd_data[206] i_pool_rd_data[207] i_pool_rd_data[208] i_pool_rd_data[209] i_pool_rd_data[210] i_pool_rd_data[211] i_pool_rd_data[212] i_pool_rd_data[213] i_pool_rd_data[214] i_pool_rd_data[215] i_pool_rd_data[216] i_pool_rd_data[218] i_pool_rd_data[219] i_pool_rd_data[220] i_pool_rd_data[223] i_pool_rd_data[224] i_pool_rd_data[225] i_pool_rd_data[226] i_pool_rd_data[227] i_pool_rd_data[228] i_pool_rd_data[229] i_pool_rd_data[230] i_pool_rd_data[232] i_pool_rd_data[234] i_pool_rd_data[235] i_pool_rd_data[237] i_pool_rd_data[238] i_pool_rd_data[239] i_pool_rd_data[240] i_pool_rd_data[241] i_pool_rd_data[242] i_pool_rd_data[243] i_pool_rd_data[245] i_pool_rd_data[246] i_pool_rd_data[247] i_pool_rd_data[248] i_pool_rd_data[249] i_pool_rd_data[250] i_pool_rd_data[252] i_pool_rd_data[253]}
  1635 {i_pool_rd_be[33] i_pool_rd_be[36] i_pool_rd_be[37] i_pool_rd_be[38] i_pool_rd_be[40] i_pool_rd_be[42] i_pool_rd_be[44] i_pool_rd_be[49] i_pool_rd_be[50] i_pool_rd_be[54] i_pool_rd_be[58] i_pool_rd_be[59] i_pool_rd_be[62] i_pool_rd_data[0] i_pool_rd_data[1] i_pool_rd_data[4] i_pool_rd_data[7] i_pool_rd_data[8] i_pool_rd_data[9] i_pool_rd_data[14] i_pool_rd_data[19] i_pool_rd_data[20] i_pool_rd_data[21] i_pool_rd_data[23] i_pool_rd_data[24] i_pool_rd_data[25] i_pool_rd_data[28] i_pool_rd_data[32] i_pool_rd_data[34] i_pool_rd_data[38] i_pool_rd_data[39] i_pool_rd_data[42] i_pool_rd_data[52] i_pool_rd_data[55] i_pool_rd_data[58] i_pool_rd_data[61] i_pool_rd_data[63] i_pool_rd_data[64] i_pool_rd_data[75] i_pool_rd_data[76] i_pool_rd_data[78] i_pool_rd_data[79] i_pool_rd_data[81] i_pool_rd_data[90] i_pool_rd_data[91] i_pool_rd_data[94] i_pool_rd_data[106] i_pool_rd_data[112] i_pool_rd_data[124] i_pool_rd_data[126] i_pool_rd_data[130] i_pool_rd_data[133] i_pool_rd_data[135] i_pool_rd_data[136] i_pool_rd_data[140] i_pool_rd_data[142] i_pool_rd_data[143] i_pool_rd_data[145] i_pool_rd_data[149] i_pool_rd_data[151] i_pool_rd_data[152] i_pool_rd_data[154] i_pool_rd_data[156] i_pool_rd_data[163] i_pool_rd_data[164] i_pool_rd_data[166] i_pool_rd_data[169] i_pool_rd_data[170] i_pool_rd_data[172] i_pool_rd_data[173] i_pool_rd_data[174] i_pool_rd_data[178] i_pool_rd_data[179] i_pool_rd_data[180] i_pool_rd_data[185] i_pool_rd_data[187] i_pool_rd_data[188] i_pool_rd_data[189] i_pool_rd_data[190] i_pool_rd_data[191] i_pool_rd_data[251] i_pool_rd_data[257] i_pool_rd_data[258] i_pool_rd_data[261] i_pool_rd_data[262] i_pool_rd_data[263] i_pool_rd_data[264] i_pool_rd_data[265] i_pool_rd_data[266] i_pool_rd_data[267] i_pool_rd_data[268] i_pool_rd_data[270] i_pool_rd_data[271] i_pool_rd_data[272] i_pool_rd_data[273] i_pool_rd_data[274] i_pool_rd_data[276] i_pool_rd_data[277] i_pool_rd_data[278] i_pool_rd_data[279] i_pool_rd_data[280] i_pool_rd_data[281] i_pool_rd_data[282] i_pool_rd_data[283] i_pool_rd_data[284] i_pool_rd_data[285] i_pool_rd_data[286] i_pool_rd_data[287] i_pool_rd_data[288] i_pool_rd_data[289] i_pool_rd_data[290] i_pool_rd_data[292] i_pool_rd_data[293] i_pool_rd_data[294] i_pool_rd_data[295] i_pool_rd_data[296] i_pool_rd_data[297] i_pool_rd_data[298] i_pool_rd_data[299] i_pool_rd_data[301] i_pool_rd_data[302] i_pool_rd_data[303] i_pool_rd_data[304] i_pool_rd_data[305] i_pool_rd_data[306] i_pool_rd_data[307] i_pool_rd_data[308] i_pool_rd_data[309] i_pool_rd_data[310] i_pool_rd_data[311] i_pool_rd_data[312] i_pool_rd_data[317] i_pool_rd_data[319] i_pool_rd_data[320] i_pool_rd_data[321] i_pool_rd_data[322] i_pool_rd_data[323] i_pool_rd_data[324] i_pool_rd_data[325] i_pool_rd_data[326] i_pool_rd_data[327] i_pool_rd_data[328] i_pool_rd_data[329] i_pool_rd_data[330] i_pool_rd_data[331] i_pool_rd_data[332] i_pool_rd_data[333] i_pool_rd_data[334] i_pool_rd_data[335] i_pool_rd_data[337] i_pool_rd_data[338] i_pool_rd_data[339] i_pool_rd_data[340] i_pool_rd_data[341] i_pool_rd_data[342] i_pool_rd_data[343] i_pool_rd_data[344] i_pool_rd_data[345] i_pool_rd_data[346] i_pool_rd_data[347] i_pool_rd_data[348] i_pool_rd_data[349] i_pool_rd_data[350] i_pool_rd_data[351] i_pool_rd_data[353] i_pool_rd_data[354] i_pool_rd_data[355] i_pool_rd_data[356] i_pool_rd_data[357] i_pool_rd_data[358] i_pool_rd_data[359] i_pool_rd_data[360] i_pool_rd_data[361] i_pool_rd_data[362] i_pool_rd_data[365] i_pool_rd_data[366] i_pool_rd_data[367] i_pool_rd_data[368] i_pool_rd_data[369] i_pool_rd_data[370] i_pool_rd_data[372] i_pool_rd_data[373] i_pool_rd_data[374] i_pool_rd_data[375] i_pool_rd_data[376] i_pool_rd_data[377] i_pool_rd_data[378] i_pool_rd_data[379] i_pool_rd_data[380] i_pool_rd_data[381] i_pool_rd_data[383] i_pool_rd_data[384] i_pool_rd_data[385] i_pool_rd_data[386] i_pool_rd_data[387] i_pool_rd_data[388] i_pool_rd_data[389] i_pool_rd_data[390] i_pool_rd_data[391] i_pool_rd_data[392] i_pool_rd_data[393] i_pool_rd_data[394] i_pool_rd_data[395] i_pool_rd_data[396] i_pool_rd_data[397] i_pool_rd_data[398] i_pool_rd_data[399] i_pool_rd_data[400] i_pool_rd_data[401] i_pool_rd_data[402] i_pool_rd_data[403] i_pool_rd_data[404] i_pool_rd_data[405] i_pool_rd_data[406] i_pool_rd_data[407] i_pool_rd_data[408] i_pool_rd_data[409] i_pool_rd_data[410] i_pool_rd_data[411] i_pool_rd_data[412] i_pool_rd_data[413] i_pool_rd_data[414] i_pool_rd_data[415] i_pool_rd_data[416] i_pool_rd_data[417] i_pool_rd_data[418] i_pool_rd_data[419] i_pool_rd_data[420] i_pool_rd_data[421] i_pool_rd_data[422] i_pool_rd_data[423] i_pool_rd_data[424] i_pool_rd_data[425] i_pool_rd_data[426] i_pool_rd_data[427] i_pool_rd_data[428] i_pool_rd_data[429] i_pool_rd_data[430] i_pool_rd_data[431] i_pool_rd_data[432] i_pool_rd_data[433] i_pool_rd_data[434] i_pool_rd_data[435] i_pool_rd_data[436] i_pool_rd_data[437] i_pool_rd_data[438] i_pool_rd_data[439] i_pool_rd_data[440] i_pool_rd_data[441] i_pool_rd_data[442] i_pool_rd_data[443] i_pool_rd_data[444] i_pool_rd_data[445] i_pool_rd_data[446] i_pool_rd_data[447] i_pool_rd_data[448] i_pool_rd_data[449] i_pool_rd_data[450] i_pool_rd_data[451] i_pool_rd_data[452] i_pool_rd_data[453] i_pool_rd_data[454] i_pool_rd_data[455] i_pool_rd_data[456] i_pool_rd_data[457] i_pool_rd_data[458] i_pool_rd_data[459] i_pool_rd_data[460] i_pool_rd_data[461] i_pool_rd_data[462] i_pool_rd_data[463] i_pool_rd_data[464] i_pool_rd_data[465] i_pool_rd_data[466] i_pool_rd_data[467] i_pool_rd_data[468] i_pool_rd_data[469] i_pool_rd_data[470] i_pool_rd_data[471] i_pool_rd_data[472] i_pool_rd_data[473] i_pool_rd_data[474] i_pool_rd_data[475] i_pool_rd_data[477] i_pool_rd_data[478] i_pool_rd_data[479] i_pool_rd_data[480] i_pool_rd_data[481] i_pool_rd_data[482] i_pool_rd_data[483] i_pool_rd_data[484] i_pool_rd_data[485] i_pool_rd_data[487] i_pool_rd_data[488] i_pool_rd_data[489] i_pool_rd_data[490] i_pool_rd_data[491] i_pool_rd_data[492] i_pool_rd_data[493] i_pool_rd_data[494] i_pool_rd_data[495] i_pool_rd_data[496] i_pool_rd_data[497] i_pool_rd_data[498] i_pool_rd_data[499] i_pool_rd_data[500] i_pool_rd_data[501] i_pool_rd_data[502] i_pool_rd_data[504] i_pool_rd_data[505] i_pool_rd_data[506] i_pool_rd_data[509] i_pool_rd_data[511]}
  1640 {i_pool_rd_data[256] i_pool_rd_data[259] i_pool_rd_data[260] i_pool_rd_data[269] i_pool_rd_data[275] i_pool_rd_data[291] i_pool_rd_data[300] i_pool_rd_data[313] i_pool_rd_data[314] i_pool_rd_data[315] i_pool_rd_data[316] i_pool_rd_data[318] i_pool_rd_data[510]}
  1645 {i_pool_rd_data[203] i_pool_rd_data[204] i_pool_rd_data[217] i_pool_rd_data[222] i_pool_rd_data[233]}
  1690 {i_rbeat[24]}
  1715 {i_rbeat[22]}
  1725 {i_rbeat[17] i_rbeat[18] i_rbeat[19] i_rbeat[20] i_rbeat[21] i_rbeat[23]}
  1880 {i_rbeat[9] i_rbeat[10] i_rbeat[11] i_rbeat[12] i_rbeat[13]}
  1915 {i_rbeat[0] i_rbeat[5]}
  1930 {i_rbeat[1] i_rbeat[2] i_rbeat[3] i_rbeat[4] i_rbeat[8]}
  1940 {i_rbeat[6] i_rbeat[7]}
}

set budget_outputs {
   515 {o_rsp_done[2]}
   520 {o_rsp_done[3]}
   545 {o_rsp_done[4]}
   620 {o_rsp_done[7]}
   630 {o_rsp_done[6]}
   640 {o_rsp_done[5]}
   655 {o_rsp_done_valid}
   690 {o_rsp_done[0] o_rsp_done[1]}
   820 {o_rsp_placed[4]}
   840 {o_rsp_queued[0]}
   855 {o_rsp_placed[0]}
   865 {o_rsp_queued[1]}
   880 {o_dec_ready}
   895 {o_rsp_placed[1]}
   900 {o_rsp_queued[2]}
   915 {o_rsp_placed[2]}
   945 {o_rsp_placed[3] o_rsp_queued[3]}
   980 {o_wbb_wr[291]}
   995 {o_wbb_wr_valid}
  1000 {o_rsp_queued[4]}
  1015 {o_wbb_wr[292]}
  1040 {o_wbb_wr[289]}
  1070 {o_wbb_wr[290]}
  1095 {o_wbb_wr[288]}
  1115 {o_trk_ready}
  1195 {o_rep_ready}
  1220 {o_mark_valid}
  1310 {o_wbb_wr[32] o_wbb_wr[33] o_wbb_wr[34] o_wbb_wr[35] o_wbb_wr[36] o_wbb_wr[37] o_wbb_wr[38] o_wbb_wr[39] o_wbb_wr[40] o_wbb_wr[41] o_wbb_wr[42] o_wbb_wr[43] o_wbb_wr[44] o_wbb_wr[64] o_wbb_wr[83] o_wbb_wr[84] o_wbb_wr[85] o_wbb_wr[87] o_wbb_wr[88] o_wbb_wr[89] o_wbb_wr[90] o_wbb_wr[91] o_wbb_wr[93] o_wbb_wr[94] o_wbb_wr[95] o_wbb_wr[96] o_wbb_wr[97] o_wbb_wr[98] o_wbb_wr[99] o_wbb_wr[100] o_wbb_wr[101] o_wbb_wr[102] o_wbb_wr[104] o_wbb_wr[105] o_wbb_wr[106] o_wbb_wr[110] o_wbb_wr[111] o_wbb_wr[112] o_wbb_wr[113] o_wbb_wr[114] o_wbb_wr[115] o_wbb_wr[116] o_wbb_wr[117] o_wbb_wr[119] o_wbb_wr[120] o_wbb_wr[121] o_wbb_wr[122] o_wbb_wr[123] o_wbb_wr[124] o_wbb_wr[125] o_wbb_wr[126] o_wbb_wr[127] o_wbb_wr[128] o_wbb_wr[130] o_wbb_wr[131] o_wbb_wr[132] o_wbb_wr[133] o_wbb_wr[134] o_wbb_wr[135] o_wbb_wr[136] o_wbb_wr[138] o_wbb_wr[139] o_wbb_wr[140] o_wbb_wr[141] o_wbb_wr[142] o_wbb_wr[154] o_wbb_wr[157] o_wbb_wr[164] o_wbb_wr[170] o_wbb_wr[171] o_wbb_wr[173] o_wbb_wr[174] o_wbb_wr[175] o_wbb_wr[176] o_wbb_wr[177] o_wbb_wr[178] o_wbb_wr[182] o_wbb_wr[183] o_wbb_wr[184] o_wbb_wr[185] o_wbb_wr[186] o_wbb_wr[190] o_wbb_wr[193] o_wbb_wr[194] o_wbb_wr[257] o_wbb_wr[259] o_wbb_wr[262] o_wbb_wr[266] o_wbb_wr[270]}
  1315 {o_mark_seq[0] o_mark_seq[1] o_mark_seq[2] o_mark_seq[3] o_mark_seq[4] o_mark_seq[5] o_mark_seq[6] o_mark_seq[7]}
  1320 {o_wbb_wr[0] o_wbb_wr[1] o_wbb_wr[2] o_wbb_wr[3] o_wbb_wr[4] o_wbb_wr[5] o_wbb_wr[6] o_wbb_wr[7] o_wbb_wr[8] o_wbb_wr[9] o_wbb_wr[10] o_wbb_wr[11] o_wbb_wr[12] o_wbb_wr[13] o_wbb_wr[14] o_wbb_wr[15] o_wbb_wr[16] o_wbb_wr[17] o_wbb_wr[18] o_wbb_wr[19] o_wbb_wr[20] o_wbb_wr[21] o_wbb_wr[22] o_wbb_wr[23] o_wbb_wr[24] o_wbb_wr[25] o_wbb_wr[26] o_wbb_wr[27] o_wbb_wr[28] o_wbb_wr[29] o_wbb_wr[30] o_wbb_wr[31] o_wbb_wr[45] o_wbb_wr[46] o_wbb_wr[47] o_wbb_wr[48] o_wbb_wr[49] o_wbb_wr[50] o_wbb_wr[51] o_wbb_wr[52] o_wbb_wr[53] o_wbb_wr[54] o_wbb_wr[55] o_wbb_wr[56] o_wbb_wr[57] o_wbb_wr[58] o_wbb_wr[59] o_wbb_wr[60] o_wbb_wr[61] o_wbb_wr[62] o_wbb_wr[63] o_wbb_wr[65] o_wbb_wr[66] o_wbb_wr[67] o_wbb_wr[68] o_wbb_wr[69] o_wbb_wr[70] o_wbb_wr[71] o_wbb_wr[72] o_wbb_wr[73] o_wbb_wr[74] o_wbb_wr[75] o_wbb_wr[76] o_wbb_wr[77] o_wbb_wr[78] o_wbb_wr[79] o_wbb_wr[80] o_wbb_wr[81] o_wbb_wr[82] o_wbb_wr[86] o_wbb_wr[92] o_wbb_wr[103] o_wbb_wr[107] o_wbb_wr[108] o_wbb_wr[109] o_wbb_wr[118] o_wbb_wr[129] o_wbb_wr[137] o_wbb_wr[143] o_wbb_wr[144] o_wbb_wr[145] o_wbb_wr[146] o_wbb_wr[147] o_wbb_wr[148] o_wbb_wr[149] o_wbb_wr[150] o_wbb_wr[151] o_wbb_wr[152] o_wbb_wr[153] o_wbb_wr[155] o_wbb_wr[156] o_wbb_wr[158] o_wbb_wr[159] o_wbb_wr[160] o_wbb_wr[161] o_wbb_wr[162] o_wbb_wr[163] o_wbb_wr[165] o_wbb_wr[166] o_wbb_wr[167] o_wbb_wr[168] o_wbb_wr[169] o_wbb_wr[172] o_wbb_wr[179] o_wbb_wr[180] o_wbb_wr[181] o_wbb_wr[187] o_wbb_wr[188] o_wbb_wr[189] o_wbb_wr[191] o_wbb_wr[192] o_wbb_wr[195] o_wbb_wr[196] o_wbb_wr[197] o_wbb_wr[198] o_wbb_wr[199] o_wbb_wr[200] o_wbb_wr[201] o_wbb_wr[202] o_wbb_wr[203] o_wbb_wr[204] o_wbb_wr[205] o_wbb_wr[206] o_wbb_wr[207] o_wbb_wr[208] o_wbb_wr[209] o_wbb_wr[210] o_wbb_wr[211] o_wbb_wr[212] o_wbb_wr[213] o_wbb_wr[214] o_wbb_wr[215] o_wbb_wr[216] o_wbb_wr[217] o_wbb_wr[218] o_wbb_wr[219] o_wbb_wr[220] o_wbb_wr[221] o_wbb_wr[222] o_wbb_wr[223] o_wbb_wr[224] o_wbb_wr[225] o_wbb_wr[226] o_wbb_wr[227] o_wbb_wr[228] o_wbb_wr[229] o_wbb_wr[230] o_wbb_wr[231] o_wbb_wr[232] o_wbb_wr[233] o_wbb_wr[234] o_wbb_wr[235] o_wbb_wr[236] o_wbb_wr[237] o_wbb_wr[238] o_wbb_wr[239] o_wbb_wr[240] o_wbb_wr[241] o_wbb_wr[242] o_wbb_wr[243] o_wbb_wr[244] o_wbb_wr[245] o_wbb_wr[246] o_wbb_wr[247] o_wbb_wr[248] o_wbb_wr[249] o_wbb_wr[250] o_wbb_wr[251] o_wbb_wr[252] o_wbb_wr[253] o_wbb_wr[254] o_wbb_wr[255] o_wbb_wr[256] o_wbb_wr[258] o_wbb_wr[260] o_wbb_wr[261] o_wbb_wr[263] o_wbb_wr[264] o_wbb_wr[265] o_wbb_wr[267] o_wbb_wr[268] o_wbb_wr[269] o_wbb_wr[271] o_wbb_wr[272] o_wbb_wr[273] o_wbb_wr[274] o_wbb_wr[275] o_wbb_wr[276] o_wbb_wr[277] o_wbb_wr[278] o_wbb_wr[279] o_wbb_wr[280] o_wbb_wr[281] o_wbb_wr[282] o_wbb_wr[283] o_wbb_wr[284] o_wbb_wr[285] o_wbb_wr[286] o_wbb_wr[287]}
  1380 {o_rbeat_ready}
  1825 {o_pool_rd_slot[3] o_pool_rd_slot[4] o_pool_rd_slot[5]}
  1840 {o_pool_rd_slot[0] o_pool_rd_slot[1] o_pool_rd_slot[2]}
  1995 {o_pool_rd_en}
}

