# ==============================================================================
# dbl_csr.sdc
# Port budgets of dbl_csr, generated
# ==============================================================================

# Written by syn/port_budgets.tcl (make budgets), do not edit. Each value
# is the time in ps after the clock edge at which the signal crosses the
# port, and syn/dbl_top.sdc turns it into port delays. make pnr checks
# that the RTL below is the one it lays out.

# RTL d3918b8

set budget_inputs {
   470 {i_events[11]}
   495 {i_events[0]}
   505 {i_events[3] i_events[5] i_events[6] i_events[7] i_events[8] i_events[9] i_events[10]}
   585 {i_events[1] i_events[2]}
   795 {i_walk_op_ready}
   865 {i_walk_rsp_line}
   890 {i_walk_rsp_valid}
   925 {i_dom_cnt_rsp_valid}
   940 {i_wr_err}
   965 {i_conflict_count[0]}
   985 {i_clear_done}
  1015 {i_walk_op_done}
  1050 {i_conflict_count[4] i_conflict_count[12]}
  1080 {i_conflict_count[5]}
  1095 {i_conflict_count[1] i_conflict_count[3] i_conflict_count[13] i_conflict_count[15]}
  1100 {i_malformed}
  1105 {i_conflict_count[7] i_conflict_count[9]}
  1110 {i_conflict_count[11]}
  1115 {i_conflict_count[6] i_conflict_count[17] i_conflict_count[29]}
  1120 {i_conflict_count[2] i_conflict_count[8] i_conflict_count[10] i_conflict_count[14] i_dom_cnt_rsp_data[18] i_dom_cnt_rsp_data[20] i_dom_cnt_rsp_data[21] i_dom_cnt_rsp_data[23] i_dom_cnt_rsp_data[25] i_dom_cnt_rsp_data[27] i_dom_cnt_rsp_data[28] i_dom_cnt_rsp_data[31]}
  1125 {i_conflict_count[16] i_conflict_count[19] i_keys_valid}
  1130 {i_conflict_count[22] i_conflict_count[30] i_dom_cnt_rsp_data[24]}
  1140 {i_conflict_count[26]}
  1165 {i_shadow_committed}
  1180 {i_dom_cnt_rsp_data[1] i_dom_cnt_rsp_data[2] i_dom_cnt_rsp_data[6] i_dom_cnt_rsp_data[7] i_dom_cnt_rsp_data[9]}
  1195 {i_dom_cnt_rsp_data[12]}
  1205 {i_dom_cnt_rsp_data[3]}
  1210 {i_dom_cnt_rsp_data[10] i_dom_cnt_rsp_data[11]}
  1220 {i_conflict_count[18] i_conflict_count[20] i_conflict_count[23] i_conflict_count[24] i_conflict_count[25] i_conflict_count[27]}
  1225 {i_conflict_count[31]}
  1230 {i_conflict_count[21] i_conflict_count[28]}
  1240 {i_dom_cnt_rsp_data[14] i_dom_cnt_rsp_data[16] i_dom_cnt_rsp_data[17] i_dom_cnt_rsp_data[19] i_dom_cnt_rsp_data[29] i_rd_err}
  1245 {i_dom_cnt_rsp_data[13] i_dom_cnt_rsp_data[15]}
  1260 {i_dom_cnt_rsp_data[4] i_dom_cnt_rsp_data[26]}
  1265 {i_dom_cnt_rsp_data[8] i_dom_cnt_rsp_data[22] i_dom_cnt_rsp_data[30]}
  1275 {i_fill_valid[13]}
  1280 {i_fill_valid[5] i_fill_valid[38]}
  1285 {i_fill_valid[30]}
  1290 {i_fill_valid[28] i_fill_valid[29] i_fill_valid[31]}
  1295 {i_dom_cnt_rsp_data[0] i_fill_valid[25]}
  1300 {i_fill_valid[6] i_fill_valid[32] i_fill_valid[33]}
  1305 {i_refresh_busy}
  1310 {i_fill_valid[7] i_fill_valid[27]}
  1315 {i_fill_valid[14] i_fill_valid[15] i_walk_rsp_addr[5] i_walk_rsp_dom[0] i_walk_rsp_dom[1] i_walk_rsp_dom[2] i_walk_rsp_dom[3] i_walk_rsp_dom[4] i_walk_rsp_dom[6] i_walk_rsp_dom[7]}
  1320 {i_fill_valid[0] i_fill_valid[8] i_walk_rsp_addr[0] i_walk_rsp_addr[1] i_walk_rsp_addr[2] i_walk_rsp_addr[3] i_walk_rsp_addr[4] i_walk_rsp_addr[6] i_walk_rsp_addr[7] i_walk_rsp_addr[8] i_walk_rsp_addr[9] i_walk_rsp_addr[10] i_walk_rsp_addr[11] i_walk_rsp_addr[12] i_walk_rsp_addr[13] i_walk_rsp_addr[14] i_walk_rsp_addr[15] i_walk_rsp_addr[16] i_walk_rsp_addr[17] i_walk_rsp_addr[18] i_walk_rsp_addr[19] i_walk_rsp_addr[20] i_walk_rsp_addr[21] i_walk_rsp_addr[22] i_walk_rsp_addr[23] i_walk_rsp_addr[24] i_walk_rsp_addr[25] i_walk_rsp_addr[26] i_walk_rsp_addr[27] i_walk_rsp_addr[28] i_walk_rsp_addr[29] i_walk_rsp_addr[30] i_walk_rsp_addr[31] i_walk_rsp_addr[32] i_walk_rsp_addr[33] i_walk_rsp_addr[34] i_walk_rsp_addr[35] i_walk_rsp_addr[36] i_walk_rsp_addr[37] i_walk_rsp_addr[38] i_walk_rsp_addr[39] i_walk_rsp_addr[40] i_walk_rsp_addr[41] i_walk_rsp_dom[5]}
  1325 {i_fill_valid[16] i_fill_valid[26] i_fill_valid[37]}
  1335 {i_fill_valid[35] i_wr_err_addr[0] i_wr_err_addr[1] i_wr_err_addr[2] i_wr_err_addr[3] i_wr_err_addr[4] i_wr_err_addr[5] i_wr_err_addr[6] i_wr_err_addr[7] i_wr_err_addr[8] i_wr_err_addr[9] i_wr_err_addr[10] i_wr_err_addr[11] i_wr_err_addr[12] i_wr_err_addr[13] i_wr_err_addr[14] i_wr_err_addr[15] i_wr_err_addr[16] i_wr_err_addr[17] i_wr_err_addr[18] i_wr_err_addr[19] i_wr_err_addr[20] i_wr_err_addr[21] i_wr_err_addr[22] i_wr_err_addr[23] i_wr_err_addr[24] i_wr_err_addr[25] i_wr_err_addr[26] i_wr_err_addr[27] i_wr_err_addr[28] i_wr_err_addr[29] i_wr_err_addr[30] i_wr_err_addr[31] i_wr_err_addr[32] i_wr_err_addr[33] i_wr_err_addr[34] i_wr_err_addr[35] i_wr_err_addr[36] i_wr_err_addr[37] i_wr_err_addr[38] i_wr_err_addr[39] i_wr_err_addr[40] i_wr_err_addr[41]}
  1340 {i_fill_valid[11]}
  1345 {i_dom_cnt_rsp_data[5] i_fill_valid[4] i_fill_valid[20] i_fill_valid[24]}
  1350 {i_fill_valid[39]}
  1355 {i_fill_valid[36]}
  1360 {i_fill_valid[1] i_fill_valid[9] i_fill_valid[10] i_fill_valid[18]}
  1365 {i_fill_valid[22] i_fill_valid[34]}
  1370 {i_fill_valid[2] i_fill_valid[12] i_fill_valid[19]}
  1380 {i_fill_valid[3] i_fill_valid[21]}
  1385 {i_fill_valid[17] i_fill_valid[23]}
  1455 {i_key_request}
  1630 {i_fill_fptr[152]}
  1635 {i_fill_fptr[349]}
  1640 {i_fill_fptr[64] i_fill_fptr[348]}
  1645 {i_fill_fptr[163] i_fill_fptr[350] i_fill_fptr[351] i_fill_fptr[438]}
  1650 {i_fill_fptr[86]}
  1660 {i_fill_fptr[305] i_fill_fptr[306]}
  1665 {i_fill_fptr[65] i_fill_fptr[74] i_fill_fptr[84] i_fill_fptr[85] i_fill_fptr[87] i_fill_fptr[174] i_fill_fptr[304] i_fill_fptr[307] i_fill_fptr[338]}
  1670 {i_fill_fptr[63] i_fill_fptr[96] i_fill_fptr[151] i_fill_fptr[326] i_fill_fptr[327] i_fill_fptr[329] i_fill_fptr[360] i_fill_fptr[372] i_fill_fptr[437]}
  1675 {i_fill_fptr[75] i_fill_fptr[95] i_fill_fptr[150] i_fill_fptr[153] i_fill_fptr[318] i_fill_fptr[328] i_fill_fptr[339] i_fill_fptr[371] i_fill_fptr[426]}
  1680 {i_fill_fptr[73] i_fill_fptr[76] i_fill_fptr[162] i_fill_fptr[293] i_fill_fptr[295] i_fill_fptr[316] i_fill_fptr[337] i_fill_fptr[340] i_fill_fptr[361] i_fill_fptr[362] i_fill_fptr[370] i_fill_fptr[373] i_fill_fptr[425] i_fill_fptr[427] i_fill_fptr[428] i_fill_fptr[436] i_fill_fptr[439]}
  1685 {i_fill_fptr[62] i_fill_fptr[97] i_fill_fptr[98] i_fill_fptr[164] i_fill_fptr[294] i_fill_fptr[315] i_fill_fptr[317] i_fill_fptr[359] i_fill_fptr[381]}
  1690 {i_fill_fptr[8] i_fill_fptr[228] i_fill_fptr[296] i_fill_fptr[384] i_fill_fptr[415]}
  1695 {i_fill_fptr[184] i_fill_fptr[229] i_fill_fptr[230] i_fill_fptr[382] i_fill_fptr[414] i_fill_fptr[416]}
  1700 {i_fill_fptr[7] i_fill_fptr[9] i_fill_fptr[10] i_fill_fptr[173] i_fill_fptr[227] i_fill_fptr[417]}
  1705 {i_fill_fptr[172] i_fill_fptr[175] i_fill_fptr[183] i_fill_fptr[185] i_fill_fptr[186] i_fill_fptr[218] i_fill_fptr[240]}
  1710 {i_fill_fptr[129] i_fill_fptr[130] i_fill_fptr[131] i_fill_fptr[161] i_fill_fptr[206] i_fill_fptr[284]}
  1715 {i_fill_fptr[128] i_fill_fptr[285] i_fill_fptr[393]}
  1720 {i_fill_fptr[207] i_fill_fptr[208] i_fill_fptr[283] i_fill_fptr[383] i_fill_fptr[394]}
  1725 {i_fill_fptr[140] i_fill_fptr[205] i_fill_fptr[261] i_fill_fptr[282] i_fill_fptr[395] i_fill_fptr[403]}
  1730 {i_fill_fptr[30] i_fill_fptr[40] i_fill_fptr[41] i_fill_fptr[42] i_fill_fptr[43] i_fill_fptr[139] i_fill_fptr[141] i_fill_fptr[142] i_fill_fptr[250] i_fill_fptr[392]}
  1735 {i_fill_fptr[29] i_fill_fptr[31] i_fill_fptr[32] i_fill_fptr[107] i_fill_fptr[108] i_fill_fptr[118] i_fill_fptr[197] i_fill_fptr[249] i_fill_fptr[251] i_fill_fptr[262] i_fill_fptr[263]}
  1740 {i_fill_fptr[106] i_fill_fptr[109] i_fill_fptr[194] i_fill_fptr[252] i_fill_fptr[260] i_fill_fptr[404]}
  1745 {i_fill_fptr[117] i_fill_fptr[119] i_fill_fptr[120] i_fill_fptr[196] i_fill_fptr[272] i_fill_fptr[405] i_fill_fptr[406]}
  1750 {i_fill_fptr[195] i_fill_fptr[273]}
  1755 {i_fill_fptr[274] i_walk_all}
  1760 {i_fill_fptr[53] i_fill_fptr[271]}
  1765 {i_fill_fptr[18] i_fill_fptr[19] i_fill_fptr[21]}
  1770 {i_fill_fptr[20] i_fill_fptr[52] i_fill_fptr[239]}
  1775 {i_fill_fptr[51] i_fill_fptr[54] i_fill_fptr[217] i_fill_fptr[219] i_fill_fptr[238] i_fill_fptr[241]}
  1780 {i_fill_fptr[216]}
  1895 {i_walk_rd_ready}
}

set budget_outputs {
   300 {o_part_bitmap[39] o_part_bitmap[40] o_part_bitmap[42] o_part_bitmap[171] o_part_bitmap[251]}
   305 {o_part_bitmap[30] o_part_bitmap[72] o_part_bitmap[73] o_part_bitmap[178] o_part_bitmap[230]}
   310 {o_part_bitmap[12] o_part_bitmap[31] o_part_bitmap[33] o_part_bitmap[35] o_part_bitmap[36] o_part_bitmap[37] o_part_bitmap[38] o_part_bitmap[66] o_part_bitmap[69] o_part_bitmap[88] o_part_bitmap[89] o_part_bitmap[94] o_part_bitmap[138] o_part_bitmap[140] o_part_bitmap[162] o_part_bitmap[168] o_part_bitmap[184] o_part_bitmap[185] o_part_bitmap[187] o_part_bitmap[210] o_part_bitmap[225] o_part_bitmap[226] o_part_bitmap[227] o_part_bitmap[228] o_part_bitmap[255]}
   315 {o_part_bitmap[3] o_part_bitmap[8] o_part_bitmap[15] o_part_bitmap[20] o_part_bitmap[21] o_part_bitmap[22] o_part_bitmap[24] o_part_bitmap[25] o_part_bitmap[26] o_part_bitmap[27] o_part_bitmap[34] o_part_bitmap[41] o_part_bitmap[43] o_part_bitmap[46] o_part_bitmap[75] o_part_bitmap[76] o_part_bitmap[85] o_part_bitmap[92] o_part_bitmap[120] o_part_bitmap[124] o_part_bitmap[136] o_part_bitmap[143] o_part_bitmap[151] o_part_bitmap[155] o_part_bitmap[160] o_part_bitmap[164] o_part_bitmap[165] o_part_bitmap[167] o_part_bitmap[170] o_part_bitmap[172] o_part_bitmap[173] o_part_bitmap[174] o_part_bitmap[177] o_part_bitmap[180] o_part_bitmap[181] o_part_bitmap[188] o_part_bitmap[189] o_part_bitmap[193] o_part_bitmap[194] o_part_bitmap[208] o_part_bitmap[219] o_part_bitmap[229] o_part_bitmap[252]}
   320 {o_part_bitmap[11] o_part_bitmap[19] o_part_bitmap[23] o_part_bitmap[28] o_part_bitmap[29] o_part_bitmap[44] o_part_bitmap[45] o_part_bitmap[62] o_part_bitmap[70] o_part_bitmap[71] o_part_bitmap[74] o_part_bitmap[78] o_part_bitmap[81] o_part_bitmap[82] o_part_bitmap[87] o_part_bitmap[90] o_part_bitmap[91] o_part_bitmap[95] o_part_bitmap[112] o_part_bitmap[123] o_part_bitmap[127] o_part_bitmap[130] o_part_bitmap[135] o_part_bitmap[147] o_part_bitmap[152] o_part_bitmap[156] o_part_bitmap[161] o_part_bitmap[163] o_part_bitmap[166] o_part_bitmap[169] o_part_bitmap[179] o_part_bitmap[183] o_part_bitmap[211] o_part_bitmap[212] o_part_bitmap[213] o_part_bitmap[220] o_part_bitmap[233]}
   325 {o_part_bitmap[1] o_part_bitmap[5] o_part_bitmap[7] o_part_bitmap[10] o_part_bitmap[13] o_part_bitmap[14] o_part_bitmap[17] o_part_bitmap[18] o_part_bitmap[32] o_part_bitmap[47] o_part_bitmap[48] o_part_bitmap[50] o_part_bitmap[53] o_part_bitmap[56] o_part_bitmap[57] o_part_bitmap[59] o_part_bitmap[65] o_part_bitmap[67] o_part_bitmap[68] o_part_bitmap[77] o_part_bitmap[79] o_part_bitmap[84] o_part_bitmap[86] o_part_bitmap[93] o_part_bitmap[103] o_part_bitmap[104] o_part_bitmap[107] o_part_bitmap[108] o_part_bitmap[117] o_part_bitmap[129] o_part_bitmap[131] o_part_bitmap[132] o_part_bitmap[133] o_part_bitmap[134] o_part_bitmap[137] o_part_bitmap[139] o_part_bitmap[141] o_part_bitmap[142] o_part_bitmap[158] o_part_bitmap[175] o_part_bitmap[186] o_part_bitmap[190] o_part_bitmap[191] o_part_bitmap[195] o_part_bitmap[196] o_part_bitmap[209] o_part_bitmap[231] o_part_bitmap[232] o_part_bitmap[234] o_part_bitmap[239] o_part_bitmap[242] o_part_bitmap[245] o_part_bitmap[253] o_part_bitmap[254]}
   330 {o_part_bitmap[0] o_part_bitmap[6] o_part_bitmap[9] o_part_bitmap[16] o_part_bitmap[49] o_part_bitmap[51] o_part_bitmap[64] o_part_bitmap[83] o_part_bitmap[99] o_part_bitmap[110] o_part_bitmap[113] o_part_bitmap[114] o_part_bitmap[115] o_part_bitmap[118] o_part_bitmap[121] o_part_bitmap[125] o_part_bitmap[126] o_part_bitmap[128] o_part_bitmap[146] o_part_bitmap[149] o_part_bitmap[150] o_part_bitmap[153] o_part_bitmap[154] o_part_bitmap[157] o_part_bitmap[159] o_part_bitmap[182] o_part_bitmap[203] o_part_bitmap[214] o_part_bitmap[215] o_part_bitmap[216] o_part_bitmap[217] o_part_bitmap[218] o_part_bitmap[221] o_part_bitmap[222] o_part_bitmap[223] o_part_bitmap[224] o_part_bitmap[237] o_part_bitmap[238] o_part_bitmap[240] o_part_bitmap[243] o_part_bitmap[244] o_part_bitmap[246]}
   335 {o_part_bitmap[2] o_part_bitmap[4] o_part_bitmap[52] o_part_bitmap[54] o_part_bitmap[55] o_part_bitmap[60] o_part_bitmap[61] o_part_bitmap[96] o_part_bitmap[97] o_part_bitmap[98] o_part_bitmap[100] o_part_bitmap[101] o_part_bitmap[102] o_part_bitmap[109] o_part_bitmap[116] o_part_bitmap[122] o_part_bitmap[144] o_part_bitmap[145] o_part_bitmap[148] o_part_bitmap[176] o_part_bitmap[192] o_part_bitmap[201] o_part_bitmap[205] o_part_bitmap[206] o_part_bitmap[241] o_part_bitmap[248] o_part_bitmap[250]}
   340 {o_part_bitmap[58] o_part_bitmap[63] o_part_bitmap[80] o_part_bitmap[105] o_part_bitmap[106] o_part_bitmap[111] o_part_bitmap[119] o_part_bitmap[197] o_part_bitmap[198] o_part_bitmap[200] o_part_bitmap[204] o_part_bitmap[207] o_part_bitmap[235] o_part_bitmap[236] o_part_bitmap[247] o_part_bitmap[249]}
   345 {o_part_bitmap[199] o_part_bitmap[202]}
   360 {o_part_hold[7]}
   370 {o_part_hold[1] o_part_hold[2] o_part_hold[12] o_part_hold[13] o_part_hold[15] o_usable_ways[2]}
   375 {o_part_hold[6] o_part_hold[11] o_usable_ways[3]}
   380 {o_part_hold[14]}
   385 {o_part_hold[3] o_part_hold[4] o_part_hold[8] o_part_hold[10]}
   390 {o_part_hold[0]}
   395 {o_part_hold[5] o_part_hold[9]}
   430 {o_usable_ways[1]}
   440 {o_walk_rd_fptr[6]}
   445 {o_usable_ways[0]}
   455 {o_tie_skew1}
   460 {o_walk_rd_fptr[4] o_walk_rd_fptr[5]}
   465 {o_walk_op_valid}
   495 {o_walk_rd_fptr[1]}
   510 {o_walk_rd_fptr[0]}
   550 {o_walk_rd_valid}
   555 {o_conflict_threshold[1] o_conflict_threshold[2] o_dom_part[640] o_dom_part[768]}
   560 {o_dom_part[0] o_dom_part[8] o_dom_part[28] o_dom_part[128] o_dom_part[256] o_dom_part[264] o_dom_part[284] o_dom_part[644] o_dom_part[648] o_dom_part[652] o_dom_part[656] o_dom_part[668] o_dom_part[672] o_dom_part[772] o_dom_part[776] o_dom_part[780] o_dom_part[784] o_dom_part[788] o_dom_part[796] o_dom_part[800]}
   565 {o_dom_part[4] o_dom_part[12] o_dom_part[16] o_dom_part[20] o_dom_part[32] o_dom_part[132] o_dom_part[136] o_dom_part[140] o_dom_part[144] o_dom_part[156] o_dom_part[160] o_dom_part[260] o_dom_part[268] o_dom_part[272] o_dom_part[276] o_dom_part[288] o_dom_part[660] o_dom_part[764] o_dom_part[892] o_walk_rd_fptr[8]}
   570 {o_dom_part[24] o_dom_part[124] o_dom_part[148] o_dom_part[252] o_dom_part[280] o_dom_part[380] o_dom_part[664] o_dom_part[792] o_walk_rd_fptr[9]}
   575 {o_dom_part[120] o_dom_part[152] o_dom_part[376] o_dom_part[512] o_dom_part[654] o_dom_part[760] o_dom_part[888] o_dom_part[896] o_dom_part[904] o_part_min[50] o_part_min[61] o_part_min[62] o_part_min[73] o_part_min[74] o_walk_rd_fptr[10]}
   580 {o_conflict_threshold[3] o_dom_part[48] o_dom_part[142] o_dom_part[146] o_dom_part[150] o_dom_part[154] o_dom_part[248] o_dom_part[270] o_dom_part[274] o_dom_part[304] o_dom_part[516] o_dom_part[520] o_dom_part[524] o_dom_part[528] o_dom_part[532] o_dom_part[540] o_dom_part[544] o_dom_part[646] o_dom_part[658] o_dom_part[666] o_dom_part[676] o_dom_part[692] o_dom_part[782] o_dom_part[786] o_dom_part[794] o_dom_part[798] o_dom_part[802] o_dom_part[804] o_dom_part[808] o_dom_part[816] o_dom_part[820] o_dom_part[840] o_dom_part[900] o_dom_part[908] o_dom_part[912] o_dom_part[916] o_dom_part[924] o_dom_part[928] o_part_min[49]}
   585 {o_conflict_threshold[4] o_dom_part[3] o_dom_part[15] o_dom_part[19] o_dom_part[36] o_dom_part[40] o_dom_part[44] o_dom_part[52] o_dom_part[60] o_dom_part[64] o_dom_part[72] o_dom_part[80] o_dom_part[130] o_dom_part[138] o_dom_part[158] o_dom_part[162] o_dom_part[164] o_dom_part[176] o_dom_part[180] o_dom_part[258] o_dom_part[262] o_dom_part[266] o_dom_part[278] o_dom_part[282] o_dom_part[286] o_dom_part[290] o_dom_part[292] o_dom_part[296] o_dom_part[300] o_dom_part[308] o_dom_part[316] o_dom_part[320] o_dom_part[328] o_dom_part[336] o_dom_part[414] o_dom_part[536] o_dom_part[636] o_dom_part[642] o_dom_part[650] o_dom_part[662] o_dom_part[670] o_dom_part[674] o_dom_part[680] o_dom_part[684] o_dom_part[688] o_dom_part[700] o_dom_part[704] o_dom_part[712] o_dom_part[716] o_dom_part[720] o_dom_part[770] o_dom_part[812] o_dom_part[828] o_dom_part[832] o_dom_part[836] o_dom_part[844] o_dom_part[848] o_dom_part[894] o_dom_part[920] o_dom_part[922] o_dom_part[1020]}
   590 {o_dom_part[7] o_dom_part[11] o_dom_part[18] o_dom_part[26] o_dom_part[27] o_dom_part[31] o_dom_part[35] o_dom_part[68] o_dom_part[76] o_dom_part[134] o_dom_part[143] o_dom_part[147] o_dom_part[151] o_dom_part[155] o_dom_part[163] o_dom_part[168] o_dom_part[172] o_dom_part[188] o_dom_part[192] o_dom_part[200] o_dom_part[204] o_dom_part[208] o_dom_part[250] o_dom_part[254] o_dom_part[263] o_dom_part[267] o_dom_part[279] o_dom_part[283] o_dom_part[324] o_dom_part[332] o_dom_part[382] o_dom_part[386] o_dom_part[398] o_dom_part[406] o_dom_part[410] o_dom_part[538] o_dom_part[542] o_dom_part[696] o_dom_part[708] o_dom_part[762] o_dom_part[766] o_dom_part[774] o_dom_part[778] o_dom_part[790] o_dom_part[890] o_dom_part[898] o_dom_part[910] o_dom_part[914] o_dom_part[918] o_dom_part[926] o_dom_part[930] o_part_min[44]}
   595 {o_conflict_threshold[0] o_dom_part[1] o_dom_part[2] o_dom_part[9] o_dom_part[10] o_dom_part[13] o_dom_part[14] o_dom_part[22] o_dom_part[23] o_dom_part[30] o_dom_part[34] o_dom_part[56] o_dom_part[131] o_dom_part[139] o_dom_part[159] o_dom_part[196] o_dom_part[259] o_dom_part[271] o_dom_part[275] o_dom_part[287] o_dom_part[291] o_dom_part[312] o_dom_part[378] o_dom_part[379] o_dom_part[383] o_dom_part[390] o_dom_part[394] o_dom_part[402] o_dom_part[418] o_dom_part[514] o_dom_part[522] o_dom_part[526] o_dom_part[530] o_dom_part[534] o_dom_part[546] o_dom_part[632] o_dom_part[634] o_dom_part[824] o_dom_part[902] o_dom_part[906] o_dom_part[1016] o_dom_part[1018] o_part_min[7] o_part_min[43] o_part_min[60] o_part_min[67] o_part_min[68]}
   600 {o_conflict_threshold[5] o_dom_part[5] o_dom_part[6] o_dom_part[25] o_dom_part[33] o_dom_part[122] o_dom_part[123] o_dom_part[126] o_dom_part[127] o_dom_part[135] o_dom_part[165] o_dom_part[166] o_dom_part[178] o_dom_part[181] o_dom_part[182] o_dom_part[184] o_dom_part[185] o_dom_part[189] o_dom_part[209] o_dom_part[251] o_dom_part[255] o_dom_part[506] o_dom_part[510] o_dom_part[513] o_dom_part[518] o_dom_part[521] o_dom_part[548] o_dom_part[552] o_dom_part[560] o_dom_part[564] o_dom_part[584] o_dom_part[638] o_dom_part[641] o_dom_part[653] o_dom_part[661] o_dom_part[665] o_dom_part[690] o_dom_part[694] o_dom_part[702] o_dom_part[797] o_dom_part[801] o_dom_part[806] o_dom_part[822] o_dom_part[932] o_dom_part[936] o_dom_part[944] o_dom_part[948] o_dom_part[968] o_dom_part[1022] o_part_min[8] o_part_min[20] o_part_min[31] o_part_min[32] o_part_min[48] o_part_min[72] o_part_min[90] o_part_min[91] o_part_min[92] o_walk_rd_fptr[7]}
   605 {o_dom_part[17] o_dom_part[29] o_dom_part[169] o_dom_part[170] o_dom_part[177] o_dom_part[197] o_dom_part[198] o_dom_part[201] o_dom_part[205] o_dom_part[210] o_dom_part[294] o_dom_part[298] o_dom_part[310] o_dom_part[326] o_dom_part[517] o_dom_part[525] o_dom_part[533] o_dom_part[537] o_dom_part[541] o_dom_part[545] o_dom_part[556] o_dom_part[572] o_dom_part[576] o_dom_part[588] o_dom_part[592] o_dom_part[633] o_dom_part[645] o_dom_part[657] o_dom_part[669] o_dom_part[698] o_dom_part[706] o_dom_part[710] o_dom_part[722] o_dom_part[781] o_dom_part[785] o_dom_part[793] o_dom_part[810] o_dom_part[818] o_dom_part[850] o_dom_part[940] o_dom_part[946] o_dom_part[956] o_dom_part[960] o_dom_part[964] o_dom_part[972] o_dom_part[976] o_part_min[14] o_part_min[19] o_part_min[38] o_part_min[54] o_part_min[66] o_part_min[78] o_part_min[79] o_part_min[80] o_part_min[84] o_part_min[85] o_part_min[86]}
   610 {o_dom_part[21] o_dom_part[39] o_dom_part[43] o_dom_part[50] o_dom_part[51] o_dom_part[59] o_dom_part[71] o_dom_part[75] o_dom_part[121] o_dom_part[125] o_dom_part[167] o_dom_part[171] o_dom_part[173] o_dom_part[174] o_dom_part[179] o_dom_part[183] o_dom_part[186] o_dom_part[190] o_dom_part[191] o_dom_part[193] o_dom_part[194] o_dom_part[202] o_dom_part[206] o_dom_part[295] o_dom_part[299] o_dom_part[306] o_dom_part[311] o_dom_part[318] o_dom_part[338] o_dom_part[384] o_dom_part[388] o_dom_part[392] o_dom_part[396] o_dom_part[412] o_dom_part[415] o_dom_part[422] o_dom_part[426] o_dom_part[438] o_dom_part[446] o_dom_part[529] o_dom_part[550] o_dom_part[554] o_dom_part[562] o_dom_part[574] o_dom_part[580] o_dom_part[637] o_dom_part[649] o_dom_part[655] o_dom_part[659] o_dom_part[667] o_dom_part[673] o_dom_part[678] o_dom_part[682] o_dom_part[686] o_dom_part[714] o_dom_part[718] o_dom_part[761] o_dom_part[769] o_dom_part[777] o_dom_part[783] o_dom_part[789] o_dom_part[814] o_dom_part[826] o_dom_part[830] o_dom_part[834] o_dom_part[838] o_dom_part[842] o_dom_part[893] o_dom_part[923] o_dom_part[934] o_dom_part[938] o_dom_part[952] o_dom_part[966] o_part_min[13] o_part_min[37] o_part_min[55]}
   615 {o_dom_part[38] o_dom_part[42] o_dom_part[46] o_dom_part[55] o_dom_part[58] o_dom_part[63] o_dom_part[79] o_dom_part[83] o_dom_part[187] o_dom_part[199] o_dom_part[211] o_dom_part[293] o_dom_part[302] o_dom_part[307] o_dom_part[314] o_dom_part[322] o_dom_part[327] o_dom_part[330] o_dom_part[334] o_dom_part[339] o_dom_part[400] o_dom_part[404] o_dom_part[407] o_dom_part[411] o_dom_part[413] o_dom_part[416] o_dom_part[430] o_dom_part[434] o_dom_part[454] o_dom_part[466] o_dom_part[539] o_dom_part[558] o_dom_part[566] o_dom_part[568] o_dom_part[643] o_dom_part[647] o_dom_part[651] o_dom_part[663] o_dom_part[671] o_dom_part[724] o_dom_part[748] o_dom_part[765] o_dom_part[773] o_dom_part[787] o_dom_part[795] o_dom_part[799] o_dom_part[846] o_dom_part[852] o_dom_part[864] o_dom_part[876] o_dom_part[880] o_dom_part[889] o_dom_part[899] o_dom_part[911] o_dom_part[917] o_dom_part[921] o_dom_part[927] o_dom_part[942] o_dom_part[950] o_dom_part[954] o_dom_part[958] o_dom_part[970] o_dom_part[974] o_dom_part[978] o_part_min[42] o_part_min[56]}
   620 {o_conflict_threshold[6] o_dom_part[37] o_dom_part[41] o_dom_part[47] o_dom_part[49] o_dom_part[54] o_dom_part[62] o_dom_part[66] o_dom_part[67] o_dom_part[70] o_dom_part[74] o_dom_part[82] o_dom_part[84] o_dom_part[175] o_dom_part[195] o_dom_part[203] o_dom_part[207] o_dom_part[212] o_dom_part[224] o_dom_part[303] o_dom_part[315] o_dom_part[317] o_dom_part[319] o_dom_part[323] o_dom_part[329] o_dom_part[331] o_dom_part[333] o_dom_part[337] o_dom_part[340] o_dom_part[385] o_dom_part[387] o_dom_part[389] o_dom_part[391] o_dom_part[395] o_dom_part[397] o_dom_part[399] o_dom_part[401] o_dom_part[403] o_dom_part[405] o_dom_part[408] o_dom_part[409] o_dom_part[417] o_dom_part[419] o_dom_part[442] o_dom_part[450] o_dom_part[458] o_dom_part[508] o_dom_part[523] o_dom_part[527] o_dom_part[531] o_dom_part[543] o_dom_part[547] o_dom_part[570] o_dom_part[578] o_dom_part[582] o_dom_part[586] o_dom_part[590] o_dom_part[594] o_dom_part[675] o_dom_part[732] o_dom_part[736] o_dom_part[740] o_dom_part[752] o_dom_part[756] o_dom_part[763] o_dom_part[771] o_dom_part[775] o_dom_part[779] o_dom_part[791] o_dom_part[803] o_dom_part[860] o_dom_part[868] o_dom_part[872] o_dom_part[884] o_dom_part[895] o_dom_part[897] o_dom_part[907] o_dom_part[909] o_dom_part[915] o_dom_part[919] o_dom_part[925] o_dom_part[929] o_dom_part[931] o_dom_part[962] o_dom_part[1019] o_part_min[6]}
   625 {o_dom_part[53] o_dom_part[57] o_dom_part[61] o_dom_part[65] o_dom_part[78] o_dom_part[92] o_dom_part[96] o_dom_part[100] o_dom_part[108] o_dom_part[220] o_dom_part[228] o_dom_part[232] o_dom_part[236] o_dom_part[240] o_dom_part[244] o_dom_part[305] o_dom_part[309] o_dom_part[335] o_dom_part[341] o_dom_part[345] o_dom_part[348] o_dom_part[352] o_dom_part[356] o_dom_part[357] o_dom_part[364] o_dom_part[365] o_dom_part[368] o_dom_part[369] o_dom_part[372] o_dom_part[393] o_dom_part[462] o_dom_part[504] o_dom_part[507] o_dom_part[509] o_dom_part[515] o_dom_part[519] o_dom_part[535] o_dom_part[573] o_dom_part[639] o_dom_part[689] o_dom_part[713] o_dom_part[744] o_dom_part[767] o_dom_part[817] o_dom_part[821] o_dom_part[829] o_dom_part[837] o_dom_part[841] o_dom_part[856] o_dom_part[891] o_dom_part[901] o_dom_part[903] o_dom_part[905] o_dom_part[913] o_dom_part[1017] o_dom_part[1023] o_part_min[0] o_part_min[1] o_part_min[2] o_part_min[12] o_part_min[30] o_part_min[81] o_part_min[87]}
   630 {o_dom_part[45] o_dom_part[73] o_dom_part[77] o_dom_part[81] o_dom_part[104] o_dom_part[112] o_dom_part[116] o_dom_part[129] o_dom_part[141] o_dom_part[145] o_dom_part[273] o_dom_part[277] o_dom_part[349] o_dom_part[353] o_dom_part[360] o_dom_part[361] o_dom_part[373] o_dom_part[505] o_dom_part[511] o_dom_part[561] o_dom_part[565] o_dom_part[569] o_dom_part[577] o_dom_part[581] o_dom_part[585] o_dom_part[635] o_dom_part[693] o_dom_part[701] o_dom_part[709] o_dom_part[717] o_dom_part[721] o_dom_part[728] o_dom_part[805] o_dom_part[809] o_dom_part[825] o_dom_part[833] o_dom_part[849] o_dom_part[1021] o_part_min[18] o_part_min[57] o_part_min[63] o_part_min[64] o_part_min[69] o_part_min[82] o_part_min[93] o_part_min[94]}
   635 {o_conflict_threshold[7] o_conflict_threshold[8] o_dom_part[69] o_dom_part[88] o_dom_part[133] o_dom_part[137] o_dom_part[149] o_dom_part[153] o_dom_part[157] o_dom_part[216] o_dom_part[261] o_dom_part[269] o_dom_part[281] o_dom_part[285] o_dom_part[289] o_dom_part[301] o_dom_part[313] o_dom_part[344] o_dom_part[377] o_dom_part[381] o_dom_part[420] o_dom_part[423] o_dom_part[424] o_dom_part[432] o_dom_part[436] o_dom_part[456] o_dom_part[549] o_dom_part[553] o_dom_part[563] o_dom_part[589] o_dom_part[593] o_dom_part[677] o_dom_part[681] o_dom_part[685] o_dom_part[691] o_dom_part[697] o_dom_part[705] o_dom_part[807] o_dom_part[811] o_dom_part[813] o_dom_part[823] o_dom_part[845] o_dom_part[935] o_dom_part[947] o_dom_part[980] o_dom_part[1004] o_part_min[36] o_part_min[51] o_part_min[58] o_part_min[70] o_part_min[75] o_part_min[76] o_part_min[88]}
   640 {o_dom_part[161] o_dom_part[214] o_dom_part[226] o_dom_part[230] o_dom_part[234] o_dom_part[246] o_dom_part[249] o_dom_part[257] o_dom_part[265] o_dom_part[297] o_dom_part[421] o_dom_part[425] o_dom_part[427] o_dom_part[428] o_dom_part[431] o_dom_part[437] o_dom_part[439] o_dom_part[444] o_dom_part[445] o_dom_part[447] o_dom_part[448] o_dom_part[455] o_dom_part[460] o_dom_part[464] o_dom_part[551] o_dom_part[555] o_dom_part[557] o_dom_part[575] o_dom_part[596] o_dom_part[695] o_dom_part[703] o_dom_part[711] o_dom_part[719] o_dom_part[723] o_dom_part[726] o_dom_part[730] o_dom_part[758] o_dom_part[819] o_dom_part[827] o_dom_part[851] o_dom_part[854] o_dom_part[878] o_dom_part[882] o_dom_part[939] o_dom_part[945] o_dom_part[967] o_dom_part[979] o_dom_part[988] o_dom_part[992] o_dom_part[996] o_dom_part[1008] o_dom_part[1012] o_part_min[24] o_part_min[25] o_part_min[26]}
   645 {o_dom_part[111] o_dom_part[218] o_dom_part[238] o_dom_part[242] o_dom_part[253] o_dom_part[342] o_dom_part[346] o_dom_part[366] o_dom_part[429] o_dom_part[433] o_dom_part[435] o_dom_part[443] o_dom_part[451] o_dom_part[452] o_dom_part[453] o_dom_part[459] o_dom_part[465] o_dom_part[467] o_dom_part[559] o_dom_part[567] o_dom_part[604] o_dom_part[608] o_dom_part[612] o_dom_part[620] o_dom_part[624] o_dom_part[679] o_dom_part[683] o_dom_part[687] o_dom_part[699] o_dom_part[707] o_dom_part[715] o_dom_part[734] o_dom_part[738] o_dom_part[742] o_dom_part[750] o_dom_part[754] o_dom_part[815] o_dom_part[831] o_dom_part[839] o_dom_part[843] o_dom_part[847] o_dom_part[858] o_dom_part[866] o_dom_part[870] o_dom_part[874] o_dom_part[933] o_dom_part[937] o_dom_part[943] o_dom_part[949] o_dom_part[951] o_dom_part[955] o_dom_part[957] o_dom_part[959] o_dom_part[971] o_dom_part[973] o_dom_part[975] o_dom_part[977] o_dom_part[1000] o_part_min[52]}
   650 {o_dom_part[91] o_dom_part[107] o_dom_part[110] o_dom_part[114] o_dom_part[115] o_dom_part[215] o_dom_part[222] o_dom_part[231] o_dom_part[343] o_dom_part[347] o_dom_part[354] o_dom_part[358] o_dom_part[362] o_dom_part[370] o_dom_part[440] o_dom_part[441] o_dom_part[449] o_dom_part[457] o_dom_part[463] o_dom_part[468] o_dom_part[470] o_dom_part[474] o_dom_part[480] o_dom_part[484] o_dom_part[486] o_dom_part[492] o_dom_part[494] o_dom_part[496] o_dom_part[571] o_dom_part[579] o_dom_part[583] o_dom_part[587] o_dom_part[591] o_dom_part[595] o_dom_part[598] o_dom_part[610] o_dom_part[614] o_dom_part[616] o_dom_part[618] o_dom_part[622] o_dom_part[626] o_dom_part[628] o_dom_part[630] o_dom_part[746] o_dom_part[835] o_dom_part[862] o_dom_part[886] o_dom_part[941] o_dom_part[953] o_dom_part[961] o_dom_part[963] o_dom_part[965] o_dom_part[969] o_dom_part[984] o_dom_part[990] o_dom_part[994] o_dom_part[1006] o_dom_part[1014] o_part_min[3]}
   655 {o_conflict_threshold[10] o_dom_part[87] o_dom_part[90] o_dom_part[98] o_dom_part[99] o_dom_part[102] o_dom_part[103] o_dom_part[106] o_dom_part[119] o_dom_part[227] o_dom_part[235] o_dom_part[239] o_dom_part[243] o_dom_part[247] o_dom_part[321] o_dom_part[350] o_dom_part[351] o_dom_part[355] o_dom_part[359] o_dom_part[367] o_dom_part[371] o_dom_part[374] o_dom_part[375] o_dom_part[461] o_dom_part[476] o_dom_part[482] o_dom_part[488] o_dom_part[490] o_dom_part[498] o_dom_part[500] o_dom_part[502] o_dom_part[600] o_dom_part[602] o_dom_part[606] o_dom_part[982] o_dom_part[986] o_dom_part[998] o_dom_part[1002] o_dom_part[1010] o_part_min[16] o_part_min[22] o_part_min[45] o_part_min[46] o_part_min[65] o_part_min[71] o_part_min[95]}
   660 {o_conflict_threshold[9] o_dom_part[86] o_dom_part[89] o_dom_part[94] o_dom_part[95] o_dom_part[113] o_dom_part[118] o_dom_part[219] o_dom_part[223] o_dom_part[363] o_dom_part[478] o_part_min[4] o_part_min[9] o_part_min[10] o_part_min[33] o_part_min[40] o_part_min[59] o_part_min[77] o_part_min[83]}
   665 {o_dom_part[85] o_dom_part[97] o_dom_part[109] o_dom_part[117] o_dom_part[213] o_dom_part[472] o_dom_part[597] o_dom_part[609] o_dom_part[613] o_dom_part[621] o_dom_part[625] o_dom_part[629] o_dom_part[725] o_dom_part[853] o_dom_part[869] o_dom_part[877] o_dom_part[881] o_part_min[21] o_part_min[27] o_part_min[34] o_part_min[89]}
   670 {o_conflict_threshold[11] o_dom_part[93] o_dom_part[101] o_dom_part[105] o_dom_part[217] o_dom_part[225] o_dom_part[229] o_dom_part[233] o_dom_part[237] o_dom_part[245] o_dom_part[601] o_dom_part[605] o_dom_part[617] o_dom_part[729] o_dom_part[733] o_dom_part[737] o_dom_part[741] o_dom_part[749] o_dom_part[753] o_dom_part[757] o_dom_part[857] o_dom_part[865] o_part_min[15] o_part_min[28]}
   675 {o_dom_part[221] o_dom_part[241] o_dom_part[325] o_dom_part[727] o_dom_part[745] o_dom_part[861] o_dom_part[871] o_dom_part[873] o_dom_part[879] o_dom_part[883] o_dom_part[885] o_part_min[39]}
   680 {o_conflict_threshold[12] o_dom_part[469] o_dom_part[471] o_dom_part[475] o_dom_part[487] o_dom_part[493] o_dom_part[495] o_dom_part[599] o_dom_part[611] o_dom_part[615] o_dom_part[627] o_dom_part[731] o_dom_part[735] o_dom_part[739] o_dom_part[751] o_dom_part[759] o_dom_part[855] o_dom_part[859] o_dom_part[867] o_dom_part[995]}
   685 {o_dom_part[473] o_dom_part[481] o_dom_part[483] o_dom_part[485] o_dom_part[489] o_dom_part[491] o_dom_part[499] o_dom_part[501] o_dom_part[503] o_dom_part[607] o_dom_part[619] o_dom_part[623] o_dom_part[743] o_dom_part[747] o_dom_part[755] o_dom_part[875] o_dom_part[887] o_dom_part[981] o_dom_part[983] o_dom_part[985] o_dom_part[987] o_dom_part[989] o_dom_part[991] o_dom_part[993] o_dom_part[999] o_dom_part[1005] o_dom_part[1007] o_dom_part[1011] o_dom_part[1013] o_dom_part[1015]}
   690 {o_dom_part[479] o_dom_part[497] o_dom_part[603] o_dom_part[631] o_dom_part[863] o_dom_part[997] o_dom_part[1001] o_dom_part[1003] o_dom_part[1009] o_part_min[17] o_part_min[23] o_part_min[41] o_part_min[53]}
   695 {o_dom_part[477]}
   700 {o_part_min[29]}
   710 {o_conflict_threshold[14] o_part_min[47]}
   715 {o_part_min[5] o_part_min[11]}
   720 {o_conflict_threshold[13] o_part_min[35]}
   755 {o_conflict_threshold[15]}
   765 {o_conflict_threshold[17] o_conflict_threshold[18]}
   770 {o_walk_op_dom[0]}
   780 {o_conflict_threshold[16]}
   795 {o_walk_op_dom[4]}
   835 {o_part_max[37] o_part_max[38]}
   840 {o_part_max[39]}
   845 {o_walk_op_dom[1]}
   850 {o_conflict_threshold[19] o_conflict_threshold[20] o_walk_op_dom[3]}
   855 {o_part_max[1] o_part_max[2]}
   860 {o_part_max[3] o_part_max[8] o_part_max[62]}
   865 {o_part_max[7] o_part_max[9] o_part_max[61] o_part_max[63]}
   875 {o_part_max[91] o_part_max[92] o_part_weight[37] o_part_weight[38]}
   880 {o_part_max[36] o_part_max[43] o_part_max[44] o_part_max[49] o_part_max[50] o_part_max[79] o_part_max[80] o_part_max[81] o_part_max[93]}
   885 {o_part_max[20] o_part_max[40] o_part_max[45] o_part_max[51] o_part_weight[36]}
   890 {o_part_max[19] o_part_max[21] o_part_max[25] o_part_max[26] o_part_max[73] o_part_max[74] o_walk_op_dom[2]}
   895 {o_conflict_threshold[21] o_part_max[27] o_part_max[32] o_part_max[75]}
   900 {o_part_max[0] o_part_max[31] o_part_max[33] o_part_max[90]}
   905 {o_conflict_threshold[22] o_part_max[4] o_part_max[6] o_part_max[48] o_part_max[60] o_part_weight[10] o_part_weight[11]}
   910 {o_part_max[13] o_part_max[14] o_part_max[55] o_part_max[56] o_part_max[57] o_part_max[67] o_part_max[68]}
   915 {o_key_word[1] o_part_max[15] o_part_max[30] o_part_max[69]}
   920 {o_key_word[2] o_part_max[10] o_part_max[64] o_part_max[78]}
   925 {o_part_max[42] o_part_max[94] o_part_weight[9] o_part_weight[44] o_part_weight[45]}
   930 {o_key_commit o_key_wr o_part_max[41] o_part_weight[46] o_part_weight[47] o_part_weight[57]}
   935 {o_part_max[18] o_part_max[24] o_part_max[52] o_part_max[72]}
   940 {o_conflict_threshold[23] o_part_max[46] o_part_max[82] o_part_max[85] o_part_max[86] o_part_weight[8] o_part_weight[56]}
   945 {o_part_max[54] o_part_max[87]}
   950 {o_conflict_threshold[24] o_part_max[28] o_part_weight[34]}
   955 {o_part_max[5] o_part_max[22] o_part_weight[32] o_part_weight[33]}
   960 {o_part_max[12] o_part_max[34] o_part_max[66] o_part_max[76] o_part_max[84]}
   965 {o_part_max[70] o_part_weight[5] o_part_weight[12]}
   970 {o_part_max[58] o_part_weight[4] o_part_weight[13] o_part_weight[14] o_part_weight[25]}
   975 {o_part_weight[24] o_part_weight[58] o_part_weight[59]}
   980 {o_key_word[0] o_part_weight[6] o_part_weight[29]}
   985 {o_part_max[16] o_part_max[53] o_part_weight[28] o_walk_op_dom[6]}
   990 {o_conflict_threshold[25] o_part_weight[61]}
   995 {o_conflict_threshold[26] o_part_max[11] o_part_weight[15] o_part_weight[40] o_reloc_attempts[0]}
  1000 {o_part_weight[1] o_part_weight[41] o_part_weight[60]}
  1005 {o_part_weight[0] o_part_weight[35]}
  1010 {o_part_max[88] o_part_weight[17] o_part_weight[18] o_reloc_attempts[1]}
  1015 {o_part_max[65] o_part_max[71] o_part_weight[39]}
  1020 {o_part_max[95]}
  1025 {o_part_weight[7] o_part_weight[26] o_part_weight[30] o_part_weight[31] o_part_weight[50]}
  1030 {o_part_weight[16] o_part_weight[49]}
  1035 {o_part_weight[62]}
  1040 {o_part_max[47] o_part_max[83]}
  1045 {o_conflict_threshold[27] o_part_weight[2] o_part_weight[48]}
  1050 {o_part_max[23] o_part_max[29] o_part_weight[20] o_part_weight[21] o_part_weight[27] o_part_weight[42] o_part_weight[53] o_part_weight[54]}
  1055 {o_part_weight[22] o_part_weight[43] o_part_weight[63]}
  1060 {o_conflict_threshold[28] o_part_max[35] o_part_max[77] o_part_weight[23] o_part_weight[52]}
  1065 {o_part_max[89] o_part_weight[55]}
  1075 {o_part_max[17] o_part_max[59] o_part_weight[51]}
  1080 {o_part_weight[19]}
  1095 {o_walk_op_dom[5]}
  1105 {o_part_weight[3]}
  1110 {o_conflict_threshold[29]}
  1125 {o_refresh_cmd}
  1140 {o_conflict_threshold[30] o_conflict_threshold[31]}
  1150 {o_walk_op_dom[7] o_walk_rd_fptr[2] o_walk_rd_fptr[3]}
  1175 {o_walk_busy}
  1220 {o_dom_cnt_rd_dom[0] o_dom_cnt_rd_dom[1]}
  1265 {o_dom_cnt_rd_valid}
  1285 {o_dom_cnt_rd_dom[4]}
  1300 {o_dom_cnt_rd_dom[3]}
  1310 {o_key_data[30]}
  1315 {o_key_data[0] o_key_data[1] o_key_data[2] o_key_data[3] o_key_data[4] o_key_data[5] o_key_data[6] o_key_data[7] o_key_data[8] o_key_data[9] o_key_data[10] o_key_data[11] o_key_data[12] o_key_data[13] o_key_data[14] o_key_data[15] o_key_data[16] o_key_data[17] o_key_data[18] o_key_data[19] o_key_data[20] o_key_data[21] o_key_data[22] o_key_data[23] o_key_data[24] o_key_data[25] o_key_data[26] o_key_data[27] o_key_data[28] o_key_data[29] o_key_data[31]}
  1320 {o_walk_op_addr[10]}
  1360 {o_walk_op_addr[3]}
  1370 {o_dom_cnt_rd_dom[5] o_walk_op_addr[29]}
  1375 {o_dom_cnt_rd_dom[2]}
  1380 {o_walk_op_addr[16] o_walk_op_addr[25]}
  1395 {o_walk_op_addr[38]}
  1410 {o_walk_op_addr[12] o_walk_op_addr[19] o_walk_op_addr[20]}
  1420 {o_walk_op_addr[6] o_walk_op_addr[15] o_walk_op_addr[22] o_walk_op_addr[28] o_walk_op_addr[33]}
  1425 {o_walk_op_addr[21]}
  1430 {o_walk_op_addr[34]}
  1445 {o_walk_op_addr[9]}
  1450 {o_walk_op_addr[2] o_walk_op_addr[5] o_walk_op_addr[13] o_walk_op_addr[24]}
  1455 {o_walk_op_addr[4] o_walk_op_addr[11] o_walk_op_addr[18] o_walk_op_addr[26]}
  1460 {o_walk_op_addr[7] o_walk_op_addr[8] o_walk_op_addr[17] o_walk_op_addr[30]}
  1465 {o_walk_op_addr[1] o_walk_op_addr[14] o_walk_op_addr[23] o_walk_op_addr[27]}
  1490 {o_walk_op_addr[35] o_walk_op_addr[36] o_walk_op_addr[37] o_walk_op_addr[39] o_walk_op_addr[41]}
  1495 {o_walk_op_addr[40]}
  1510 {o_walk_op_addr[0] o_walk_op_addr[31]}
  1515 {o_dom_cnt_rd_dom[6]}
  1520 {o_walk_op_addr[32]}
  1665 {o_dom_cnt_rd_dom[7]}
}

