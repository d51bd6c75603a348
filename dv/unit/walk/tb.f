+incdir+../../../rtl/include
../../../rtl/gcr_walkers.v
../../../rtl/gcr_walk_addr.v
../../../rtl/gcr_walk_pos.v
../../../rtl/gcr_walk.v
../../../rtl/gcr_walk_ad.v
../../../rtl/gcr_walk_pte.v
../../../rtl/gcr_l1perm.v
../../../rtl/gcr_pwc.v
../../../rtl/gcr_axi.v
../../../rtl/gcr_walk_rr.v
../../../rtl/gcr_walk_fctx.v
../../../rtl/gcr_rr.v
../../../rtl/gcr_ram_macro.v
../../../rtl/gcr_ram.v
../../../rtl/macros/fakeram7_64x21.v
../../../rtl/macros/fakeram7_64x25.v
../../../rtl/macros/fakeram7_64x28.v
../../../rtl/macros/fakeram7_64x256.v
../../../rtl/macros/fakeram7_128x64.v
../../../rtl/macros/fakeram7_256x32.v
../../../rtl/macros/fakeram7_256x34.v
../../../rtl/macros/fakeram7_256x256.v
../../../rtl/macros/fakeram7_2048x39.v
../../../rtl/macros/fakeram_32x46.v
../../../rtl/gcr_repl.v
../../../rtl/gcr_sdn_match.v
../../../rtl/gcr_l2sp.v
../../../rtl/gcr_l2oq.v
../../../rtl/gcr_l2mt.v
../../../rtl/gcr_l2bank.v
../../../rtl/gcr_walloc.v
../../../rtl/gcr_l2tlb.v
../../checkers/gcr_walk_chk.sv
../../checkers/gcr_pwc_chk.sv
../../checkers/gcr_axi_chk.sv
../../checkers/gcr_l2sp_chk.sv
../../checkers/gcr_l2bank_chk.sv
../../checkers/gcr_l2tlb_chk.sv
tb_walk_case.sv
tb_walk_dir.sv
tb_walk_l2mxr.sv
tb_walk_ad.sv
tb_walk_adbus.sv
tb_walk.sv
