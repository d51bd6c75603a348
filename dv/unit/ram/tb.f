+incdir+../../../rtl/include
../../../rtl/gcr_ram.v
../../../rtl/gcr_ram_macro.v
../../../rtl/macros/fakeram7_64x21.v
../../../rtl/macros/fakeram7_64x25.v
../../../rtl/macros/fakeram7_64x28.v
../../../rtl/macros/fakeram7_64x256.v
../../../rtl/macros/fakeram7_128x64.v
../../../rtl/macros/fakeram7_256x32.v
../../../rtl/macros/fakeram7_256x34.v
../../../rtl/macros/fakeram7_256x256.v
../../../rtl/macros/fakeram7_2048x39.v
../../../rtl/macros/fakeram_32x46.v
tb_ram_case.sv
tb_ram.sv
