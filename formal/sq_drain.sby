[options]
timeout 480
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_verilog -defer -I. lvl_sq_drain.v lvl_sq_pick.v lvl_sq_group.v lvl_sq_write.v
chparam -set THREADS 2 -set SQ_ENTRIES 8 lvl_sq_drain
hierarchy -top lvl_sq_drain
read_slang -I. -DORDER -DNOLOSS -DUNIQUE --top lvl_sq_drain_formal lvl_sq_drain_formal.sv
prep -top lvl_sq_drain_formal
delete t:$dlatch t:$adlatch
flatten
memory_map
opt -fast
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
../rtl/lvl_defs.vh
../rtl/lvl_sq_halves.vh
../rtl/lvl_sq_drain.v
../rtl/lvl_sq_pick.v
../rtl/lvl_sq_group.v
../rtl/lvl_sq_write.v
lvl_sq_drain_formal.sv
