[tasks]
noloss
bound

[options]
timeout 480
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
noloss: read_slang -I. -DNOLOSS --top lvl_lq_alloc_formal lvl_lq_alloc_formal.sv lvl_alloc.v lvl_lq.v lvl_lq_age.v lvl_lq_entry.v lvl_lq_pick.v lvl_lq_requests.v
bound: read_slang -I. -DBOUND --top lvl_lq_alloc_formal lvl_lq_alloc_formal.sv lvl_alloc.v
prep -top lvl_lq_alloc_formal
select -assert-none t:$dlatch t:$adlatch
flatten
memory_map
opt -fast
opt_clean
setundef -undriven -anyseq
setundef -zero

[files]
../rtl/lvl_defs.vh
../rtl/lvl_alloc.v
../rtl/lvl_lq.v
../rtl/lvl_lq_age.v
../rtl/lvl_lq_entry.v
../rtl/lvl_lq_pick.v
../rtl/lvl_lq_requests.v
../rtl/lvl_select.vh
lvl_lq_alloc_formal.sv
