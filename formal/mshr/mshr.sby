[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top formal_mshr stv_pkg.sv stv_mshr_pkg.sv stv_mshr_alloc.sv stv_mshr_file.sv formal_mshr.sv
prep -top formal_mshr
async2sync

[files]
../../../rtl/common/stv_pkg.sv
../../../rtl/mshr/stv_mshr_pkg.sv
../../../rtl/mshr/stv_mshr_alloc.sv
../../../rtl/mshr/stv_mshr_file.sv
formal_mshr.sv
