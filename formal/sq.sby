[tasks]
fwd
order
noloss

[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_verilog -DFORMAL -I. lvl_sq.v lvl_sq_drain.v lvl_sq_fwd.v lvl_sq_pick.v lvl_sq_write.v
chparam -set THREADS 2 -set SQ_ENTRIES 8 lvl_sq
fwd: read_slang -I. -DFWD --top lvl_sq_formal lvl_sq_formal.sv
order: read_slang -I. -DORDER --top lvl_sq_formal lvl_sq_formal.sv
noloss: read_slang -I. -DNOLOSS --top lvl_sq_formal lvl_sq_formal.sv
prep -top lvl_sq_formal
delete t:$dlatch t:$adlatch
flatten
memory_map
opt -fast

[files]
../rtl/lvl_defs.vh
../rtl/lvl_sq.v
../rtl/lvl_sq_drain.v
../rtl/lvl_sq_fwd.v
../rtl/lvl_sq_pick.v
../rtl/lvl_sq_write.v
lvl_sq_formal.sv
