# =============================================================================
# cut.ys
# Cut points of the partition proofs
# =============================================================================

cutpoint w:u_dut.idx_valid w:u_dut.idx_req w:u_dut.idx_set
cutpoint w:u_dut.reloc_idx_ready w:u_dut.reloc_set_valid w:u_dut.reloc_set
cutpoint w:u_dut.lock_valid w:u_dut.lock_fptr w:u_dut.fill_valid w:u_dut.search w:u_dut.alloc_ok w:u_dut.alloc_ent
cutpoint w:u_dut.repl_quiet w:u_dut.move_ready w:u_dut.move_done
cutpoint w:u_dut.rcmd_ready w:u_dut.dec_dcmd_ready w:u_dut.maint w:u_dut.maint_retire
cutpoint w:u_dut.usable_ways w:u_dut.tie_skew1 w:u_dut.reloc_attempts
cutpoint w:u_dut.u_tag.rd_tag w:u_dut.u_repl.u_draw.gen_out w:u_dut.u_csr.walk_regions
