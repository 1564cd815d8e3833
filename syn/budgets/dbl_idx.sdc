# ==============================================================================
# dbl_idx.sdc
# Port budgets of dbl_idx, generated
# ==============================================================================

# Written by syn/port_budgets.tcl (make budgets), do not edit. Each value
# is the time in ps after the clock edge at which the signal crosses the
# port, and syn/dbl_top.sdc turns it into port delays. make pnr checks
# that the RTL below is the one it lays out.

# RTL fef1121

set budget_inputs {
   300 {i_req[28]}
   305 {i_reloc_idx_dom[3] i_req[26] i_req[27]}
   315 {i_reloc_idx_dom[2] i_reloc_idx_dom[6]}
   320 {i_reloc_idx_dom[1] i_req[31] i_req[32]}
   325 {i_reloc_idx_dom[7]}
   335 {i_req[25]}
   340 {i_reloc_idx_dom[4] i_req[29] i_req[30]}
   350 {i_reloc_idx_dom[0]}
   355 {i_reloc_idx_dom[5]}
   375 {i_req[37]}
   380 {i_reloc_idx_addr[4] i_reloc_idx_addr[5] i_req[38] i_req[44] i_req[68]}
   385 {i_reloc_idx_addr[8] i_reloc_idx_addr[11] i_reloc_idx_addr[26] i_reloc_idx_addr[35] i_reloc_idx_valid i_req[35] i_req[59]}
   390 {i_reloc_idx_addr[2] i_reloc_idx_addr[7] i_reloc_idx_addr[10] i_reloc_idx_addr[24] i_req[33] i_req[40] i_req[41] i_req[43] i_req[57] i_req[73]}
   395 {i_reloc_idx_addr[0] i_reloc_idx_addr[17] i_reloc_idx_addr[23] i_reloc_idx_addr[31] i_req[50] i_req[56] i_req[64] i_req[67] i_req[74]}
   400 {i_reloc_idx_addr[15] i_reloc_idx_addr[22] i_reloc_idx_addr[40] i_req[34] i_req[39] i_req[48] i_req[51] i_req[54] i_req[55] i_req[58] i_req[62]}
   405 {i_reloc_idx_addr[1] i_reloc_idx_addr[6] i_reloc_idx_addr[18] i_reloc_idx_addr[21] i_reloc_idx_addr[25] i_reloc_idx_addr[29] i_reloc_idx_addr[32] i_reloc_idx_addr[34] i_req[36] i_req[42] i_req[49] i_req[52] i_req[60] i_req[65] i_req[72]}
   410 {i_reloc_idx_addr[3] i_reloc_idx_addr[16] i_reloc_idx_addr[19] i_reloc_idx_addr[27] i_reloc_idx_addr[38] i_reloc_idx_addr[39] i_req[47] i_req[61] i_req[63] i_req[66] i_req[70] i_req[71]}
   415 {i_reloc_idx_addr[14] i_reloc_idx_addr[30] i_reloc_idx_addr[37] i_reloc_idx_addr[41] i_req[46]}
   420 {i_reloc_idx_addr[9] i_reloc_idx_addr[20] i_reloc_idx_addr[33] i_req[53] i_req[69]}
   425 {i_reloc_idx_addr[28] i_reloc_idx_addr[36]}
   430 {i_reloc_idx_addr[13] i_req[45]}
   435 {i_reloc_idx_addr[12]}
   510 {i_conflict_count[1] i_conflict_count[2] i_conflict_threshold[1] i_conflict_threshold[2]}
   525 {i_conflict_count[3] i_conflict_threshold[3]}
   535 {i_conflict_threshold[4]}
   545 {i_conflict_count[4] i_conflict_threshold[0]}
   550 {i_conflict_count[0]}
   555 {i_conflict_threshold[5]}
   565 {i_conflict_count[5] i_conflict_count[6]}
   570 {i_conflict_threshold[6]}
   580 {i_conflict_count[7]}
   585 {i_conflict_threshold[8]}
   590 {i_conflict_threshold[7]}
   600 {i_conflict_count[8]}
   605 {i_conflict_count[9]}
   610 {i_conflict_threshold[10]}
   615 {i_conflict_threshold[9]}
   625 {i_conflict_count[10]}
   630 {i_conflict_threshold[11]}
   635 {i_conflict_count[11] i_conflict_threshold[12]}
   650 {i_conflict_count[12]}
   670 {i_conflict_threshold[13]}
   680 {i_conflict_count[13]}
   690 {i_conflict_threshold[14]}
   715 {i_conflict_count[14]}
   720 {i_conflict_threshold[16]}
   725 {i_conflict_threshold[15]}
   730 {i_conflict_count[15]}
   750 {i_conflict_threshold[17]}
   755 {i_conflict_count[16]}
   760 {i_conflict_count[17]}
   765 {i_conflict_threshold[18]}
   790 {i_conflict_count[18]}
   795 {i_valid}
   800 {i_conflict_threshold[19]}
   810 {i_conflict_threshold[20]}
   830 {i_conflict_count[20]}
   835 {i_conflict_count[19]}
   845 {i_conflict_threshold[21]}
   855 {i_conflict_threshold[22]}
   860 {i_key_commit}
   865 {i_key_wr}
   870 {i_conflict_count[21]}
   875 {i_conflict_count[22]}
   890 {i_conflict_threshold[23] i_key_word[1] i_key_word[2]}
   895 {i_conflict_threshold[24]}
   910 {i_conflict_count[23]}
   920 {i_ingress_idle}
   935 {i_conflict_count[24] i_key_word[0]}
   945 {i_conflict_threshold[25]}
   955 {i_refresh_cmd}
   970 {i_conflict_count[25]}
   990 {i_conflict_threshold[26]}
  1035 {i_conflict_count[26]}
  1045 {i_conflict_threshold[27]}
  1055 {i_conflict_threshold[28]}
  1070 {i_conflict_count[27]}
  1095 {i_reloc_idx_skew}
  1100 {i_conflict_count[28]}
  1110 {i_conflict_threshold[29]}
  1115 {i_conflict_threshold[31]}
  1120 {i_conflict_threshold[30]}
  1135 {i_conflict_count[29]}
  1140 {i_conflict_count[30]}
  1225 {i_conflict_count[31]}
  1245 {i_clear_done}
  1300 {i_walk_busy i_wbb_empty}
  1320 {i_key_data[0] i_key_data[1] i_key_data[2] i_key_data[3] i_key_data[4] i_key_data[5] i_key_data[6] i_key_data[7] i_key_data[8] i_key_data[9] i_key_data[10] i_key_data[11] i_key_data[12] i_key_data[13] i_key_data[14] i_key_data[15] i_key_data[16] i_key_data[17] i_key_data[18] i_key_data[19] i_key_data[20] i_key_data[21] i_key_data[22] i_key_data[23] i_key_data[24] i_key_data[25] i_key_data[26] i_key_data[27] i_key_data[28] i_key_data[29] i_key_data[30] i_key_data[31] i_req[11]}
  1330 {i_req[13] i_req[15] i_req[16] i_req[17] i_req[18] i_req[19] i_req[20] i_req[21] i_req[22] i_req[24] i_req[75] i_req[76] i_req[77] i_req[78] i_req[79] i_req[80] i_req[81] i_req[82]}
  1340 {i_req[0] i_req[1] i_req[2] i_req[3] i_req[4] i_req[5] i_req[6] i_req[7] i_req[8] i_req[9] i_req[10] i_req[12] i_req[14] i_req[23]}
  2015 {i_ready}
}

set budget_outputs {
   380 {o_adm_stop}
   425 {o_gen_key[58]}
   430 {o_gen_key[44] o_gen_key[62]}
   435 {o_gen_key[60]}
   440 {o_gen_key[15] o_gen_key[26] o_gen_key[47] o_gen_key[54]}
   445 {o_gen_key[0] o_gen_key[5] o_gen_key[10] o_gen_key[22] o_gen_key[25] o_gen_key[40]}
   450 {o_gen_key[36] o_gen_key[48]}
   455 {o_gen_key[13] o_gen_key[16] o_gen_key[49] o_gen_key[55]}
   460 {o_gen_key[11] o_gen_key[33] o_gen_key[38] o_gen_key[45]}
   465 {o_gen_key[1] o_gen_key[27] o_gen_key[29] o_gen_key[37] o_gen_key[59]}
   470 {o_gen_key[3] o_gen_key[4] o_gen_key[23] o_gen_key[24] o_gen_key[32] o_gen_key[46] o_gen_key[51] o_gen_key[57]}
   475 {o_gen_key[2] o_gen_key[7] o_gen_key[50] o_gen_key[53]}
   480 {o_events[2] o_gen_key[8] o_gen_key[9] o_gen_key[28] o_gen_key[31] o_gen_key[39] o_gen_key[61] o_gen_key[63]}
   485 {o_gen_key[14] o_gen_key[17] o_gen_key[19] o_gen_key[35] o_gen_key[41] o_gen_key[52] o_gen_key[56]}
   490 {o_gen_key[21] o_gen_key[30] o_gen_key[34] o_gen_key[43]}
   495 {o_gen_key[6] o_gen_key[12] o_gen_key[18] o_gen_key[20] o_gen_key[42]}
   800 {o_valid}
   960 {o_gen_reseed}
   990 {o_reloc_set_valid}
  1115 {o_keys_valid}
  1120 {o_shadow_committed}
  1200 {o_conflict_clear}
  1255 {o_ready}
  1295 {o_refresh_busy}
  1450 {o_set[1] o_set[3] o_set[4] o_set[5] o_set[6]}
  1455 {o_key_request}
  1470 {o_set[2]}
  1485 {o_set[0]}
  1500 {o_reloc_set[0] o_reloc_set[1] o_reloc_set[2] o_reloc_set[3] o_reloc_set[4] o_reloc_set[5] o_reloc_set[6] o_set[13]}
  1505 {o_set[11]}
  1520 {o_set[8] o_set[12]}
  1530 {o_set[10]}
  1535 {o_set[7]}
  1540 {o_set[9]}
  1675 {o_walk_all}
  1750 {o_req[13] o_req[15] o_req[16]}
  1760 {o_req[14]}
  1770 {o_req[2]}
  1795 {o_req[35]}
  1800 {o_req[42] o_req[45] o_req[48] o_req[54] o_req[55] o_req[67] o_req[70] o_req[71] o_req[72] o_req[73] o_req[74]}
  1810 {o_req[12] o_req[75] o_req[78] o_spread[12]}
  1815 {o_req[29] o_req[34] o_req[51] o_req[53] o_req[64]}
  1820 {o_req[25] o_req[26] o_req[31] o_req[32] o_req[37] o_req[43] o_req[46] o_req[47] o_req[50] o_req[52] o_req[56] o_req[57] o_req[58] o_req[62] o_req[63] o_req[65] o_req[66] o_req[68] o_spread[7]}
  1825 {o_req[4] o_req[7] o_req[9] o_req[20] o_req[21] o_req[24] o_req[27] o_req[28] o_req[39] o_req[40] o_req[49] o_req[59] o_req[60] o_req[69] o_req[77] o_req[80] o_req[82] o_spread[9] o_spread[10] o_spread[13] o_spread[14] o_spread[15]}
  1830 {o_req[1] o_req[3] o_req[5] o_req[8] o_req[11] o_req[17] o_req[19] o_req[30] o_req[33] o_req[36] o_req[38] o_req[41] o_req[44] o_req[61] o_req[76] o_req[79] o_spread[0] o_spread[1] o_spread[3] o_spread[6]}
  1835 {o_req[0] o_req[6] o_req[10] o_req[22] o_req[23] o_spread[2] o_spread[8] o_spread[11]}
  1840 {o_req[18] o_req[81] o_spread[4] o_spread[5]}
}

