[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . -G NCORES=2 -G NDOMAINS=2 -G SET_W=2 -D GCR_SDN_BOUND -D GCR_SDN_DEADLINE --top gcr_fv_sdn_bound gcr_sdn.v gcr_sdn_ops.v gcr_sdn_prop.sv
prep -top gcr_fv_sdn_bound

[files]
rtl/include/gcr_defs.vh
rtl/gcr_sdn.v
rtl/gcr_sdn_ops.v
dv/formal/gcr_sdn_prop.sv
