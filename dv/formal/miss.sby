[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . --top gcr_miss_formal gcr_l2mt.v gcr_walk_fctx.v gcr_walloc.v gcr_rr.v gcr_miss_formal.sv
prep -top gcr_miss_formal

[files]
rtl/include/gcr_defs.vh
rtl/gcr_l2mt.v
rtl/gcr_walloc.v
rtl/gcr_rr.v
rtl/gcr_walk_fctx.v
dv/formal/gcr_miss_formal.sv
