+incdir+../../../rtl/include
../../../rtl/gcr_walkers.v
../../../rtl/gcr_walk.v
../../../rtl/gcr_pwc.v
../../../rtl/gcr_axi.v
../../../rtl/gcr_walk_rr.v
../../../rtl/gcr_walk_fctx.v
../../checkers/gcr_walk_chk.sv
../../checkers/gcr_pwc_chk.sv
../../checkers/gcr_axi_chk.sv
tb_walk_case.sv
tb_walk_dir.sv
tb_walk.sv
