[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -I . --top gcr_fv_mt_detach gcr_l2mt.v gcr_walk_fctx.v gcr_rr.v gcr_fv_mt_detach.sv
prep -top gcr_fv_mt_detach

[files]
rtl/include/gcr_defs.vh
rtl/gcr_l2mt.v
rtl/gcr_walk_fctx.v
rtl/gcr_rr.v
dv/formal/gcr_fv_mt_detach.sv
