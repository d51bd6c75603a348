[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . gcr_defs.vh gcr_rr.v gcr_ram_macro.v gcr_ram.v gcr_repl.v gcr_sdn_match.v gcr_walk_fctx.v gcr_l2mt.v gcr_l2oq.v gcr_l2bank.v gcr_fv_l2bank_fill.sv gcr_fv_l2bank.sv --top gcr_fv_l2bank --unroll-limit=100000
hierarchy -top gcr_fv_l2bank
proc
# miss table, output queue and set ram left free: their outputs only feed op fields,
# issue room and the fill's tag compare, whose matches are valid ways of the filling domain
cutpoint c:u_bank.u_mt.* c:u_bank.u_oq.* c:u_bank.u_ram.*
prep -top gcr_fv_l2bank
# out-of-range slices read as x, taken as any value
setundef -anyseq

[files]
rtl/include/gcr_defs.vh
rtl/gcr_rr.v
rtl/gcr_ram_macro.v
rtl/gcr_ram.v
rtl/gcr_repl.v
rtl/gcr_sdn_match.v
rtl/gcr_walk_fctx.v
rtl/gcr_l2mt.v
rtl/gcr_l2oq.v
rtl/gcr_l2bank.v
dv/formal/gcr_fv_l2bank_fill.sv
dv/formal/gcr_fv_l2bank.sv
