+incdir+../../../rtl/include
../../../rtl/gcr_sdn_match.v
../../../rtl/gcr_sdn_ops.v
../../../rtl/gcr_sdn.v
../../checkers/gcr_sdn_chk.sv
tb_sdn.sv
