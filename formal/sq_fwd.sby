[options]
timeout 480
mode prove

[engines]
abc pdr

[script]
read_verilog -I. lvl_sq_fwd.v
chparam -set SQ_ENTRIES 8 lvl_sq_fwd
read_slang -I. --top lvl_sq_fwd_formal lvl_sq_fwd_formal.sv
prep -top lvl_sq_fwd_formal
flatten
memory_map
opt -full
techmap
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
../rtl/lvl_defs.vh
../rtl/lvl_sq_fwd.v
lvl_sq_fwd_formal.sv
