[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . gcr_defs.vh gcr_walk_rr.v gcr_axi.v gcr_fv_axi.sv --top gcr_fv_axi
prep -top gcr_fv_axi

[files]
rtl/include/gcr_defs.vh
rtl/gcr_walk_rr.v
rtl/gcr_axi.v
dv/formal/gcr_fv_axi.sv
