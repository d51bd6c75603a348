+incdir+include
gcr_rr.v
gcr_ram_macro.v
gcr_ram.v
gcr_idx_fn.v
gcr_idx.v
gcr_l1cam.v
gcr_l1perm.v
gcr_ctpace.v
gcr_l1ret.v
gcr_l1rsp.v
gcr_l1tlb.v
gcr_arb.v
gcr_repl.v
gcr_sdn_match.v
gcr_l2sp.v
gcr_l2mt.v
gcr_l2oq.v
gcr_l2bank.v
gcr_walloc.v
gcr_l2tlb.v
gcr_pwc.v
gcr_walk_fctx.v
gcr_walk_rr.v
gcr_walk_pte.v
gcr_walk_ad.v
gcr_walk_addr.v
gcr_walk_pos.v
gcr_walk.v
gcr_axi.v
gcr_walkers.v
gcr_sdn_ops.v
gcr_sdn.v
gcr_csr_popcount.v
gcr_csr_evinc.v
gcr_csr_cnt.v
gcr_csr_fq.v
gcr_csr.v
gcr_top.v
