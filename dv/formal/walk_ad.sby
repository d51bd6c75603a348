[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . -G NDOMAINS=2 --top gcr_walk gcr_walk.v gcr_walk_pos.v gcr_walk_addr.v gcr_walk_ad.v gcr_walk_pte.v gcr_l1perm.v gcr_walk_fctx.v gcr_fv_walk_ad.sv
prep -top gcr_walk

[files]
rtl/include/gcr_defs.vh
rtl/gcr_walk.v
rtl/gcr_walk_pos.v
rtl/gcr_walk_addr.v
rtl/gcr_walk_ad.v
rtl/gcr_walk_pte.v
rtl/gcr_l1perm.v
rtl/gcr_walk_fctx.v
dv/formal/gcr_fv_walk_ad.sv
