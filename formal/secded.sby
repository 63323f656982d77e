[tasks]
prove
cover

[options]
timeout 480
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang --top lvl_secded_formal -I . lvl_secded_formal.sv lvl_secded.v
prep -top lvl_secded_formal
select -assert-none t:$dlatch t:$adlatch
flatten
opt -fast
opt_clean
setundef -undriven -anyseq

[files]
../rtl/lvl_defs.vh
../rtl/lvl_secded.v
lvl_secded_formal.sv
