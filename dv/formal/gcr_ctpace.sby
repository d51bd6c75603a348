[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
# the l1 cam is replaced by a free model: hits, misses and fills only change which
# requests need an mshr, and pacing must hold for any of them
read_slang -I . gcr_defs.vh gcr_fv_l1cam_free.sv gcr_l1perm.v gcr_ctpace.v gcr_l1ret.v gcr_l1rsp.v gcr_walk_fctx.v gcr_sdn_match.v gcr_l1tlb.v gcr_fv_ctpace_prop.sv gcr_fv_l1tlb.sv --top gcr_fv_l1tlb --unroll-limit=100000
prep -top gcr_fv_l1tlb

[files]
rtl/include/gcr_defs.vh
dv/formal/gcr_fv_l1cam_free.sv
rtl/gcr_l1perm.v
rtl/gcr_ctpace.v
rtl/gcr_l1ret.v
rtl/gcr_l1rsp.v
rtl/gcr_walk_fctx.v
rtl/gcr_sdn_match.v
rtl/gcr_l1tlb.v
dv/formal/gcr_fv_ctpace_prop.sv
dv/formal/gcr_fv_l1tlb.sv
