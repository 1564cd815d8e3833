+define+DBL_CFG_FORMAL
rtl/dbl_pkg.sv
rtl/lib/dbl_macro_pkg.sv
rtl/lib/dbl_ram_array.sv
rtl/lib/dbl_ram_hold.sv
rtl/lib/dbl_ram_sp.sv
rtl/lib/dbl_ram_2p.sv
rtl/lib/dbl_fifo.sv
rtl/lib/dbl_perm.sv
rtl/dbl_ingress_pool.sv
rtl/dbl_ingress_queue.sv
rtl/dbl_ingress_credit.sv
rtl/dbl_ingress_replay.sv
rtl/dbl_ingress_arb.sv
rtl/dbl_ingress_out.sv
rtl/dbl_ingress.sv
rtl/dbl_idx_refresh.sv
rtl/dbl_idx.sv
rtl/dbl_tag_ram.sv
rtl/dbl_tag_cmp.sv
rtl/dbl_tag_conf.sv
rtl/dbl_tag_dec.sv
rtl/dbl_tag.sv
rtl/dbl_repl_draw.sv
rtl/dbl_repl_meta.sv
rtl/dbl_repl_count.sv
rtl/dbl_repl_exec.sv
rtl/dbl_repl.sv
rtl/dbl_mshr_chain.sv
rtl/dbl_mshr_wait.sv
rtl/dbl_mshr_read.sv
rtl/dbl_mshr_cmd.sv
rtl/dbl_mshr_retire.sv
rtl/dbl_mshr_step.sv
rtl/dbl_mshr_ent.sv
rtl/dbl_mshr_wbb.sv
rtl/dbl_mshr_resv.sv
rtl/dbl_mshr.sv
rtl/dbl_data_rsp.sv
rtl/dbl_data.sv
rtl/dbl_csr_walk.sv
rtl/dbl_csr.sv
rtl/dbl_top.sv
