# ==============================================================================
# dbl_tag.sdc
# Port budgets of dbl_tag, generated
# ==============================================================================

# Written by syn/port_budgets.tcl (make budgets), do not edit. Each value
# is the time in ps after the clock edge at which the signal crosses the
# port, and syn/dbl_top.sdc turns it into port delays. make pnr checks
# that the RTL below is the one it lays out.

# RTL d3918b8

set budget_inputs {
   320 {i_maint[296] i_search[7]}
   325 {i_search[0]}
   335 {i_maint[294] i_maint[295]}
   340 {i_maint[301]}
   345 {i_maint[297] i_maint[298] i_maint[299] i_maint[300]}
   355 {i_maint[220]}
   365 {i_maint[143] i_maint[144]}
   370 {i_maint[218] i_maint[219] i_maint[293] i_part_bitmap[170] i_usable_ways[2]}
   375 {i_maint[290] i_maint[291] i_maint[292] i_part_bitmap[122] i_part_bitmap[171] i_part_bitmap[174] i_usable_ways[3] i_wbb_avail[4]}
   380 {i_maint[142] i_part_bitmap[106] i_part_bitmap[126] i_part_bitmap[127] i_part_bitmap[175] i_part_bitmap[186] i_part_bitmap[191] i_part_bitmap[218] i_part_bitmap[222] i_part_bitmap[223] i_part_bitmap[238] i_wbb_avail[0] i_wbb_avail[2] i_wbb_avail[3]}
   385 {i_maint[145] i_maint[147] i_maint[149] i_maint[225] i_part_bitmap[26] i_part_bitmap[30] i_part_bitmap[31] i_part_bitmap[42] i_part_bitmap[46] i_part_bitmap[47] i_part_bitmap[58] i_part_bitmap[62] i_part_bitmap[63] i_part_bitmap[110] i_part_bitmap[111] i_part_bitmap[123] i_part_bitmap[154] i_part_bitmap[158] i_part_bitmap[159] i_part_bitmap[188] i_part_bitmap[190] i_part_bitmap[206] i_part_bitmap[207] i_part_bitmap[219] i_part_bitmap[234] i_part_bitmap[239] i_part_bitmap[250] i_part_bitmap[255]}
   390 {i_maint[68] i_maint[82] i_maint[146] i_maint[148] i_maint[221] i_maint[222] i_maint[223] i_maint[224] i_maint[303] i_part_bitmap[10] i_part_bitmap[14] i_part_bitmap[15] i_part_bitmap[27] i_part_bitmap[43] i_part_bitmap[59] i_part_bitmap[90] i_part_bitmap[94] i_part_bitmap[95] i_part_bitmap[107] i_part_bitmap[124] i_part_bitmap[138] i_part_bitmap[142] i_part_bitmap[143] i_part_bitmap[155] i_part_bitmap[172] i_part_bitmap[185] i_part_bitmap[187] i_part_bitmap[202] i_part_bitmap[235] i_part_bitmap[251] i_part_bitmap[254] i_wbb_avail[1]}
   395 {i_maint[230] i_maint[234] i_maint[236] i_part_bitmap[11] i_part_bitmap[74] i_part_bitmap[79] i_part_bitmap[91] i_part_bitmap[120] i_part_bitmap[121] i_part_bitmap[125] i_part_bitmap[139] i_part_bitmap[168] i_part_bitmap[169] i_part_bitmap[173] i_part_bitmap[184] i_part_bitmap[189] i_part_bitmap[203] i_part_bitmap[217] i_part_bitmap[221] i_part_bitmap[233] i_part_bitmap[237]}
   400 {i_maint[66] i_maint[67] i_maint[76] i_maint[78] i_maint[84] i_maint[150] i_maint[151] i_part_bitmap[24] i_part_bitmap[25] i_part_bitmap[28] i_part_bitmap[29] i_part_bitmap[40] i_part_bitmap[41] i_part_bitmap[44] i_part_bitmap[45] i_part_bitmap[57] i_part_bitmap[60] i_part_bitmap[61] i_part_bitmap[75] i_part_bitmap[78] i_part_bitmap[104] i_part_bitmap[105] i_part_bitmap[108] i_part_bitmap[109] i_part_bitmap[153] i_part_bitmap[157] i_part_bitmap[204] i_part_bitmap[216] i_part_bitmap[220] i_part_bitmap[236] i_part_bitmap[252]}
   405 {i_maint[73] i_maint[80] i_maint[226] i_maint[228] i_maint[229] i_maint[231] i_maint[302] i_part_bitmap[12] i_part_bitmap[13] i_part_bitmap[56] i_part_bitmap[88] i_part_bitmap[89] i_part_bitmap[92] i_part_bitmap[93] i_part_bitmap[137] i_part_bitmap[140] i_part_bitmap[141] i_part_bitmap[152] i_part_bitmap[156] i_part_bitmap[232] i_part_bitmap[248] i_part_bitmap[249] i_part_bitmap[253]}
   410 {i_maint[2] i_maint[4] i_maint[70] i_maint[72] i_maint[140] i_maint[141] i_maint[154] i_maint[216] i_maint[217] i_maint[232] i_maint[233] i_maint[235] i_maint[237] i_maint[238] i_part_bitmap[8] i_part_bitmap[9] i_part_bitmap[73] i_part_bitmap[76] i_part_bitmap[136] i_part_bitmap[166] i_part_bitmap[200] i_part_bitmap[201] i_part_bitmap[205]}
   415 {i_maint[8] i_maint[69] i_maint[71] i_maint[77] i_maint[79] i_maint[138] i_maint[156] i_maint[158] i_maint[214] i_maint[215] i_part_bitmap[18] i_part_bitmap[19] i_part_bitmap[34] i_part_bitmap[50] i_part_bitmap[72] i_part_bitmap[77] i_part_bitmap[115] i_part_bitmap[162] i_part_bitmap[163] i_part_bitmap[178] i_part_bitmap[179] i_part_bitmap[210] i_part_bitmap[226] i_part_bitmap[227]}
   420 {i_maint[6] i_maint[74] i_maint[81] i_maint[83] i_maint[85] i_part_bitmap[22] i_part_bitmap[23] i_part_bitmap[35] i_part_bitmap[38] i_part_bitmap[39] i_part_bitmap[54] i_part_bitmap[55] i_part_bitmap[98] i_part_bitmap[99] i_part_bitmap[114] i_part_bitmap[146] i_part_bitmap[167] i_part_bitmap[177] i_part_bitmap[183] i_part_bitmap[211] i_part_bitmap[214] i_part_bitmap[215] i_part_bitmap[230] i_part_bitmap[231]}
   425 {i_maint[0] i_maint[5] i_maint[7] i_maint[75] i_maint[157] i_part_bitmap[3] i_part_bitmap[51] i_part_bitmap[82] i_part_bitmap[83] i_part_bitmap[102] i_part_bitmap[103] i_part_bitmap[118] i_part_bitmap[119] i_part_bitmap[130] i_part_bitmap[147] i_part_bitmap[150] i_part_bitmap[160] i_part_bitmap[182] i_part_bitmap[194] i_part_bitmap[195]}
   430 {i_maint[9] i_maint[139] i_maint[152] i_maint[153] i_maint[194] i_maint[284] i_part_bitmap[2] i_part_bitmap[17] i_part_bitmap[21] i_part_bitmap[33] i_part_bitmap[37] i_part_bitmap[49] i_part_bitmap[86] i_part_bitmap[87] i_part_bitmap[131] i_part_bitmap[134] i_part_bitmap[135] i_part_bitmap[151] i_part_bitmap[161] i_part_bitmap[165] i_part_bitmap[176] i_part_bitmap[180] i_part_bitmap[181] i_part_bitmap[209] i_part_bitmap[213] i_part_bitmap[225] i_part_bitmap[242] i_part_bitmap[243] i_part_bitmap[246] i_usable_ways[1]}
   435 {i_maint[1] i_maint[3] i_maint[10] i_maint[64] i_maint[160] i_maint[171] i_maint[179] i_maint[184] i_part_bitmap[6] i_part_bitmap[7] i_part_bitmap[16] i_part_bitmap[20] i_part_bitmap[32] i_part_bitmap[36] i_part_bitmap[48] i_part_bitmap[53] i_part_bitmap[66] i_part_bitmap[67] i_part_bitmap[97] i_part_bitmap[101] i_part_bitmap[113] i_part_bitmap[117] i_part_bitmap[164] i_part_bitmap[198] i_part_bitmap[199] i_part_bitmap[208] i_part_bitmap[212] i_part_bitmap[228] i_part_bitmap[247]}
   440 {i_maint[86] i_maint[155] i_maint[167] i_maint[176] i_maint[180] i_part_bitmap[1] i_part_bitmap[5] i_part_bitmap[52] i_part_bitmap[70] i_part_bitmap[71] i_part_bitmap[81] i_part_bitmap[85] i_part_bitmap[96] i_part_bitmap[100] i_part_bitmap[112] i_part_bitmap[116] i_part_bitmap[129] i_part_bitmap[149] i_part_bitmap[192] i_part_bitmap[193] i_part_bitmap[224] i_part_bitmap[229] i_part_bitmap[240] i_part_bitmap[245]}
   445 {i_maint[62] i_maint[63] i_maint[65] i_maint[89] i_maint[159] i_maint[161] i_maint[174] i_maint[186] i_maint[204] i_maint[209] i_maint[280] i_part_bitmap[80] i_part_bitmap[84] i_part_bitmap[128] i_part_bitmap[133] i_part_bitmap[144] i_part_bitmap[145] i_part_bitmap[196] i_part_bitmap[197] i_part_bitmap[241] i_usable_ways[0]}
   450 {i_maint[162] i_maint[196] i_maint[201] i_maint[203] i_maint[267] i_maint[270] i_maint[275] i_maint[277] i_maint[285] i_part_bitmap[0] i_part_bitmap[4] i_part_bitmap[65] i_part_bitmap[69] i_part_bitmap[132] i_part_bitmap[148] i_part_bitmap[244]}
   455 {i_maint[91] i_maint[126] i_maint[164] i_maint[169] i_maint[172] i_maint[177] i_maint[178] i_maint[183] i_maint[191] i_maint[205] i_maint[227] i_maint[262] i_maint[279] i_maint[287] i_part_bitmap[64] i_part_bitmap[68] i_tie_skew1}
   460 {i_maint[59] i_maint[92] i_maint[108] i_maint[115] i_maint[123] i_maint[130] i_maint[132] i_maint[182] i_maint[193] i_maint[199] i_maint[202] i_maint[206] i_maint[211] i_maint[213] i_maint[274]}
   465 {i_maint[93] i_maint[95] i_maint[96] i_maint[98] i_maint[107] i_maint[109] i_maint[110] i_maint[120] i_maint[133] i_maint[134] i_maint[166] i_maint[175] i_maint[185] i_maint[192] i_maint[208] i_maint[247] i_maint[248] i_maint[250] i_maint[257] i_maint[260] i_maint[269]}
   470 {i_maint[12] i_maint[14] i_maint[19] i_maint[32] i_maint[102] i_maint[116] i_maint[163] i_maint[165] i_maint[168] i_maint[170] i_maint[173] i_maint[181] i_maint[187] i_maint[190] i_maint[195] i_maint[197] i_maint[200] i_maint[207] i_maint[243] i_maint[255] i_maint[265] i_maint[266] i_maint[276] i_maint[282] i_maint[283]}
   475 {i_maint[29] i_maint[52] i_maint[88] i_maint[90] i_maint[94] i_maint[119] i_maint[122] i_maint[188] i_maint[198] i_maint[246] i_maint[249] i_maint[256] i_maint[273] i_maint[278] i_maint[281]}
   480 {i_maint[18] i_maint[30] i_maint[56] i_maint[100] i_maint[131] i_maint[189] i_maint[210] i_maint[263]}
   485 {i_maint[17] i_maint[20] i_maint[22] i_maint[31] i_maint[37] i_maint[39] i_maint[42] i_maint[49] i_maint[50] i_maint[87] i_maint[99] i_maint[105] i_maint[106] i_maint[112] i_maint[128] i_maint[240] i_maint[245] i_maint[251] i_maint[254] i_maint[261] i_maint[264] i_maint[271] i_maint[272] i_maint[286]}
   490 {i_maint[15] i_maint[23] i_maint[33] i_maint[58] i_maint[97] i_maint[101] i_maint[103] i_maint[125] i_maint[129] i_maint[212] i_maint[252] i_maint[259]}
   495 {i_maint[16] i_maint[40] i_maint[57] i_maint[104] i_maint[114] i_maint[121] i_maint[127] i_maint[135] i_maint[239] i_maint[242] i_maint[253] i_maint[288]}
   500 {i_maint[11] i_maint[36] i_maint[46] i_maint[61] i_maint[111] i_maint[117] i_maint[118]}
   505 {i_draw_scale[5] i_draw_scale[6] i_maint[13] i_maint[21] i_maint[27] i_maint[28] i_maint[47] i_maint[54]}
   510 {i_draw_scale[2] i_draw_scale[3] i_draw_scale[7] i_maint[24] i_maint[25] i_maint[113] i_maint[124] i_maint[136] i_maint[241] i_maint[268]}
   515 {i_draw_scale[1] i_draw_scale[4] i_maint[26] i_maint[34] i_maint[53] i_maint[55] i_maint[137] i_maint[244]}
   520 {i_maint[51] i_maint[60]}
   525 {i_draw_scale[0] i_maint[35] i_maint[38] i_maint[41] i_maint[43] i_maint[44] i_maint[258]}
   530 {i_draw_scale[9] i_maint[45] i_maint[48] i_maint[289]}
   540 {i_draw_scale[8]}
   545 {i_rcmd_ready}
   560 {i_draw_scale[11]}
   575 {i_draw_scale[10]}
   590 {i_draw_scale[13]}
   605 {i_draw_scale[12]}
   615 {i_draw_scale[14]}
   670 {i_draw_scale[15]}
   675 {i_maint_retire[1]}
   710 {i_maint_retire[0]}
   880 {i_dcmd_ready}
   925 {i_draw_fptr[0]}
   935 {i_alloc_ok i_draw_fptr[2]}
   960 {i_draw_fptr[6]}
   975 {i_draw_next_fptr[5]}
   980 {i_draw_next_fptr[4]}
   985 {i_valid}
   990 {i_draw_next_fptr[2]}
   995 {i_draw_fptr[4] i_draw_next_fptr[6] i_reloc_attempts[0]}
  1000 {i_draw_fptr[1]}
  1010 {i_reloc_attempts[1]}
  1015 {i_draw_fptr[5] i_reloc_set_valid}
  1020 {i_draw_next_fptr[0] i_move_done}
  1030 {i_draw_fptr[3]}
  1035 {i_draw_next_fptr[1] i_draw_next_fptr[3]}
  1080 {i_draw_valid}
  1140 {i_repl_quiet}
  1180 {i_draw_tie}
  1205 {i_draw_next_tie}
  1225 {i_search[2] i_search[3] i_search[4] i_search[5] i_search[6]}
  1245 {i_search[1]}
  1385 {i_lock_fptr[223] i_lock_fptr[225] i_lock_fptr[230]}
  1395 {i_lock_fptr[131] i_lock_fptr[344]}
  1400 {i_lock_fptr[346]}
  1405 {i_lock_fptr[221] i_lock_fptr[226] i_lock_fptr[348]}
  1410 {i_lock_fptr[43] i_lock_fptr[124] i_lock_fptr[129] i_lock_fptr[140] i_lock_fptr[220] i_lock_fptr[222] i_lock_fptr[224] i_lock_fptr[324] i_lock_fptr[343] i_lock_fptr[347] i_lock_fptr[377]}
  1415 {i_lock_fptr[36] i_lock_fptr[38] i_lock_fptr[114] i_lock_fptr[115] i_lock_fptr[126] i_lock_fptr[203] i_lock_fptr[298] i_lock_fptr[327] i_lock_fptr[337] i_lock_fptr[342] i_lock_fptr[345]}
  1420 {i_lock_fptr[64] i_lock_fptr[80] i_lock_fptr[82] i_lock_fptr[164] i_lock_fptr[287] i_lock_fptr[303] i_lock_fptr[307] i_lock_fptr[322] i_lock_fptr[341] i_lock_fptr[350] i_lock_fptr[372] i_lock_fptr[380]}
  1425 {i_lock_fptr[96] i_lock_fptr[162] i_lock_fptr[218] i_lock_fptr[301] i_lock_fptr[321] i_lock_fptr[390]}
  1430 {i_lock_fptr[35] i_lock_fptr[157] i_lock_fptr[202] i_lock_fptr[206] i_lock_fptr[227] i_lock_fptr[228] i_lock_fptr[229] i_lock_fptr[289] i_lock_fptr[291] i_lock_fptr[304] i_lock_fptr[325] i_lock_fptr[349] i_lock_fptr[357] i_lock_fptr[366] i_lock_fptr[375] i_lock_fptr[379] i_lock_valid[31] i_lock_valid[32]}
  1435 {i_lock_fptr[33] i_lock_fptr[52] i_lock_fptr[60] i_lock_fptr[69] i_lock_fptr[121] i_lock_fptr[122] i_lock_fptr[123] i_lock_fptr[125] i_lock_fptr[127] i_lock_fptr[160] i_lock_fptr[163] i_lock_fptr[245] i_lock_fptr[290] i_lock_fptr[300] i_lock_fptr[302] i_lock_fptr[313] i_lock_fptr[320] i_lock_fptr[328] i_lock_fptr[331] i_lock_fptr[332] i_lock_fptr[351] i_lock_fptr[355] i_lock_fptr[371] i_lock_fptr[374] i_lock_fptr[376] i_lock_fptr[381] i_lock_valid[3]}
  1440 {i_lock_fptr[34] i_lock_fptr[71] i_lock_fptr[79] i_lock_fptr[98] i_lock_fptr[111] i_lock_fptr[174] i_lock_fptr[204] i_lock_fptr[208] i_lock_fptr[248] i_lock_fptr[256] i_lock_fptr[258] i_lock_fptr[267] i_lock_fptr[319] i_lock_fptr[323] i_lock_fptr[330] i_lock_fptr[339] i_lock_fptr[378] i_lock_fptr[383] i_lock_fptr[388]}
  1445 {i_lock_fptr[37] i_lock_fptr[39] i_lock_fptr[58] i_lock_fptr[63] i_lock_fptr[78] i_lock_fptr[199] i_lock_fptr[200] i_lock_fptr[305] i_lock_fptr[329] i_lock_fptr[358] i_lock_fptr[364] i_lock_fptr[365] i_lock_fptr[368] i_lock_fptr[391] i_lock_fptr[393] i_lock_valid[5] i_lock_valid[22] i_lock_valid[23] i_lock_valid[34] i_lock_valid[35]}
  1450 {i_lock_fptr[42] i_lock_fptr[44] i_lock_fptr[48] i_lock_fptr[72] i_lock_fptr[73] i_lock_fptr[77] i_lock_fptr[81] i_lock_fptr[83] i_lock_fptr[86] i_lock_fptr[91] i_lock_fptr[116] i_lock_fptr[118] i_lock_fptr[155] i_lock_fptr[156] i_lock_fptr[190] i_lock_fptr[192] i_lock_fptr[198] i_lock_fptr[201] i_lock_fptr[240] i_lock_fptr[247] i_lock_fptr[251] i_lock_fptr[269] i_lock_fptr[293] i_lock_fptr[316] i_lock_fptr[336] i_lock_fptr[359] i_lock_fptr[361] i_lock_fptr[363] i_lock_fptr[367] i_lock_fptr[369] i_lock_fptr[387]}
  1455 {i_lock_fptr[57] i_lock_fptr[68] i_lock_fptr[84] i_lock_fptr[120] i_lock_fptr[128] i_lock_fptr[130] i_lock_fptr[152] i_lock_fptr[154] i_lock_fptr[158] i_lock_fptr[159] i_lock_fptr[181] i_lock_fptr[249] i_lock_fptr[259] i_lock_fptr[281] i_lock_fptr[288] i_lock_fptr[295] i_lock_fptr[299] i_lock_fptr[306] i_lock_fptr[311] i_lock_fptr[326] i_lock_fptr[333] i_lock_fptr[335] i_lock_fptr[338] i_lock_fptr[352] i_lock_fptr[353] i_lock_fptr[354] i_lock_fptr[370]}
  1460 {i_lock_fptr[61] i_lock_fptr[66] i_lock_fptr[67] i_lock_fptr[75] i_lock_fptr[113] i_lock_fptr[142] i_lock_fptr[168] i_lock_fptr[170] i_lock_fptr[171] i_lock_fptr[179] i_lock_fptr[205] i_lock_fptr[207] i_lock_fptr[243] i_lock_fptr[244] i_lock_fptr[246] i_lock_fptr[261] i_lock_fptr[265] i_lock_fptr[266] i_lock_fptr[279] i_lock_fptr[297] i_lock_fptr[315] i_lock_fptr[356] i_lock_fptr[384] i_lock_fptr[385] i_lock_fptr[386] i_lock_valid[15] i_lock_valid[20] i_lock_valid[30] i_lock_valid[33]}
  1465 {i_lock_fptr[5] i_lock_fptr[24] i_lock_fptr[40] i_lock_fptr[41] i_lock_fptr[55] i_lock_fptr[56] i_lock_fptr[59] i_lock_fptr[70] i_lock_fptr[93] i_lock_fptr[133] i_lock_fptr[134] i_lock_fptr[135] i_lock_fptr[137] i_lock_fptr[138] i_lock_fptr[139] i_lock_fptr[141] i_lock_fptr[194] i_lock_fptr[242] i_lock_fptr[253] i_lock_fptr[254] i_lock_fptr[255] i_lock_fptr[257] i_lock_fptr[260] i_lock_fptr[286] i_lock_fptr[292] i_lock_fptr[310] i_lock_fptr[314] i_lock_fptr[318] i_lock_fptr[382] i_lock_fptr[389] i_lock_fptr[392] i_lock_fptr[394] i_lock_valid[4] i_lock_valid[14] i_lock_valid[16] i_lock_valid[29]}
  1470 {i_lock_fptr[26] i_lock_fptr[27] i_lock_fptr[65] i_lock_fptr[74] i_lock_fptr[90] i_lock_fptr[119] i_lock_fptr[136] i_lock_fptr[161] i_lock_fptr[182] i_lock_fptr[262] i_lock_fptr[263] i_lock_fptr[340] i_lock_fptr[360] i_lock_fptr[373] i_lock_fptr[395] i_lock_fptr[421] i_lock_fptr[423]}
  1475 {i_lock_fptr[1] i_lock_fptr[53] i_lock_fptr[54] i_lock_fptr[85] i_lock_fptr[87] i_lock_fptr[88] i_lock_fptr[89] i_lock_fptr[92] i_lock_fptr[94] i_lock_fptr[95] i_lock_fptr[132] i_lock_fptr[146] i_lock_fptr[148] i_lock_fptr[175] i_lock_fptr[187] i_lock_fptr[188] i_lock_fptr[189] i_lock_fptr[191] i_lock_fptr[212] i_lock_fptr[214] i_lock_fptr[272] i_lock_fptr[294] i_lock_fptr[309] i_lock_fptr[334] i_lock_fptr[362] i_lock_fptr[414] i_lock_valid[24] i_lock_valid[36] i_lock_valid[37] i_lock_valid[38]}
  1480 {i_lock_fptr[167] i_lock_fptr[176] i_lock_fptr[183] i_lock_fptr[185] i_lock_fptr[193] i_lock_fptr[197] i_lock_fptr[250] i_lock_fptr[308] i_lock_fptr[312] i_lock_fptr[317] i_lock_fptr[410] i_lock_fptr[434] i_lock_valid[10] i_lock_valid[11] i_lock_valid[19] i_lock_valid[25] i_lock_valid[28] i_reloc_set[0] i_reloc_set[1] i_reloc_set[2] i_reloc_set[3] i_reloc_set[4] i_reloc_set[5] i_reloc_set[6] i_set[6]}
  1485 {i_lock_fptr[4] i_lock_fptr[25] i_lock_fptr[45] i_lock_fptr[46] i_lock_fptr[47] i_lock_fptr[51] i_lock_fptr[76] i_lock_fptr[97] i_lock_fptr[112] i_lock_fptr[165] i_lock_fptr[166] i_lock_fptr[169] i_lock_fptr[172] i_lock_fptr[177] i_lock_fptr[178] i_lock_fptr[180] i_lock_fptr[196] i_lock_fptr[252] i_lock_fptr[270] i_lock_fptr[276] i_lock_fptr[277] i_lock_fptr[296] i_lock_fptr[400] i_lock_fptr[413] i_lock_fptr[416] i_lock_valid[6] i_lock_valid[21] i_lock_valid[27]}
  1490 {i_lock_fptr[49] i_lock_fptr[50] i_lock_fptr[109] i_lock_fptr[110] i_lock_fptr[153] i_lock_fptr[173] i_lock_fptr[195] i_lock_fptr[398] i_lock_fptr[402] i_lock_fptr[403] i_lock_fptr[418] i_lock_fptr[419] i_lock_fptr[420] i_lock_fptr[424] i_lock_fptr[425]}
  1495 {i_lock_fptr[30] i_lock_fptr[62] i_lock_fptr[102] i_lock_fptr[104] i_lock_fptr[145] i_lock_fptr[150] i_lock_fptr[184] i_lock_fptr[211] i_lock_fptr[264] i_lock_fptr[396] i_lock_fptr[399] i_lock_fptr[422] i_lock_fptr[432] i_lock_fptr[435] i_lock_valid[17]}
  1500 {i_lock_fptr[8] i_lock_fptr[10] i_lock_fptr[23] i_lock_fptr[29] i_lock_fptr[31] i_lock_fptr[32] i_lock_fptr[106] i_lock_fptr[143] i_lock_fptr[144] i_lock_fptr[147] i_lock_fptr[149] i_lock_fptr[209] i_lock_fptr[210] i_lock_fptr[213] i_lock_fptr[215] i_lock_fptr[268] i_lock_fptr[271] i_lock_fptr[278] i_lock_fptr[280] i_lock_fptr[409] i_lock_fptr[439] i_lock_valid[7]}
  1505 {i_lock_fptr[6] i_lock_fptr[22] i_lock_fptr[28] i_lock_fptr[186] i_lock_fptr[216] i_lock_fptr[217] i_lock_fptr[219] i_lock_fptr[238] i_lock_fptr[274] i_lock_fptr[405] i_lock_fptr[407] i_lock_fptr[408] i_lock_fptr[426] i_lock_fptr[428] i_lock_valid[9] i_lock_valid[12] i_lock_valid[13]}
  1510 {i_lock_fptr[3] i_lock_fptr[105] i_lock_fptr[117] i_lock_fptr[234] i_lock_fptr[236] i_lock_fptr[237] i_lock_fptr[282] i_lock_fptr[401] i_lock_fptr[412] i_lock_fptr[438] i_lock_valid[2] i_lock_valid[8] i_lock_valid[18] i_lock_valid[26] i_lock_valid[39]}
  1515 {i_lock_fptr[100] i_lock_fptr[101] i_lock_fptr[273] i_lock_fptr[275] i_lock_fptr[397] i_lock_fptr[406] i_lock_fptr[411] i_lock_fptr[417] i_lock_valid[1]}
  1520 {i_lock_fptr[2] i_lock_fptr[99] i_lock_fptr[103] i_lock_fptr[151] i_lock_fptr[284] i_lock_fptr[427] i_lock_fptr[431] i_lock_fptr[433]}
  1525 {i_lock_fptr[108] i_lock_fptr[429] i_lock_fptr[430] i_lock_fptr[436]}
  1530 {i_lock_fptr[0] i_lock_fptr[7] i_lock_fptr[9] i_lock_fptr[107] i_lock_fptr[232] i_lock_fptr[233]}
  1535 {i_lock_fptr[13] i_lock_fptr[14] i_lock_fptr[231] i_lock_fptr[235] i_lock_fptr[239] i_lock_fptr[283] i_lock_fptr[415] i_lock_valid[0]}
  1540 {i_lock_fptr[16] i_lock_fptr[21] i_lock_fptr[404] i_lock_fptr[437] i_set[3] i_set[5]}
  1545 {i_draw_next_valid i_lock_fptr[285] i_set[4] i_set[13]}
  1555 {i_lock_fptr[12] i_lock_fptr[19]}
  1560 {i_lock_fptr[241] i_set[0] i_set[1] i_set[2]}
  1565 {i_lock_fptr[15] i_lock_fptr[17] i_lock_fptr[18] i_lock_fptr[20]}
  1570 {i_lock_fptr[11]}
  1575 {i_draw_empty}
  1595 {i_set[11]}
  1605 {i_set[10]}
  1610 {i_set[12]}
  1620 {i_set[7]}
  1625 {i_set[8] i_set[9]}
  1705 {i_draw_next_fptr[8]}
  1730 {i_draw_next_fptr[7]}
  1755 {i_draw_fptr[8]}
  1765 {i_draw_next_fptr[9]}
  1785 {i_req[13]}
  1790 {i_draw_fptr[7]}
  1800 {i_draw_fptr[9]}
  1810 {i_req[15] i_req[16]}
  1820 {i_req[14]}
  1825 {i_draw_next_fptr[10] i_req[27] i_req[32]}
  1830 {i_req[23]}
  1835 {i_req[4] i_req[10]}
  1840 {i_draw_fptr[10]}
  1845 {i_req[0] i_req[22]}
  1855 {i_req[11] i_req[20] i_req[58]}
  1865 {i_req[37] i_req[69] i_req[71]}
  1870 {i_req[44] i_spread[8] i_spread[9] i_spread[10] i_spread[11] i_spread[12] i_spread[13]}
  1875 {i_req[28] i_req[31] i_req[33] i_req[39] i_req[41] i_req[55] i_req[61] i_req[62] i_spread[7]}
  1880 {i_req[1] i_req[2] i_req[3] i_req[6] i_req[7] i_req[8] i_req[9] i_req[12] i_req[18] i_req[19] i_req[26] i_req[29] i_req[30] i_req[34] i_req[35] i_req[36] i_req[38] i_req[40] i_req[42] i_req[43] i_req[45] i_req[46] i_req[47] i_req[48] i_req[50] i_req[51] i_req[52] i_req[53] i_req[54] i_req[57] i_req[60] i_req[63] i_req[64] i_req[65] i_req[66] i_req[67] i_req[68] i_req[70] i_req[72] i_req[73] i_req[74] i_req[75] i_req[76] i_req[80] i_req[82] i_spread[0] i_spread[1] i_spread[2] i_spread[3] i_spread[4] i_spread[5] i_spread[14] i_spread[15]}
  1885 {i_req[5] i_req[17] i_req[21] i_req[24] i_req[49] i_req[59] i_req[77] i_req[79] i_req[81]}
  1890 {i_req[25] i_req[56]}
  1895 {i_req[78] i_spread[6]}
  1980 {i_move_ready}
  2045 {i_alloc_trk[0] i_draw_locked}
  2055 {i_alloc_trk[1]}
  2060 {i_alloc_trk[2]}
  2065 {i_alloc_trk[4] i_draw_next_locked}
  2070 {i_alloc_trk[3] i_alloc_trk[5]}
}

set budget_outputs {
   295 {o_dec[103]}
   300 {o_draw_part[0] o_draw_part[1] o_draw_part[2] o_draw_part[3]}
   305 {o_dec[101]}
   310 {o_dec[102]}
   340 {o_dcmd_valid o_dec[99] o_dec_valid}
   345 {o_dec[100] o_rcmd_valid}
   350 {o_dec[95]}
   355 {o_reloc_idx_dom[0]}
   360 {o_reloc_idx_dom[1]}
   365 {o_dec[96]}
   370 {o_reloc_idx_dom[2]}
   375 {o_reloc_idx_dom[7]}
   380 {o_reloc_idx_dom[3] o_reloc_idx_dom[5]}
   390 {o_maint_ready o_reloc_idx_dom[4]}
   395 {o_credit_part[0] o_credit_part[1] o_credit_part[2] o_events[11]}
   400 {o_credit_part[3] o_dec[98]}
   405 {o_dec[1] o_events[0]}
   410 {o_dec[97] o_reloc_idx_dom[6]}
   415 {o_events[3] o_events[5] o_events[6] o_events[9] o_events[10]}
   420 {o_dec[17] o_dec[48] o_rcmd[90]}
   425 {o_dec[49] o_dec[50] o_dec[51] o_rcmd[86] o_rcmd[87] o_rcmd[88] o_rcmd[89] o_reloc_idx_addr[23] o_reloc_idx_addr[24] o_reloc_idx_valid}
   430 {o_dec[13] o_dec[16] o_dec[18] o_dec[19] o_dec[87] o_reloc_idx_addr[2] o_reloc_idx_addr[10] o_reloc_idx_addr[22] o_reloc_idx_addr[31]}
   435 {o_dec[11] o_dec[45] o_dec[47] o_dec[58] o_reloc_idx_addr[0] o_reloc_idx_addr[8] o_reloc_idx_addr[17] o_reloc_idx_addr[21] o_reloc_idx_addr[26] o_reloc_idx_addr[37]}
   440 {o_dec[14] o_dec[57] o_dec[59] o_dec[63] o_dec[66] o_reloc_idx_addr[4] o_reloc_idx_addr[11]}
   445 {o_dec[12] o_dec[15] o_dec[23] o_dec[46] o_dec[56] o_dec[61] o_dec[62] o_dec[88] o_rcmd[84] o_rcmd[85] o_reloc_idx_addr[1] o_reloc_idx_addr[5] o_reloc_idx_addr[6] o_reloc_idx_addr[7] o_reloc_idx_addr[16] o_reloc_idx_addr[25] o_reloc_idx_addr[32] o_reloc_idx_addr[38]}
   450 {o_dec[10] o_dec[60] o_dec[65] o_dec[67] o_dec[75] o_move_fptr[6] o_reloc_idx_addr[30] o_search_addr[11]}
   455 {o_dec[64] o_dec[68] o_dec[69] o_dec[70] o_dec[71] o_dec[72] o_dec[73] o_dec[74] o_reloc_idx_addr[3] o_reloc_idx_addr[9]}
   460 {o_dec[22] o_reloc_idx_addr[14] o_reloc_idx_addr[15] o_reloc_idx_addr[18] o_reloc_idx_addr[39]}
   465 {o_dec[20] o_dec[55] o_reloc_idx_addr[27] o_reloc_idx_addr[29] o_reloc_idx_addr[35] o_reloc_idx_addr[36] o_reloc_idx_addr[41]}
   470 {o_dec[52] o_dec[53] o_dec[54] o_dec[80] o_dec[81] o_dec[82] o_dec[83] o_reloc_idx_addr[19]}
   475 {o_dec[76] o_dec[77] o_dec[78] o_dec[79] o_move_fptr[4] o_move_fptr[5] o_move_fptr[9] o_move_fptr[10] o_move_valid o_reloc_idx_addr[28] o_reloc_idx_addr[34] o_reloc_idx_addr[40] o_search_addr[4] o_search_addr[5] o_search_addr[6] o_search_replay}
   480 {o_reloc_idx_addr[13] o_reloc_idx_addr[20] o_search_addr[3] o_search_addr[13] o_search_trk[0]}
   485 {o_hold o_rcmd[81] o_search_trk[3] o_search_trk[4] o_search_trk[5]}
   490 {o_conflict_valid o_reloc_idx_addr[12] o_search_addr[1] o_search_addr[12] o_search_addr[14] o_search_addr[17] o_search_addr[19] o_search_addr[20] o_search_addr[25] o_search_addr[27] o_search_addr[29]}
   495 {o_search_addr[2] o_search_addr[16] o_search_addr[21] o_search_addr[22] o_search_addr[24] o_search_addr[26] o_search_trk[1] o_search_trk[2]}
   500 {o_dec[84] o_dec[85] o_search_addr[0] o_search_addr[15] o_search_addr[18] o_search_addr[23] o_search_addr[28] o_search_addr[30]}
   505 {o_dec[86] o_move_fptr[7] o_rcmd[80] o_reloc_idx_addr[33] o_search_addr[9]}
   510 {o_move_fptr[1] o_search_addr[35] o_search_valid}
   515 {o_move_fptr[8] o_search_addr[7] o_search_addr[8] o_search_addr[10] o_search_addr[36] o_search_addr[37] o_search_addr[38]}
   520 {o_search_addr[33]}
   525 {o_search_addr[31]}
   530 {o_move_fptr[0] o_search_addr[32] o_search_addr[34]}
   545 {o_dcmd[33] o_dcmd[41]}
   555 {o_credit_valid o_dcmd[34] o_dcmd[36] o_search_addr[40] o_search_addr[41]}
   560 {o_search_addr[39]}
   565 {o_dcmd[31] o_dcmd[32]}
   570 {o_dcmd[38] o_dcmd[40]}
   575 {o_dcmd[39]}
   585 {o_dcmd[35] o_dcmd[37]}
   610 {o_dec[89]}
   615 {o_dec[90]}
   620 {o_dec[91]}
   625 {o_dcmd[0] o_dcmd[42] o_search_pin[37]}
   630 {o_dcmd[44] o_dec[0] o_search_pin[38]}
   640 {o_search_pin[4] o_search_pin[5] o_search_pin[34] o_search_pin[39]}
   645 {o_dcmd[25] o_dcmd[26] o_dcmd[27] o_search_pin[32] o_search_pin[36]}
   650 {o_search_pin[0] o_search_pin[1] o_search_pin[7] o_search_pin[20] o_search_pin[21] o_search_pin[23] o_search_pin[35]}
   655 {o_search_pin[2] o_search_pin[3] o_search_pin[11] o_search_pin[16] o_search_pin[17] o_search_pin[33]}
   660 {o_search_pin[22]}
   665 {o_search_pin[18] o_search_pin[19] o_wbb_claim}
   670 {o_search_pin[9] o_search_pin[12]}
   675 {o_dec[92]}
   685 {o_search_pin[6] o_search_pin[8]}
   690 {o_search_pin[10]}
   695 {o_dec[93] o_search_pin[13] o_search_pin[28] o_search_pin[31]}
   700 {o_dec[2]}
   705 {o_search_pin[14] o_search_pin[15]}
   710 {o_search_pin[24] o_search_pin[29] o_search_pin[30]}
   715 {o_dec[3] o_search_pin[25]}
   720 {o_search_pin[26]}
   730 {o_dec[94] o_search_pin[27]}
   745 {o_dcmd[28]}
   765 {o_dcmd[29]}
   775 {o_dec[4]}
   800 {o_dcmd[30] o_dec[5]}
   850 {o_clear_done}
   855 {o_dec[6]}
   875 {o_dec[7]}
   895 {o_dec[8]}
   945 {o_dec[9]}
   980 {o_dec[24]}
  1050 {o_reloc_idx_skew}
  1100 {o_rcmd[102]}
  1115 {o_search_gen[1]}
  1120 {o_rcmd[16]}
  1125 {o_rcmd[0] o_rcmd[1] o_rcmd[3] o_rcmd[4] o_rcmd[5] o_rcmd[14] o_rcmd[15] o_rcmd[92] o_rcmd[93] o_rcmd[94] o_rcmd[95] o_rcmd[97] o_rcmd[99] o_rcmd[100] o_rcmd[101] o_rcmd[103]}
  1135 {o_rcmd[9]}
  1150 {o_rcmd[6] o_rcmd[7]}
  1155 {o_rcmd[104]}
  1165 {o_move_fptr[2] o_move_fptr[3]}
  1170 {o_dcmd[13]}
  1175 {o_dcmd[1] o_dcmd[2] o_dcmd[3] o_dcmd[4] o_dcmd[5] o_dcmd[6] o_dcmd[7] o_dcmd[8] o_dcmd[14] o_dcmd[15] o_dcmd[16] o_dcmd[17] o_dcmd[18] o_dcmd[19] o_dcmd[20] o_dcmd[21] o_dcmd[22] o_dcmd[23] o_dcmd[24] o_rcmd[91] o_rcmd[96]}
  1180 {o_dec[25] o_dec[26] o_dec[27] o_dec[28] o_dec[29] o_dec[30] o_dec[31] o_dec[32] o_dec[33] o_dec[34] o_dec[35] o_dec[36]}
  1190 {o_rcmd[68] o_rcmd[69] o_rcmd[70] o_rcmd[71] o_rcmd[72] o_rcmd[73] o_rcmd[74] o_rcmd[75] o_rcmd[77] o_rcmd[78] o_rcmd[79] o_search_gen[0]}
  1195 {o_rcmd[18] o_rcmd[19] o_rcmd[20] o_rcmd[21] o_rcmd[22] o_rcmd[23] o_rcmd[24] o_rcmd[25] o_rcmd[26] o_rcmd[27] o_rcmd[28] o_rcmd[29] o_rcmd[30] o_rcmd[31] o_rcmd[32] o_rcmd[33] o_rcmd[34] o_rcmd[35] o_rcmd[36] o_rcmd[37] o_rcmd[38] o_rcmd[39] o_rcmd[40] o_rcmd[41] o_rcmd[42] o_rcmd[43] o_rcmd[44] o_rcmd[45] o_rcmd[46] o_rcmd[47] o_rcmd[48] o_rcmd[49] o_rcmd[50] o_rcmd[51] o_rcmd[52] o_rcmd[53] o_rcmd[54] o_rcmd[55] o_rcmd[56] o_rcmd[57] o_rcmd[58] o_rcmd[59] o_rcmd[60] o_rcmd[61] o_rcmd[62] o_rcmd[63] o_rcmd[64] o_rcmd[65] o_rcmd[66] o_rcmd[67]}
  1200 {o_move_to[0] o_move_to[2] o_rcmd[76]}
  1205 {o_move_to[1] o_move_to[3] o_move_to[4] o_move_to[5] o_move_to[6] o_move_to[7] o_move_to[8] o_move_to[9] o_move_to[10]}
  1210 {o_rcmd[98]}
  1220 {o_move_to[11] o_rcmd[82] o_rcmd[83]}
  1225 {o_rcmd[2] o_rcmd[8] o_rcmd[10] o_rcmd[11] o_rcmd[12] o_rcmd[13] o_rcmd[17]}
  1255 {o_move_addr[0] o_move_addr[2] o_move_addr[4] o_move_addr[5] o_move_addr[6] o_move_addr[7] o_move_addr[8] o_move_addr[10] o_move_addr[15] o_move_addr[17] o_move_addr[19] o_move_addr[20] o_move_addr[21] o_move_addr[22] o_move_addr[24] o_move_addr[26] o_move_addr[29] o_move_addr[30] o_move_addr[31] o_move_addr[32] o_move_addr[35] o_move_addr[37] o_move_addr[39] o_move_dom[3] o_move_dom[4] o_move_dom[6]}
  1260 {o_move_addr[1] o_move_addr[3] o_move_addr[11] o_move_addr[14] o_move_addr[16] o_move_addr[18] o_move_addr[23] o_move_addr[36] o_move_addr[38] o_move_dom[7]}
  1265 {o_move_addr[12] o_move_addr[25] o_move_addr[27]}
  1275 {o_move_addr[9] o_move_addr[13] o_move_addr[28] o_move_addr[33] o_move_addr[34] o_move_addr[40] o_move_addr[41] o_move_dom[0] o_move_dom[1] o_move_dom[2] o_move_dom[5]}
  1290 {o_rcmd[106]}
  1295 {o_rcmd[105]}
  1325 {o_conflict_dom[0] o_conflict_dom[1] o_conflict_dom[2] o_conflict_dom[3] o_conflict_dom[4] o_conflict_dom[5] o_conflict_dom[6] o_conflict_dom[7]}
  1350 {o_move_from[5] o_move_from[7] o_move_from[8] o_move_from[9] o_move_from[10]}
  1355 {o_move_from[4] o_move_from[6]}
  1380 {o_move_from[2]}
  1385 {o_move_from[3]}
  1395 {o_move_from[0] o_move_from[1]}
  1445 {o_move_from[11]}
  1535 {o_draw_take}
  1830 {o_maint_rdata[11] o_maint_rdata[12] o_maint_rdata[13] o_maint_rdata[14]}
  1845 {o_maint_rdata[34]}
  1850 {o_maint_rdata[15] o_maint_rdata[16] o_maint_rdata[17] o_maint_rdata[18] o_maint_rdata[19] o_maint_rdata[20] o_maint_rdata[21] o_maint_rdata[22] o_maint_rdata[23] o_maint_rdata[24] o_maint_rdata[25] o_maint_rdata[26] o_maint_rdata[27] o_maint_rdata[28] o_maint_rdata[29] o_maint_rdata[30] o_maint_rdata[31] o_maint_rdata[32] o_maint_rdata[33] o_maint_rdata[35] o_maint_rdata[36] o_maint_rdata[37] o_maint_rdata[38] o_maint_rdata[39] o_maint_rdata[40] o_maint_rdata[41] o_maint_rdata[42] o_maint_rdata[43] o_maint_rdata[44] o_maint_rdata[45] o_maint_rdata[46] o_maint_rdata[47] o_maint_rdata[48] o_maint_rdata[49] o_maint_rdata[50] o_maint_rdata[51] o_maint_rdata[52]}
  1865 {o_maint_rdata[53]}
  1870 {o_maint_rdata[58]}
  1875 {o_maint_rdata[54] o_maint_rdata[55] o_maint_rdata[56] o_maint_rdata[57] o_maint_rdata[59] o_maint_rdata[60]}
  1990 {o_ready}
}

