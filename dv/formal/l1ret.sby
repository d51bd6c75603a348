[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . --top gcr_l1ret gcr_sdn_match.v gcr_l1ret.v gcr_l1ret_prop.sv
prep -top gcr_l1ret

[files]
rtl/include/gcr_defs.vh
rtl/gcr_sdn_match.v
rtl/gcr_l1ret.v
dv/formal/gcr_l1ret_prop.sv
