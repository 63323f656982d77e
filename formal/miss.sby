[tasks]
mshr
cover

[options]
timeout 480
mshr: mode prove
mshr: depth 1
cover: mode cover
cover: depth 10
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --top lvl_miss_formal lvl_miss_formal.sv lvl_miss.v lvl_miss_chan.v lvl_miss_event.v lvl_miss_fill.v lvl_miss_cam.v lvl_miss_mshr.v lvl_miss_pipe.v lvl_miss_probe.v lvl_miss_victim.v lvl_miss_wb.v lvl_secded.v lvl_ram_2p_free.sv
prep -top lvl_miss_formal
select -assert-none t:$dlatch t:$adlatch
flatten
memory_map
opt -fast
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
../rtl/lvl_defs.vh
../rtl/lvl_entry_bit.vh
../rtl/lvl_miss.v
../rtl/lvl_miss_chan.v
../rtl/lvl_miss_event.v
../rtl/lvl_miss_fill.v
../rtl/lvl_miss_cam.v
../rtl/lvl_miss_mshr.v
../rtl/lvl_miss_pipe.v
../rtl/lvl_miss_probe.v
../rtl/lvl_miss_victim.v
../rtl/lvl_miss_wb.v
../rtl/lvl_secded.v
lvl_ram_2p_free.sv
lvl_miss_formal.sv
