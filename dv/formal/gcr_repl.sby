[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -I . gcr_defs.vh gcr_repl.v gcr_fv_repl.sv --top gcr_fv_repl --unroll-limit=100000
prep -top gcr_fv_repl

[files]
rtl/include/gcr_defs.vh
rtl/gcr_repl.v
dv/formal/gcr_fv_repl.sv
