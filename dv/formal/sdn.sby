[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . -G NCORES=4 -G NDOMAINS=2 -G SET_W=2 --top gcr_sdn gcr_sdn.v gcr_sdn_ops.v gcr_sdn_prop.sv
prep -top gcr_sdn

[files]
rtl/include/gcr_defs.vh
rtl/gcr_sdn.v
rtl/gcr_sdn_ops.v
dv/formal/gcr_sdn_prop.sv
