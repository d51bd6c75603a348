+incdir+../../../rtl/include
../../../rtl/gcr_rr.v
../../../rtl/gcr_csr_popcount.v
../../../rtl/gcr_csr_evinc.v
../../../rtl/gcr_csr_cnt.v
../../../rtl/gcr_csr_fq.v
../../../rtl/gcr_csr.v
../../checkers/gcr_csr_chk.sv
../../checkers/gcr_csr_cnt_chk.sv
tb_csr.sv
