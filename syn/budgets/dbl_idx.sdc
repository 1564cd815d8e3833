# ==============================================================================
# dbl_idx.sdc
# Port budgets of dbl_idx, generated
# ==============================================================================

# Written by syn/port_budgets.tcl (make budgets), do not edit. Each value
# is the time in ps after the clock edge at which the signal crosses the
# port, and syn/dbl_top.sdc turns it into port delays. make pnr checks
# that the RTL below is the one it lays out.

# RTL d3918b8

set budget_inputs {
   345 {i_req[25] i_req[26]}
   355 {i_reloc_idx_dom[0]}
   360 {i_reloc_idx_dom[1]}
   365 {i_req[27]}
   370 {i_reloc_idx_dom[2]}
   375 {i_reloc_idx_dom[7] i_req[28] i_req[30]}
   380 {i_reloc_idx_dom[3] i_reloc_idx_dom[5] i_req[32]}
   390 {i_reloc_idx_dom[4] i_req[29]}
   405 {i_req[31]}
   410 {i_reloc_idx_dom[6]}
   420 {i_req[56]}
   425 {i_reloc_idx_addr[23] i_reloc_idx_addr[24] i_reloc_idx_valid i_req[35]}
   430 {i_reloc_idx_addr[2] i_reloc_idx_addr[10] i_reloc_idx_addr[22] i_reloc_idx_addr[31] i_req[50] i_req[57] i_req[59] i_req[64]}
   435 {i_reloc_idx_addr[0] i_reloc_idx_addr[8] i_reloc_idx_addr[17] i_reloc_idx_addr[21] i_reloc_idx_addr[26] i_reloc_idx_addr[37] i_req[33] i_req[41] i_req[43] i_req[54]}
   440 {i_reloc_idx_addr[4] i_reloc_idx_addr[11] i_req[34] i_req[37] i_req[42] i_req[49] i_req[55] i_req[65]}
   445 {i_reloc_idx_addr[1] i_reloc_idx_addr[5] i_reloc_idx_addr[6] i_reloc_idx_addr[7] i_reloc_idx_addr[16] i_reloc_idx_addr[25] i_reloc_idx_addr[32] i_reloc_idx_addr[38] i_req[39] i_req[40] i_req[44] i_req[58] i_req[63] i_req[70] i_req[71]}
   450 {i_reloc_idx_addr[30] i_req[36] i_req[38] i_req[74]}
   455 {i_reloc_idx_addr[3] i_reloc_idx_addr[9] i_req[47] i_req[73]}
   460 {i_reloc_idx_addr[14] i_reloc_idx_addr[15] i_reloc_idx_addr[18] i_reloc_idx_addr[39] i_req[48] i_req[51] i_req[61] i_req[62] i_req[67] i_req[69] i_req[72]}
   465 {i_reloc_idx_addr[27] i_reloc_idx_addr[29] i_reloc_idx_addr[35] i_reloc_idx_addr[36] i_reloc_idx_addr[41] i_req[46] i_req[52] i_req[60] i_req[68]}
   470 {i_reloc_idx_addr[19]}
   475 {i_reloc_idx_addr[28] i_reloc_idx_addr[34] i_reloc_idx_addr[40]}
   480 {i_reloc_idx_addr[13] i_reloc_idx_addr[20]}
   485 {i_req[45] i_req[53] i_req[66]}
   490 {i_reloc_idx_addr[12]}
   505 {i_reloc_idx_addr[33]}
   545 {i_conflict_count[1]}
   550 {i_conflict_count[2]}
   555 {i_conflict_threshold[1] i_conflict_threshold[2]}
   570 {i_conflict_count[3]}
   580 {i_conflict_count[4] i_conflict_threshold[3]}
   585 {i_conflict_count[0] i_conflict_threshold[4]}
   595 {i_conflict_threshold[0]}
   600 {i_conflict_threshold[5]}
   605 {i_conflict_count[5] i_conflict_count[6]}
   615 {i_conflict_count[7]}
   620 {i_conflict_threshold[6]}
   635 {i_conflict_threshold[7] i_conflict_threshold[8]}
   640 {i_conflict_count[8] i_conflict_count[9]}
   655 {i_conflict_threshold[10]}
   660 {i_conflict_threshold[9]}
   665 {i_conflict_count[10]}
   670 {i_conflict_count[11] i_conflict_threshold[11]}
   680 {i_conflict_threshold[12]}
   685 {i_conflict_count[12]}
   710 {i_conflict_count[13] i_conflict_threshold[14]}
   720 {i_conflict_count[14] i_conflict_threshold[13]}
   755 {i_conflict_threshold[15]}
   760 {i_conflict_count[15] i_conflict_count[17]}
   765 {i_conflict_count[18] i_conflict_threshold[17] i_conflict_threshold[18]}
   780 {i_conflict_threshold[16]}
   810 {i_conflict_count[16]}
   850 {i_conflict_count[20] i_conflict_threshold[19] i_conflict_threshold[20]}
   860 {i_conflict_count[19]}
   870 {i_valid}
   895 {i_conflict_threshold[21]}
   905 {i_conflict_threshold[22]}
   915 {i_conflict_count[22] i_key_word[1]}
   920 {i_conflict_count[21] i_key_word[2]}
   930 {i_key_commit i_key_wr}
   940 {i_conflict_count[23] i_conflict_threshold[23]}
   950 {i_conflict_threshold[24]}
   970 {i_conflict_count[24]}
   980 {i_key_word[0]}
   985 {i_conflict_count[25]}
   990 {i_conflict_threshold[25]}
   995 {i_conflict_threshold[26]}
  1005 {i_conflict_count[26]}
  1045 {i_conflict_threshold[27]}
  1050 {i_reloc_idx_skew}
  1060 {i_conflict_threshold[28]}
  1075 {i_conflict_count[27] i_ingress_idle}
  1090 {i_conflict_count[28]}
  1110 {i_conflict_threshold[29]}
  1115 {i_conflict_count[29]}
  1125 {i_refresh_cmd}
  1140 {i_conflict_threshold[30] i_conflict_threshold[31]}
  1175 {i_walk_busy}
  1210 {i_conflict_count[30]}
  1220 {i_conflict_count[31]}
  1310 {i_key_data[30]}
  1315 {i_key_data[0] i_key_data[1] i_key_data[2] i_key_data[3] i_key_data[4] i_key_data[5] i_key_data[6] i_key_data[7] i_key_data[8] i_key_data[9] i_key_data[10] i_key_data[11] i_key_data[12] i_key_data[13] i_key_data[14] i_key_data[15] i_key_data[16] i_key_data[17] i_key_data[18] i_key_data[19] i_key_data[20] i_key_data[21] i_key_data[22] i_key_data[23] i_key_data[24] i_key_data[25] i_key_data[26] i_key_data[27] i_key_data[28] i_key_data[29] i_key_data[31]}
  1320 {i_req[11]}
  1325 {i_req[0] i_req[1] i_req[12] i_req[13] i_req[14] i_req[15] i_req[17] i_req[18] i_req[19] i_req[21] i_req[22] i_req[23] i_req[24] i_req[75] i_req[77] i_req[79] i_req[80] i_req[81] i_req[82]}
  1335 {i_req[2] i_req[3] i_req[4] i_req[5] i_req[6] i_req[7] i_req[8] i_req[9] i_req[10] i_req[16] i_req[20] i_req[76] i_req[78]}
  1370 {i_clear_done}
  1545 {i_wbb_empty}
  1990 {i_ready}
}

set budget_outputs {
   345 {o_adm_stop}
   465 {o_gen_key[58]}
   470 {o_gen_key[44] o_gen_key[62]}
   475 {o_gen_key[60]}
   480 {o_gen_key[0] o_gen_key[10] o_gen_key[26] o_gen_key[47] o_gen_key[54]}
   485 {o_gen_key[5] o_gen_key[15] o_gen_key[22] o_gen_key[25] o_gen_key[40]}
   490 {o_gen_key[13] o_gen_key[36] o_gen_key[48] o_gen_key[49]}
   495 {o_gen_key[11] o_gen_key[16] o_gen_key[55]}
   500 {o_gen_key[27] o_gen_key[29] o_gen_key[33] o_gen_key[38] o_gen_key[45]}
   505 {o_gen_key[1] o_gen_key[4] o_gen_key[37] o_gen_key[59]}
   510 {o_events[2] o_gen_key[2] o_gen_key[3] o_gen_key[23] o_gen_key[24] o_gen_key[32] o_gen_key[46] o_gen_key[51] o_gen_key[57]}
   515 {o_gen_key[7] o_gen_key[9] o_gen_key[28] o_gen_key[31] o_gen_key[50] o_gen_key[53] o_gen_key[61]}
   520 {o_gen_key[8] o_gen_key[14] o_gen_key[39] o_gen_key[63]}
   525 {o_gen_key[17] o_gen_key[19] o_gen_key[21] o_gen_key[30] o_gen_key[35] o_gen_key[41] o_gen_key[43] o_gen_key[52] o_gen_key[56]}
   530 {o_gen_key[12] o_gen_key[34]}
   535 {o_gen_key[6] o_gen_key[18] o_gen_key[20] o_gen_key[42]}
   985 {o_gen_reseed o_valid}
  1015 {o_reloc_set_valid}
  1125 {o_keys_valid}
  1165 {o_shadow_committed}
  1220 {o_conflict_clear}
  1305 {o_refresh_busy}
  1385 {o_ready}
  1455 {o_key_request}
  1480 {o_reloc_set[0] o_reloc_set[1] o_reloc_set[2] o_reloc_set[3] o_reloc_set[4] o_reloc_set[5] o_reloc_set[6] o_set[6]}
  1540 {o_set[3] o_set[5]}
  1545 {o_set[4] o_set[13]}
  1560 {o_set[0] o_set[1] o_set[2]}
  1595 {o_set[11]}
  1605 {o_set[10]}
  1610 {o_set[12]}
  1620 {o_set[7]}
  1625 {o_set[8] o_set[9]}
  1755 {o_walk_all}
  1785 {o_req[13]}
  1810 {o_req[15] o_req[16]}
  1820 {o_req[14]}
  1825 {o_req[27] o_req[32]}
  1830 {o_req[23]}
  1835 {o_req[4] o_req[10]}
  1845 {o_req[0] o_req[22]}
  1855 {o_req[11] o_req[20] o_req[58]}
  1865 {o_req[37] o_req[69] o_req[71]}
  1870 {o_req[44] o_spread[8] o_spread[9] o_spread[10] o_spread[11] o_spread[12] o_spread[13]}
  1875 {o_req[28] o_req[31] o_req[33] o_req[39] o_req[41] o_req[55] o_req[61] o_req[62] o_spread[7]}
  1880 {o_req[1] o_req[2] o_req[3] o_req[6] o_req[7] o_req[8] o_req[9] o_req[12] o_req[18] o_req[19] o_req[26] o_req[29] o_req[30] o_req[34] o_req[35] o_req[36] o_req[38] o_req[40] o_req[42] o_req[43] o_req[45] o_req[46] o_req[47] o_req[48] o_req[50] o_req[51] o_req[52] o_req[53] o_req[54] o_req[57] o_req[60] o_req[63] o_req[64] o_req[65] o_req[66] o_req[67] o_req[68] o_req[70] o_req[72] o_req[73] o_req[74] o_req[75] o_req[76] o_req[80] o_req[82] o_spread[0] o_spread[1] o_spread[2] o_spread[3] o_spread[4] o_spread[5] o_spread[14] o_spread[15]}
  1885 {o_req[5] o_req[17] o_req[21] o_req[24] o_req[49] o_req[59] o_req[77] o_req[79] o_req[81]}
  1890 {o_req[25] o_req[56]}
  1895 {o_req[78] o_spread[6]}
}

