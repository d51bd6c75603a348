+incdir+../../../rtl/include
../../../rtl/gcr_repl.v
tb_repl_case.sv
tb_repl.sv
