[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -I . -G L1_ENTRIES=4 -G NDOMAINS=2 --top gcr_l1cam gcr_l1cam.v gcr_fv_l1cam_prop.sv --unroll-limit=100000
prep -top gcr_l1cam

[files]
rtl/include/gcr_defs.vh
rtl/gcr_l1cam.v
dv/formal/gcr_fv_l1cam_prop.sv
