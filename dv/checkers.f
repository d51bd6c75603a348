checkers/gcr_fence_rule_pkg.sv
checkers/gcr_arb_chk.sv
checkers/gcr_axi_chk.sv
checkers/gcr_idx_chk.sv
checkers/gcr_l1tlb_chk.sv
checkers/gcr_l2bank_chk.sv
checkers/gcr_l2sp_chk.sv
checkers/gcr_l2tlb_chk.sv
checkers/gcr_pwc_chk.sv
checkers/gcr_walk_chk.sv
checkers/gcr_l2bank_fence_chk.sv
checkers/gcr_sdn_chk.sv
checkers/gcr_csr_chk.sv
checkers/gcr_csr_cnt_chk.sv
checkers/gcr_l2oq_chk.sv
checkers/gcr_l1ret_chk.sv
checkers/gcr_l2mt_chk.sv
checkers/gcr_walloc_chk.sv
