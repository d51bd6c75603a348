[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . -G NCORES=2 --top gcr_l2oq gcr_l2oq.v gcr_l2oq_prop.sv
prep -top gcr_l2oq

[files]
rtl/include/gcr_defs.vh
rtl/gcr_l2oq.v
dv/formal/gcr_l2oq_prop.sv
