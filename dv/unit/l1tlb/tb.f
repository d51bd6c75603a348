+incdir+../../../rtl/include
../../../rtl/gcr_l1perm.v
../../../rtl/gcr_walk_fctx.v
../../../rtl/gcr_sdn_match.v
../../../rtl/gcr_ctpace.v
../../../rtl/gcr_l1ret.v
../../../rtl/gcr_l1rsp.v
../../../rtl/gcr_l1cam.v
../../../rtl/gcr_l1tlb.v
../../checkers/gcr_fence_rule_pkg.sv
../../checkers/gcr_l1tlb_chk.sv
../../checkers/gcr_l1ret_chk.sv
tb_l1tlb.sv
