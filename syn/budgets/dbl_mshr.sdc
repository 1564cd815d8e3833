# ==============================================================================
# dbl_mshr.sdc
# Port budgets of dbl_mshr, generated
# ==============================================================================

# Written by syn/port_budgets.tcl (make budgets), do not edit. Each value
# is the time in ps after the clock edge at which the signal crosses the
# port, and syn/dbl_top.sdc turns it into port delays. make pnr checks
# that the RTL below is the one it lays out.

# RTL d3918b8

set budget_inputs {
   295 {i_dec[103]}
   305 {i_dec[101]}
   310 {i_dec[102]}
   340 {i_dec[99] i_dec_valid i_resolved_valid}
   345 {i_dec[100]}
   350 {i_dec[95]}
   365 {i_dec[96]}
   400 {i_dec[98]}
   405 {i_dec[1]}
   410 {i_dec[97]}
   420 {i_dec[17] i_dec[48]}
   425 {i_dec[49] i_dec[50] i_dec[51]}
   430 {i_dec[13] i_dec[16] i_dec[18] i_dec[19] i_dec[87]}
   435 {i_dec[11] i_dec[45] i_dec[47] i_dec[58]}
   440 {i_dec[14] i_dec[57] i_dec[59] i_dec[63] i_dec[66]}
   445 {i_dec[12] i_dec[15] i_dec[23] i_dec[46] i_dec[56] i_dec[61] i_dec[62] i_dec[88]}
   450 {i_dec[10] i_dec[60] i_dec[65] i_dec[67] i_dec[75] i_search_addr[11]}
   455 {i_dec[64] i_dec[68] i_dec[69] i_dec[70] i_dec[71] i_dec[72] i_dec[73] i_dec[74]}
   460 {i_dec[22]}
   465 {i_dec[20] i_dec[55]}
   470 {i_dec[52] i_dec[53] i_dec[54] i_dec[80] i_dec[81] i_dec[82] i_dec[83]}
   475 {i_dec[76] i_dec[77] i_dec[78] i_dec[79] i_search_addr[4] i_search_addr[5] i_search_addr[6] i_search_replay}
   480 {i_search_addr[3] i_search_addr[13] i_search_ent[0]}
   485 {i_search_ent[3] i_search_ent[4] i_search_ent[5]}
   490 {i_search_addr[1] i_search_addr[12] i_search_addr[14] i_search_addr[17] i_search_addr[19] i_search_addr[20] i_search_addr[25] i_search_addr[27] i_search_addr[29]}
   495 {i_search_addr[2] i_search_addr[16] i_search_addr[21] i_search_addr[22] i_search_addr[24] i_search_addr[26] i_search_ent[1] i_search_ent[2]}
   500 {i_dec[84] i_dec[85] i_search_addr[0] i_search_addr[15] i_search_addr[18] i_search_addr[23] i_search_addr[28] i_search_addr[30]}
   505 {i_dec[86] i_search_addr[9]}
   510 {i_search_addr[35] i_search_valid}
   515 {i_search_addr[7] i_search_addr[8] i_search_addr[10] i_search_addr[36] i_search_addr[37] i_search_addr[38]}
   520 {i_search_addr[33]}
   525 {i_search_addr[31]}
   530 {i_search_addr[32] i_search_addr[34]}
   555 {i_search_addr[40] i_search_addr[41]}
   560 {i_search_addr[39]}
   565 {i_resolved_seq[0] i_resolved_seq[1]}
   575 {i_part_min[50] i_part_min[61] i_part_min[62] i_part_min[73] i_part_min[74]}
   580 {i_part_min[49] i_rel_done i_wbb_giveback}
   585 {i_resolved_seq[2]}
   590 {i_part_min[44]}
   595 {i_part_min[7] i_part_min[43] i_part_min[60] i_part_min[67] i_part_min[68] i_resolved_seq[3] i_wbb_alloc_addr[24] i_wbb_alloc_addr[29]}
   600 {i_part_min[8] i_part_min[20] i_part_min[31] i_part_min[32] i_part_min[48] i_part_min[72] i_part_min[90] i_part_min[91] i_part_min[92] i_wbb_alloc_addr[23] i_wbb_alloc_addr[26]}
   605 {i_part_min[14] i_part_min[19] i_part_min[38] i_part_min[54] i_part_min[66] i_part_min[78] i_part_min[79] i_part_min[80] i_part_min[84] i_part_min[85] i_part_min[86] i_wbb_alloc_addr[3] i_wbb_alloc_addr[7] i_wbb_alloc_addr[9] i_wbb_alloc_addr[13]}
   610 {i_dec[89] i_part_min[13] i_part_min[37] i_part_min[55]}
   615 {i_dec[90] i_part_min[42] i_part_min[56]}
   620 {i_dec[91] i_part_min[6] i_resolved_seq[4] i_wbb_alloc_addr[19] i_wbb_alloc_addr[22]}
   625 {i_part_min[0] i_part_min[1] i_part_min[2] i_part_min[12] i_part_min[30] i_part_min[81] i_part_min[87] i_search_pin[37] i_wbb_alloc_addr[16] i_wbb_alloc_addr[25] i_wbb_alloc_addr[38]}
   630 {i_dec[0] i_part_min[18] i_part_min[57] i_part_min[63] i_part_min[64] i_part_min[69] i_part_min[82] i_part_min[93] i_part_min[94] i_resolved_seq[5] i_search_pin[38] i_wbb_alloc_addr[4] i_wbb_alloc_addr[8] i_wbb_alloc_addr[17] i_wbb_alloc_addr[18] i_wbb_alloc_addr[20] i_wbb_alloc_addr[21] i_wbb_alloc_addr[28]}
   635 {i_part_min[36] i_part_min[51] i_part_min[58] i_part_min[70] i_part_min[75] i_part_min[76] i_part_min[88] i_wbb_alloc_addr[2] i_wbb_alloc_addr[5] i_wbb_alloc_addr[6] i_wbb_alloc_addr[12] i_wbb_alloc_addr[15] i_wbb_alloc_addr[27] i_wbb_alloc_addr[33]}
   640 {i_part_min[24] i_part_min[25] i_part_min[26] i_search_pin[4] i_search_pin[5] i_search_pin[34] i_search_pin[39]}
   645 {i_part_min[52] i_search_pin[32] i_search_pin[36]}
   650 {i_part_min[3] i_search_pin[0] i_search_pin[1] i_search_pin[7] i_search_pin[20] i_search_pin[21] i_search_pin[23] i_search_pin[35] i_wbb_alloc_addr[0] i_wbb_alloc_addr[1] i_wbb_alloc_addr[14] i_wbb_alloc_addr[34]}
   655 {i_part_min[16] i_part_min[22] i_part_min[45] i_part_min[46] i_part_min[65] i_part_min[71] i_part_min[95] i_search_pin[2] i_search_pin[3] i_search_pin[11] i_search_pin[16] i_search_pin[17] i_search_pin[33] i_wbb_alloc_addr[31] i_wbb_alloc_addr[32] i_wbb_alloc_addr[36]}
   660 {i_part_min[4] i_part_min[9] i_part_min[10] i_part_min[33] i_part_min[40] i_part_min[59] i_part_min[77] i_part_min[83] i_resolved_seq[6] i_search_pin[22]}
   665 {i_part_min[21] i_part_min[27] i_part_min[34] i_part_min[89] i_search_pin[18] i_search_pin[19] i_wbb_claim}
   670 {i_part_min[15] i_part_min[28] i_search_pin[9] i_search_pin[12] i_wbb_alloc_addr[11] i_wbb_alloc_addr[30] i_wbb_alloc_addr[35]}
   675 {i_dec[92] i_part_min[39] i_resolved_seq[7] i_wbb_alloc_addr[10]}
   680 {i_wbb_alloc_addr[37] i_wbb_alloc_addr[40] i_wbb_alloc_addr[41]}
   685 {i_search_pin[6] i_search_pin[8]}
   690 {i_part_min[17] i_part_min[23] i_part_min[41] i_part_min[53] i_search_pin[10]}
   695 {i_dec[93] i_search_pin[13] i_search_pin[28] i_search_pin[31]}
   700 {i_dec[2] i_part_min[29] i_wbb_alloc_addr[39]}
   705 {i_search_pin[14] i_search_pin[15]}
   710 {i_part_min[47] i_search_pin[24] i_search_pin[29] i_search_pin[30]}
   715 {i_dec[3] i_part_min[5] i_part_min[11] i_search_pin[25]}
   720 {i_part_min[35] i_search_pin[26]}
   730 {i_dec[94] i_search_pin[27]}
   740 {i_slot_internal[38] i_slot_internal[46]}
   745 {i_slot_internal[1] i_slot_internal[2] i_slot_internal[6] i_slot_internal[9] i_slot_internal[10] i_slot_internal[14] i_slot_internal[17] i_slot_internal[25] i_slot_internal[26] i_slot_internal[30] i_slot_internal[49] i_slot_internal[54] i_slot_internal[57] i_slot_internal[58] i_slot_internal[62]}
   750 {i_slot_internal[3] i_slot_internal[11] i_slot_internal[18] i_slot_internal[19] i_slot_internal[22] i_slot_internal[27] i_slot_internal[33] i_slot_internal[34] i_slot_internal[35] i_slot_internal[41] i_slot_internal[42] i_slot_internal[50] i_slot_internal[51] i_slot_internal[59]}
   755 {i_slot_internal[4] i_slot_internal[28] i_slot_internal[43] i_slot_internal[44] i_slot_internal[60]}
   760 {i_slot_internal[12] i_slot_internal[13] i_slot_internal[20] i_slot_internal[36] i_slot_internal[52]}
   765 {i_slot_internal[5] i_slot_internal[7] i_slot_internal[15] i_slot_internal[21] i_slot_internal[23] i_slot_internal[29] i_slot_internal[31] i_slot_internal[37] i_slot_internal[45] i_slot_internal[53] i_slot_internal[55] i_slot_internal[61] i_slot_internal[63]}
   770 {i_slot_internal[0] i_slot_internal[16] i_slot_internal[24] i_slot_internal[39] i_slot_internal[47] i_slot_internal[48] i_slot_internal[56]}
   775 {i_dec[4] i_slot_internal[8] i_slot_internal[32]}
   780 {i_slot_internal[40]}
   795 {i_wbb_alloc_ent[5]}
   800 {i_dec[5]}
   815 {i_wbb_alloc_owned}
   820 {i_rsp_placed[4] i_wbb_alloc_ent[4]}
   825 {i_replay_ready}
   835 {i_part_max[37] i_part_max[38]}
   840 {i_part_max[39] i_rsp_queued[0]}
   855 {i_dec[6] i_part_max[1] i_part_max[2] i_rsp_placed[0] i_wbb_alloc_valid}
   860 {i_part_max[3] i_part_max[8] i_part_max[62]}
   865 {i_part_max[7] i_part_max[9] i_part_max[61] i_part_max[63] i_rsp_queued[1]}
   870 {i_wbb_alloc_ent[1] i_wbb_alloc_ent[2]}
   875 {i_dec[7] i_part_max[91] i_part_max[92] i_wbb_alloc_ent[0]}
   880 {i_part_max[36] i_part_max[43] i_part_max[44] i_part_max[49] i_part_max[50] i_part_max[79] i_part_max[80] i_part_max[81] i_part_max[93]}
   885 {i_part_max[20] i_part_max[40] i_part_max[45] i_part_max[51]}
   890 {i_part_max[19] i_part_max[21] i_part_max[25] i_part_max[26] i_part_max[73] i_part_max[74]}
   895 {i_dec[8] i_part_max[27] i_part_max[32] i_part_max[75] i_rsp_placed[1]}
   900 {i_part_max[0] i_part_max[31] i_part_max[33] i_part_max[90] i_rsp_queued[2]}
   905 {i_part_max[4] i_part_max[6] i_part_max[48] i_part_max[60]}
   910 {i_part_max[13] i_part_max[14] i_part_max[55] i_part_max[56] i_part_max[57] i_part_max[67] i_part_max[68]}
   915 {i_part_max[15] i_part_max[30] i_part_max[69] i_rsp_placed[2]}
   920 {i_part_max[10] i_part_max[64] i_part_max[78] i_wbb_alloc_ent[3]}
   925 {i_part_max[42] i_part_max[94]}
   930 {i_part_max[41]}
   935 {i_part_max[18] i_part_max[24] i_part_max[52] i_part_max[72]}
   940 {i_part_max[46] i_part_max[82] i_part_max[85] i_part_max[86]}
   945 {i_dec[9] i_part_max[54] i_part_max[87] i_rsp_placed[3] i_rsp_queued[3]}
   950 {i_part_max[28]}
   955 {i_part_max[5] i_part_max[22]}
   960 {i_part_max[12] i_part_max[34] i_part_max[66] i_part_max[76] i_part_max[84]}
   965 {i_part_max[70]}
   970 {i_part_max[58]}
   980 {i_dec[24] i_wbb_wr[291]}
   985 {i_part_max[16] i_part_max[53]}
   995 {i_part_max[11] i_wbb_wr_valid}
  1000 {i_rsp_queued[4]}
  1010 {i_part_max[88]}
  1015 {i_part_max[65] i_part_max[71] i_wbb_wr[292]}
  1020 {i_part_max[95]}
  1040 {i_part_max[47] i_part_max[83] i_wbb_wr[289]}
  1050 {i_part_max[23] i_part_max[29]}
  1060 {i_part_max[35] i_part_max[77]}
  1065 {i_part_max[89]}
  1070 {i_wbb_wr[290]}
  1075 {i_part_max[17] i_part_max[59]}
  1095 {i_wbb_wr[288]}
  1115 {i_dcmd_ready i_search_gen[1]}
  1180 {i_dec[25] i_dec[26] i_dec[27] i_dec[28] i_dec[29] i_dec[30] i_dec[31] i_dec[32] i_dec[33] i_dec[34] i_dec[35] i_dec[36]}
  1190 {i_search_gen[0]}
  1220 {i_mark_valid}
  1310 {i_wbb_wr[32] i_wbb_wr[33] i_wbb_wr[34] i_wbb_wr[35] i_wbb_wr[36] i_wbb_wr[37] i_wbb_wr[38] i_wbb_wr[39] i_wbb_wr[40] i_wbb_wr[41] i_wbb_wr[42] i_wbb_wr[43] i_wbb_wr[44] i_wbb_wr[64] i_wbb_wr[83] i_wbb_wr[84] i_wbb_wr[85] i_wbb_wr[87] i_wbb_wr[88] i_wbb_wr[89] i_wbb_wr[90] i_wbb_wr[91] i_wbb_wr[93] i_wbb_wr[94] i_wbb_wr[95] i_wbb_wr[96] i_wbb_wr[97] i_wbb_wr[98] i_wbb_wr[99] i_wbb_wr[100] i_wbb_wr[101] i_wbb_wr[102] i_wbb_wr[104] i_wbb_wr[105] i_wbb_wr[106] i_wbb_wr[110] i_wbb_wr[111] i_wbb_wr[112] i_wbb_wr[113] i_wbb_wr[114] i_wbb_wr[115] i_wbb_wr[116] i_wbb_wr[117] i_wbb_wr[119] i_wbb_wr[120] i_wbb_wr[121] i_wbb_wr[122] i_wbb_wr[123] i_wbb_wr[124] i_wbb_wr[125] i_wbb_wr[126] i_wbb_wr[127] i_wbb_wr[128] i_wbb_wr[130] i_wbb_wr[131] i_wbb_wr[132] i_wbb_wr[133] i_wbb_wr[134] i_wbb_wr[135] i_wbb_wr[136] i_wbb_wr[138] i_wbb_wr[139] i_wbb_wr[140] i_wbb_wr[141] i_wbb_wr[142] i_wbb_wr[154] i_wbb_wr[157] i_wbb_wr[164] i_wbb_wr[170] i_wbb_wr[171] i_wbb_wr[173] i_wbb_wr[174] i_wbb_wr[175] i_wbb_wr[176] i_wbb_wr[177] i_wbb_wr[178] i_wbb_wr[182] i_wbb_wr[183] i_wbb_wr[184] i_wbb_wr[185] i_wbb_wr[186] i_wbb_wr[190] i_wbb_wr[193] i_wbb_wr[194] i_wbb_wr[257] i_wbb_wr[259] i_wbb_wr[262] i_wbb_wr[266] i_wbb_wr[270]}
  1315 {i_mark_seq[0] i_mark_seq[1] i_mark_seq[2] i_mark_seq[3] i_mark_seq[4] i_mark_seq[5] i_mark_seq[6] i_mark_seq[7]}
  1320 {i_wbb_wr[0] i_wbb_wr[1] i_wbb_wr[2] i_wbb_wr[3] i_wbb_wr[4] i_wbb_wr[5] i_wbb_wr[6] i_wbb_wr[7] i_wbb_wr[8] i_wbb_wr[9] i_wbb_wr[10] i_wbb_wr[11] i_wbb_wr[12] i_wbb_wr[13] i_wbb_wr[14] i_wbb_wr[15] i_wbb_wr[16] i_wbb_wr[17] i_wbb_wr[18] i_wbb_wr[19] i_wbb_wr[20] i_wbb_wr[21] i_wbb_wr[22] i_wbb_wr[23] i_wbb_wr[24] i_wbb_wr[25] i_wbb_wr[26] i_wbb_wr[27] i_wbb_wr[28] i_wbb_wr[29] i_wbb_wr[30] i_wbb_wr[31] i_wbb_wr[45] i_wbb_wr[46] i_wbb_wr[47] i_wbb_wr[48] i_wbb_wr[49] i_wbb_wr[50] i_wbb_wr[51] i_wbb_wr[52] i_wbb_wr[53] i_wbb_wr[54] i_wbb_wr[55] i_wbb_wr[56] i_wbb_wr[57] i_wbb_wr[58] i_wbb_wr[59] i_wbb_wr[60] i_wbb_wr[61] i_wbb_wr[62] i_wbb_wr[63] i_wbb_wr[65] i_wbb_wr[66] i_wbb_wr[67] i_wbb_wr[68] i_wbb_wr[69] i_wbb_wr[70] i_wbb_wr[71] i_wbb_wr[72] i_wbb_wr[73] i_wbb_wr[74] i_wbb_wr[75] i_wbb_wr[76] i_wbb_wr[77] i_wbb_wr[78] i_wbb_wr[79] i_wbb_wr[80] i_wbb_wr[81] i_wbb_wr[82] i_wbb_wr[86] i_wbb_wr[92] i_wbb_wr[103] i_wbb_wr[107] i_wbb_wr[108] i_wbb_wr[109] i_wbb_wr[118] i_wbb_wr[129] i_wbb_wr[137] i_wbb_wr[143] i_wbb_wr[144] i_wbb_wr[145] i_wbb_wr[146] i_wbb_wr[147] i_wbb_wr[148] i_wbb_wr[149] i_wbb_wr[150] i_wbb_wr[151] i_wbb_wr[152] i_wbb_wr[153] i_wbb_wr[155] i_wbb_wr[156] i_wbb_wr[158] i_wbb_wr[159] i_wbb_wr[160] i_wbb_wr[161] i_wbb_wr[162] i_wbb_wr[163] i_wbb_wr[165] i_wbb_wr[166] i_wbb_wr[167] i_wbb_wr[168] i_wbb_wr[169] i_wbb_wr[172] i_wbb_wr[179] i_wbb_wr[180] i_wbb_wr[181] i_wbb_wr[187] i_wbb_wr[188] i_wbb_wr[189] i_wbb_wr[191] i_wbb_wr[192] i_wbb_wr[195] i_wbb_wr[196] i_wbb_wr[197] i_wbb_wr[198] i_wbb_wr[199] i_wbb_wr[200] i_wbb_wr[201] i_wbb_wr[202] i_wbb_wr[203] i_wbb_wr[204] i_wbb_wr[205] i_wbb_wr[206] i_wbb_wr[207] i_wbb_wr[208] i_wbb_wr[209] i_wbb_wr[210] i_wbb_wr[211] i_wbb_wr[212] i_wbb_wr[213] i_wbb_wr[214] i_wbb_wr[215] i_wbb_wr[216] i_wbb_wr[217] i_wbb_wr[218] i_wbb_wr[219] i_wbb_wr[220] i_wbb_wr[221] i_wbb_wr[222] i_wbb_wr[223] i_wbb_wr[224] i_wbb_wr[225] i_wbb_wr[226] i_wbb_wr[227] i_wbb_wr[228] i_wbb_wr[229] i_wbb_wr[230] i_wbb_wr[231] i_wbb_wr[232] i_wbb_wr[233] i_wbb_wr[234] i_wbb_wr[235] i_wbb_wr[236] i_wbb_wr[237] i_wbb_wr[238] i_wbb_wr[239] i_wbb_wr[240] i_wbb_wr[241] i_wbb_wr[242] i_wbb_wr[243] i_wbb_wr[244] i_wbb_wr[245] i_wbb_wr[246] i_wbb_wr[247] i_wbb_wr[248] i_wbb_wr[249] i_wbb_wr[250] i_wbb_wr[251] i_wbb_wr[252] i_wbb_wr[253] i_wbb_wr[254] i_wbb_wr[255] i_wbb_wr[256] i_wbb_wr[258] i_wbb_wr[260] i_wbb_wr[261] i_wbb_wr[263] i_wbb_wr[264] i_wbb_wr[265] i_wbb_wr[267] i_wbb_wr[268] i_wbb_wr[269] i_wbb_wr[271] i_wbb_wr[272] i_wbb_wr[273] i_wbb_wr[274] i_wbb_wr[275] i_wbb_wr[276] i_wbb_wr[277] i_wbb_wr[278] i_wbb_wr[279] i_wbb_wr[280] i_wbb_wr[281] i_wbb_wr[282] i_wbb_wr[283] i_wbb_wr[284] i_wbb_wr[285] i_wbb_wr[286] i_wbb_wr[287]}
  1380 {i_rbeat_ready}
  2175 {i_rel_ready}
}

set budget_outputs {
   320 {o_search[7]}
   325 {o_rel_valid o_search[0]}
   345 {o_dcmd_valid}
   375 {o_wbb_avail[4]}
   380 {o_wbb_avail[0] o_wbb_avail[2] o_wbb_avail[3]}
   390 {o_wbb_avail[1]}
   420 {o_rel_fptr[7] o_rel_fptr[9] o_rel_fptr[10]}
   435 {o_rel_fptr[6] o_rel_fptr[8]}
   440 {o_rel_fptr[5]}
   455 {o_rel_fptr[4]}
   475 {o_rel_fptr[1]}
   490 {o_ent_free_part[0]}
   495 {o_ent_free_part[1]}
   500 {o_ent_free_part[2]}
   505 {o_events[1]}
   510 {o_rel_fptr[0]}
   515 {o_ent_free_part[3]}
   540 {o_dcmd[33]}
   545 {o_dcmd[41]}
   560 {o_dcmd[32] o_dcmd[34] o_dcmd[36]}
   565 {o_dcmd[31]}
   575 {o_dcmd[38] o_dcmd[39]}
   580 {o_dcmd[35]}
   585 {o_dcmd[40]}
   595 {o_dcmd[37]}
   635 {o_dcmd[25]}
   640 {o_dcmd[26] o_dcmd[27]}
   705 {o_rbeat_valid}
   710 {o_ent_free_valid}
   735 {o_dcmd[28]}
   755 {o_dcmd[29]}
   795 {o_dcmd[30]}
   810 {o_replay_slot[0] o_replay_slot[1]}
   815 {o_replay_slot[5]}
   820 {o_replay_slot[2] o_replay_slot[3]}
   850 {o_dcmd[42] o_replay_slot[4]}
   935 {o_alloc_ok}
   940 {o_wr_err}
  1005 {o_rbeat[15] o_rbeat[16]}
  1070 {o_replay_valid}
  1125 {o_rel_fptr[3]}
  1140 {o_rbeat[26] o_rel_fptr[2]}
  1145 {o_rbeat[28] o_rbeat[29] o_rbeat[30] o_rbeat[31] o_rbeat[32] o_rbeat[33] o_rbeat[34] o_rbeat[35] o_rbeat[36] o_rbeat[37] o_rbeat[38] o_rbeat[39] o_rbeat[40] o_rbeat[41] o_rbeat[42] o_rbeat[43] o_rbeat[44] o_rbeat[45] o_rbeat[46] o_rbeat[47] o_rbeat[48] o_rbeat[49] o_rbeat[50] o_rbeat[51] o_rbeat[52] o_rbeat[53] o_rbeat[54] o_rbeat[55] o_rbeat[56] o_rbeat[57] o_rbeat[58] o_rbeat[59] o_rbeat[60] o_rbeat[61] o_rbeat[62] o_rbeat[63] o_rbeat[64] o_rbeat[65] o_rbeat[66] o_rbeat[67] o_rbeat[68] o_rbeat[69] o_rbeat[70] o_rbeat[71] o_rbeat[72] o_rbeat[73] o_rbeat[74] o_rbeat[75] o_rbeat[76] o_rbeat[77] o_rbeat[78] o_rbeat[79] o_rbeat[80] o_rbeat[81] o_rbeat[82] o_rbeat[83] o_rbeat[84] o_rbeat[85] o_rbeat[86] o_rbeat[87] o_rbeat[88] o_rbeat[89] o_rbeat[90] o_rbeat[91] o_rbeat[92] o_rbeat[93] o_rbeat[94] o_rbeat[95] o_rbeat[96] o_rbeat[97] o_rbeat[98] o_rbeat[99] o_rbeat[100] o_rbeat[101] o_rbeat[102] o_rbeat[103] o_rbeat[104] o_rbeat[105] o_rbeat[106] o_rbeat[107] o_rbeat[108] o_rbeat[109] o_rbeat[110] o_rbeat[111] o_rbeat[112] o_rbeat[113] o_rbeat[114] o_rbeat[115] o_rbeat[116] o_rbeat[117] o_rbeat[118] o_rbeat[119] o_rbeat[120] o_rbeat[121] o_rbeat[122] o_rbeat[123] o_rbeat[124] o_rbeat[125] o_rbeat[126] o_rbeat[127] o_rbeat[128] o_rbeat[129] o_rbeat[130] o_rbeat[131] o_rbeat[132] o_rbeat[133] o_rbeat[134] o_rbeat[135] o_rbeat[136] o_rbeat[137] o_rbeat[138] o_rbeat[139] o_rbeat[140] o_rbeat[141] o_rbeat[142] o_rbeat[143] o_rbeat[144] o_rbeat[145] o_rbeat[146] o_rbeat[147] o_rbeat[148] o_rbeat[149] o_rbeat[150] o_rbeat[151] o_rbeat[152] o_rbeat[153] o_rbeat[154] o_rbeat[155] o_rbeat[156] o_rbeat[157] o_rbeat[158] o_rbeat[159] o_rbeat[160] o_rbeat[161] o_rbeat[162] o_rbeat[163] o_rbeat[164] o_rbeat[165] o_rbeat[166] o_rbeat[167] o_rbeat[168] o_rbeat[169] o_rbeat[170] o_rbeat[171] o_rbeat[172] o_rbeat[173] o_rbeat[174] o_rbeat[175] o_rbeat[176] o_rbeat[177] o_rbeat[178] o_rbeat[179] o_rbeat[180] o_rbeat[181] o_rbeat[182] o_rbeat[183] o_rbeat[184] o_rbeat[185] o_rbeat[186] o_rbeat[187] o_rbeat[188] o_rbeat[189] o_rbeat[190] o_rbeat[191] o_rbeat[192] o_rbeat[193] o_rbeat[194] o_rbeat[195] o_rbeat[196] o_rbeat[197] o_rbeat[198] o_rbeat[199] o_rbeat[200] o_rbeat[201] o_rbeat[202] o_rbeat[203] o_rbeat[204] o_rbeat[205] o_rbeat[206] o_rbeat[207] o_rbeat[208] o_rbeat[209] o_rbeat[210] o_rbeat[211] o_rbeat[212] o_rbeat[213] o_rbeat[214] o_rbeat[215] o_rbeat[216] o_rbeat[217] o_rbeat[218] o_rbeat[219] o_rbeat[220] o_rbeat[221] o_rbeat[222] o_rbeat[223] o_rbeat[224] o_rbeat[225] o_rbeat[226] o_rbeat[227] o_rbeat[228] o_rbeat[229] o_rbeat[230] o_rbeat[231] o_rbeat[232] o_rbeat[233] o_rbeat[234] o_rbeat[235] o_rbeat[236] o_rbeat[237] o_rbeat[238] o_rbeat[239] o_rbeat[240] o_rbeat[241] o_rbeat[242] o_rbeat[243] o_rbeat[244] o_rbeat[245] o_rbeat[246] o_rbeat[247] o_rbeat[248] o_rbeat[249] o_rbeat[250] o_rbeat[251] o_rbeat[252] o_rbeat[253] o_rbeat[254] o_rbeat[255] o_rbeat[256] o_rbeat[257] o_rbeat[258] o_rbeat[259] o_rbeat[260] o_rbeat[261] o_rbeat[262] o_rbeat[263] o_rbeat[264] o_rbeat[265] o_rbeat[266] o_rbeat[267] o_rbeat[268] o_rbeat[269] o_rbeat[270] o_rbeat[271] o_rbeat[272] o_rbeat[273] o_rbeat[274] o_rbeat[275] o_rbeat[276] o_rbeat[277] o_rbeat[278] o_rbeat[279] o_rbeat[280] o_rbeat[281] o_rbeat[282] o_rbeat[283]}
  1175 {o_dcmd[1] o_dcmd[6] o_dcmd[7] o_dcmd[13] o_dcmd[15] o_dcmd[16] o_dcmd[17] o_dcmd[18] o_dcmd[20] o_dcmd[21]}
  1185 {o_dcmd[2] o_dcmd[5]}
  1195 {o_dcmd[3] o_dcmd[4] o_dcmd[8] o_dcmd[9] o_dcmd[10] o_dcmd[11] o_dcmd[12] o_dcmd[19] o_dcmd[22] o_dcmd[23]}
  1200 {o_dcmd[24]}
  1220 {o_lock_fptr[349]}
  1225 {o_lock_fptr[163] o_rbeat[285] o_rbeat[286] o_rbeat[287] o_rbeat[288] o_rbeat[289] o_search[2] o_search[3] o_search[4] o_search[5] o_search[6]}
  1230 {o_lock_fptr[152] o_lock_fptr[348]}
  1235 {o_lock_fptr[86]}
  1240 {o_lock_fptr[174] o_lock_fptr[381] o_rd_err}
  1245 {o_lock_fptr[85] o_lock_fptr[228] o_lock_fptr[229] o_lock_fptr[372] o_lock_fptr[382] o_lock_fptr[438] o_search[1]}
  1250 {o_lock_fptr[84] o_lock_fptr[227] o_lock_fptr[240] o_lock_fptr[249] o_lock_fptr[250] o_lock_fptr[350] o_lock_fptr[383] o_lock_fptr[393]}
  1255 {o_lock_fptr[64] o_lock_fptr[206] o_lock_fptr[261] o_lock_fptr[360] o_lock_fptr[370] o_lock_fptr[371]}
  1260 {o_lock_fptr[30] o_lock_fptr[74] o_lock_fptr[106] o_lock_fptr[107] o_lock_fptr[108] o_lock_fptr[205] o_lock_fptr[306] o_lock_fptr[316] o_lock_fptr[342] o_lock_fptr[344] o_lock_fptr[346]}
  1265 {o_lock_fptr[31] o_lock_fptr[207] o_lock_fptr[262] o_lock_fptr[304] o_lock_fptr[305] o_lock_fptr[315] o_lock_fptr[317] o_lock_fptr[326] o_lock_fptr[327] o_lock_fptr[359] o_lock_fptr[361] o_lock_fptr[375] o_lock_fptr[394] o_lock_fptr[403] o_lock_fptr[425] o_lock_fptr[426]}
  1270 {o_lock_fptr[29] o_lock_fptr[40] o_lock_fptr[73] o_lock_fptr[75] o_lock_fptr[118] o_lock_fptr[151] o_lock_fptr[161] o_lock_fptr[162] o_lock_fptr[184] o_lock_fptr[218] o_lock_fptr[260] o_lock_fptr[328] o_lock_fptr[369] o_lock_fptr[378] o_lock_fptr[379] o_lock_fptr[392]}
  1275 {o_fill_valid[13] o_lock_fptr[8] o_lock_fptr[41] o_lock_fptr[119] o_lock_fptr[139] o_lock_fptr[140] o_lock_fptr[141] o_lock_fptr[150] o_lock_fptr[221] o_lock_fptr[224] o_lock_fptr[225] o_lock_fptr[251] o_lock_fptr[293] o_lock_fptr[313] o_lock_fptr[357] o_lock_fptr[365] o_lock_fptr[437]}
  1280 {o_fill_valid[5] o_fill_valid[38] o_lock_fptr[96] o_lock_fptr[117] o_lock_fptr[173] o_lock_fptr[183] o_lock_fptr[185] o_lock_fptr[203] o_lock_fptr[294] o_lock_fptr[295] o_lock_fptr[298] o_lock_fptr[300] o_lock_fptr[302] o_lock_fptr[427]}
  1285 {o_fill_valid[30] o_lock_fptr[9] o_lock_fptr[63] o_lock_fptr[95] o_lock_fptr[190] o_lock_fptr[193] o_lock_fptr[299] o_lock_fptr[303] o_lock_fptr[314] o_lock_fptr[338] o_lock_fptr[347] o_lock_fptr[355] o_lock_fptr[364] o_lock_fptr[391] o_lock_fptr[434] o_lock_fptr[436]}
  1290 {o_fill_valid[28] o_fill_valid[29] o_fill_valid[31] o_lock_fptr[7] o_lock_fptr[42] o_lock_fptr[97] o_lock_fptr[129] o_lock_fptr[130] o_lock_fptr[172] o_lock_fptr[189] o_lock_fptr[199] o_lock_fptr[201] o_lock_fptr[204] o_lock_fptr[247] o_lock_fptr[312] o_lock_fptr[324] o_lock_fptr[337] o_lock_fptr[343] o_lock_fptr[345] o_lock_fptr[353] o_lock_fptr[366] o_lock_fptr[368] o_lock_fptr[404] o_lock_fptr[405] o_lock_fptr[415]}
  1295 {o_fill_valid[25] o_lock_fptr[62] o_lock_fptr[128] o_lock_fptr[135] o_lock_fptr[137] o_lock_fptr[194] o_lock_fptr[223] o_lock_fptr[243] o_lock_fptr[245] o_lock_fptr[272] o_lock_fptr[287] o_lock_fptr[289] o_lock_fptr[331] o_lock_fptr[333] o_lock_fptr[335] o_lock_fptr[336] o_lock_fptr[339] o_lock_fptr[388] o_replay_err}
  1300 {o_fill_valid[6] o_fill_valid[32] o_fill_valid[33] o_lock_fptr[14] o_lock_fptr[18] o_lock_fptr[53] o_lock_fptr[126] o_lock_fptr[133] o_lock_fptr[254] o_lock_fptr[256] o_lock_fptr[257] o_lock_fptr[258] o_lock_fptr[273] o_lock_fptr[309] o_lock_fptr[320] o_lock_fptr[322] o_lock_fptr[358] o_lock_fptr[377] o_lock_fptr[414] o_lock_fptr[416] o_lock_fptr[419] o_lock_fptr[421] o_lock_fptr[423]}
  1305 {o_lock_fptr[5] o_lock_fptr[17] o_lock_fptr[19] o_lock_fptr[20] o_lock_fptr[35] o_lock_fptr[36] o_lock_fptr[39] o_lock_fptr[44] o_lock_fptr[60] o_lock_fptr[61] o_lock_fptr[102] o_lock_fptr[104] o_lock_fptr[105] o_lock_fptr[122] o_lock_fptr[124] o_lock_fptr[196] o_lock_fptr[200] o_lock_fptr[291] o_lock_fptr[323] o_lock_fptr[332] o_lock_fptr[341] o_lock_fptr[363] o_lock_fptr[376] o_lock_fptr[380] o_lock_fptr[420] o_lock_fptr[424]}
  1310 {o_fill_valid[7] o_fill_valid[27] o_lock_fptr[48] o_lock_fptr[57] o_lock_fptr[59] o_lock_fptr[89] o_lock_fptr[92] o_lock_fptr[100] o_lock_fptr[127] o_lock_fptr[170] o_lock_fptr[195] o_lock_fptr[208] o_lock_fptr[226] o_lock_fptr[271] o_lock_fptr[284] o_lock_fptr[356] o_lock_fptr[390] o_lock_fptr[433] o_lock_valid[4]}
  1315 {o_fill_valid[14] o_fill_valid[15] o_lock_fptr[52] o_lock_fptr[56] o_lock_fptr[166] o_lock_fptr[169] o_lock_fptr[222] o_lock_fptr[283] o_lock_fptr[301] o_lock_fptr[374] o_lock_fptr[430] o_lock_valid[1]}
  1320 {o_fill_valid[0] o_fill_valid[8] o_lock_fptr[1] o_lock_fptr[2] o_lock_fptr[4] o_lock_fptr[24] o_lock_fptr[25] o_lock_fptr[47] o_lock_fptr[50] o_lock_fptr[51] o_lock_fptr[58] o_lock_fptr[93] o_lock_fptr[144] o_lock_fptr[146] o_lock_fptr[148] o_lock_fptr[155] o_lock_fptr[156] o_lock_fptr[157] o_lock_fptr[159] o_lock_fptr[192] o_lock_fptr[282] o_lock_fptr[367] o_lock_fptr[373] o_lock_fptr[432] o_rbeat[27] o_replay_ent[0] o_replay_ent[1] o_replay_ent[2] o_replay_ent[3] o_replay_ent[4] o_replay_ent[5]}
  1325 {o_fill_valid[16] o_fill_valid[26] o_fill_valid[37] o_lock_fptr[6] o_lock_fptr[149] o_lock_fptr[188] o_lock_fptr[191] o_lock_fptr[202] o_lock_fptr[220] o_lock_fptr[248] o_lock_fptr[259] o_lock_fptr[269] o_lock_fptr[288] o_lock_fptr[297] o_lock_fptr[321] o_lock_fptr[325] o_lock_fptr[354] o_lock_fptr[386] o_lock_fptr[408] o_replay_gen[0] o_replay_gen[1] o_replay_wbb}
  1330 {o_lock_fptr[16] o_lock_fptr[112] o_lock_fptr[113] o_lock_fptr[115] o_lock_fptr[138] o_lock_fptr[181] o_lock_fptr[239] o_lock_fptr[244] o_lock_fptr[246] o_lock_fptr[292] o_lock_fptr[308] o_lock_fptr[310] o_lock_fptr[311] o_lock_fptr[334] o_lock_fptr[385] o_lock_fptr[387] o_lock_fptr[412]}
  1335 {o_fill_valid[35] o_lock_fptr[0] o_lock_fptr[3] o_lock_fptr[78] o_lock_fptr[80] o_lock_fptr[82] o_lock_fptr[134] o_lock_fptr[136] o_lock_fptr[171] o_lock_fptr[177] o_lock_fptr[179] o_lock_fptr[187] o_lock_fptr[198] o_lock_fptr[238] o_lock_fptr[255] o_lock_fptr[352] o_lock_fptr[389] o_lock_fptr[397] o_lock_fptr[399] o_lock_fptr[401] o_lock_fptr[411] o_lock_fptr[422] o_wr_err_addr[0] o_wr_err_addr[1] o_wr_err_addr[2] o_wr_err_addr[3] o_wr_err_addr[4] o_wr_err_addr[5] o_wr_err_addr[6] o_wr_err_addr[7] o_wr_err_addr[8] o_wr_err_addr[9] o_wr_err_addr[10] o_wr_err_addr[11] o_wr_err_addr[12] o_wr_err_addr[13] o_wr_err_addr[14] o_wr_err_addr[15] o_wr_err_addr[16] o_wr_err_addr[17] o_wr_err_addr[18] o_wr_err_addr[19] o_wr_err_addr[20] o_wr_err_addr[21] o_wr_err_addr[22] o_wr_err_addr[23] o_wr_err_addr[24] o_wr_err_addr[25] o_wr_err_addr[26] o_wr_err_addr[27] o_wr_err_addr[28] o_wr_err_addr[29] o_wr_err_addr[30] o_wr_err_addr[31] o_wr_err_addr[32] o_wr_err_addr[33] o_wr_err_addr[34] o_wr_err_addr[35] o_wr_err_addr[36] o_wr_err_addr[37] o_wr_err_addr[38] o_wr_err_addr[39] o_wr_err_addr[40] o_wr_err_addr[41]}
  1340 {o_fill_valid[11] o_lock_fptr[13] o_lock_fptr[15] o_lock_fptr[34] o_lock_fptr[38] o_lock_fptr[99] o_lock_fptr[111] o_lock_fptr[121] o_lock_fptr[123] o_lock_fptr[125] o_lock_fptr[167] o_lock_fptr[217] o_lock_fptr[265] o_lock_fptr[268] o_lock_fptr[276] o_lock_fptr[279] o_lock_fptr[290] o_lock_fptr[330] o_lock_fptr[435] o_lock_valid[28] o_lock_valid[35]}
  1345 {o_fill_valid[4] o_fill_valid[20] o_fill_valid[24] o_lock_fptr[11] o_lock_fptr[12] o_lock_fptr[23] o_lock_fptr[27] o_lock_fptr[37] o_lock_fptr[91] o_lock_fptr[94] o_lock_fptr[101] o_lock_fptr[103] o_lock_fptr[242] o_lock_fptr[253] o_lock_fptr[280] o_lock_fptr[307] o_lock_fptr[319] o_lock_fptr[351] o_lock_fptr[362] o_lock_fptr[384] o_lock_fptr[409] o_lock_fptr[413] o_lock_valid[33]}
  1350 {o_fill_valid[39] o_lock_fptr[26] o_lock_fptr[90] o_lock_fptr[132] o_lock_fptr[216] o_lock_fptr[286] o_lock_fptr[318] o_lock_fptr[329] o_lock_fptr[398] o_lock_fptr[400] o_lock_fptr[418] o_lock_fptr[431] o_lock_valid[9]}
  1355 {o_fill_valid[36] o_lock_fptr[22] o_lock_fptr[33] o_lock_fptr[49] o_lock_fptr[79] o_lock_fptr[83] o_lock_fptr[145] o_lock_fptr[147] o_lock_fptr[154] o_lock_fptr[158] o_lock_fptr[160] o_lock_fptr[168] o_lock_fptr[230] o_lock_fptr[236] o_lock_fptr[396] o_lock_valid[10]}
  1360 {o_fill_valid[1] o_fill_valid[9] o_fill_valid[10] o_fill_valid[18] o_lock_fptr[28] o_lock_fptr[46] o_lock_fptr[55] o_lock_fptr[65] o_lock_fptr[67] o_lock_fptr[70] o_lock_fptr[71] o_lock_fptr[77] o_lock_fptr[81] o_lock_fptr[87] o_lock_fptr[88] o_lock_fptr[142] o_lock_fptr[143] o_lock_fptr[165] o_lock_fptr[232] o_lock_fptr[235] o_lock_fptr[252] o_lock_fptr[410] o_lock_fptr[428] o_lock_fptr[429] o_lock_valid[2]}
  1365 {o_fill_valid[22] o_fill_valid[34] o_lock_fptr[43] o_lock_fptr[45] o_lock_fptr[72] o_lock_fptr[110] o_lock_fptr[114] o_lock_fptr[116] o_lock_fptr[182] o_lock_fptr[263] o_lock_fptr[270] o_lock_fptr[278] o_lock_fptr[296] o_lock_fptr[407] o_lock_valid[13] o_lock_valid[14] o_lock_valid[32]}
  1370 {o_fill_valid[2] o_fill_valid[12] o_fill_valid[19] o_lock_fptr[109] o_lock_fptr[197] o_lock_fptr[211] o_lock_fptr[212] o_lock_fptr[215] o_lock_fptr[402]}
  1375 {o_lock_fptr[131] o_lock_fptr[178] o_lock_fptr[180] o_lock_fptr[266] o_lock_fptr[267]}
  1380 {o_fill_valid[3] o_fill_valid[21] o_lock_fptr[32] o_lock_fptr[66] o_lock_fptr[68] o_lock_fptr[69] o_lock_fptr[153] o_lock_fptr[164] o_lock_fptr[175] o_lock_fptr[219] o_lock_fptr[395] o_lock_fptr[439] o_lock_valid[0] o_lock_valid[11] o_lock_valid[12] o_lock_valid[31]}
  1385 {o_fill_valid[17] o_fill_valid[23] o_lock_fptr[21] o_lock_fptr[76] o_lock_fptr[176] o_lock_fptr[210] o_lock_fptr[214] o_lock_fptr[277] o_lock_fptr[281] o_lock_fptr[340] o_lock_valid[23] o_lock_valid[30] o_lock_valid[34]}
  1390 {o_lock_fptr[10] o_lock_fptr[120] o_lock_fptr[186] o_lock_fptr[264] o_lock_fptr[275] o_lock_valid[3] o_lock_valid[17] o_lock_valid[22] o_lock_valid[27] o_lock_valid[29]}
  1395 {o_lock_fptr[233] o_lock_fptr[234] o_lock_fptr[237] o_lock_fptr[406] o_lock_fptr[417] o_lock_valid[26] o_lock_valid[37] o_lock_valid[38] o_rbeat[284]}
  1400 {o_lock_valid[15] o_lock_valid[18]}
  1405 {o_lock_fptr[54] o_lock_fptr[231] o_lock_valid[24] o_lock_valid[25] o_lock_valid[36]}
  1410 {o_lock_fptr[98] o_lock_fptr[213] o_lock_valid[5] o_lock_valid[8] o_lock_valid[39]}
  1415 {o_lock_valid[21]}
  1420 {o_lock_fptr[209] o_lock_valid[20]}
  1425 {o_lock_fptr[241] o_lock_fptr[274] o_lock_fptr[285] o_lock_valid[6]}
  1430 {o_lock_valid[7] o_lock_valid[16]}
  1440 {o_lock_valid[19]}
  1545 {o_wbb_empty}
  1555 {o_rbeat[14]}
  1585 {o_wbb_alloc_idx[3]}
  1620 {o_wbb_alloc_idx[2]}
  1625 {o_rbeat[25]}
  1665 {o_wbb_alloc_idx[1]}
  1670 {o_wbb_alloc_idx[0]}
  1690 {o_rbeat[24]}
  1715 {o_rbeat[22]}
  1725 {o_rbeat[17] o_rbeat[18] o_rbeat[19] o_rbeat[20] o_rbeat[21] o_rbeat[23]}
  1880 {o_rbeat[9] o_rbeat[10] o_rbeat[11] o_rbeat[12] o_rbeat[13]}
  1915 {o_rbeat[0] o_rbeat[5]}
  1930 {o_rbeat[1] o_rbeat[2] o_rbeat[3] o_rbeat[4] o_rbeat[8]}
  1940 {o_rbeat[6] o_rbeat[7]}
  2045 {o_alloc_ent[0]}
  2055 {o_alloc_ent[1]}
  2060 {o_alloc_ent[2]}
  2065 {o_alloc_ent[4]}
  2070 {o_alloc_ent[3] o_alloc_ent[5]}
}

