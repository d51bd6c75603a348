+incdir+../../../rtl/include
../../../rtl/gcr_rr.v
../../../rtl/gcr_arb.v
../../checkers/gcr_arb_chk.sv
tb_arb.sv
