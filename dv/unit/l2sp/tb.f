+incdir+../../../rtl/include
../../../rtl/gcr_sdn_match.v
../../../rtl/gcr_l2sp.v
../../checkers/gcr_l2sp_chk.sv
tb_l2sp_case.sv
tb_l2sp.sv
