[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . gcr_defs.vh gcr_rr.v gcr_arb.v gcr_fv_arb.sv --top gcr_fv_arb
prep -top gcr_fv_arb

[files]
rtl/include/gcr_defs.vh
rtl/gcr_rr.v
rtl/gcr_arb.v
dv/formal/gcr_fv_arb.sv
