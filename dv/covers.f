checkers/gcr_top_cov.sv
checkers/gcr_l1tlb_cov.sv
checkers/gcr_l2bank_cov.sv
checkers/gcr_l2mt_cov.sv
checkers/gcr_walk_cov.sv
checkers/gcr_sdn_cov.sv
checkers/gcr_csr_fq_cov.sv
