+incdir+../../../rtl/include
../../../rtl/gcr_idx_fn.v
../../../rtl/gcr_idx.v
../../checkers/gcr_idx_chk.sv
tb_idx.sv
