[tasks]
g1
g2
g3
g4
g5
g6
g7
g8
cover

[options]
timeout 480
~cover: mode prove
~cover: depth 1
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_verilog -defer -I. lvl_sq_drain.v lvl_sq_pick.v lvl_sq_group.v lvl_sq_lookup.v lvl_sq_read.v lvl_sq_write.v lvl_sq_merge.v lvl_secded.v
chparam -set THREADS 2 -set SQ_ENTRIES 8 lvl_sq_drain
hierarchy -top lvl_sq_drain
g1: read_slang -I. -DGROUP=1 --top lvl_sq_drain_formal lvl_sq_drain_formal.sv
g2: read_slang -I. -DGROUP=2 --top lvl_sq_drain_formal lvl_sq_drain_formal.sv
g3: read_slang -I. -DGROUP=3 --top lvl_sq_drain_formal lvl_sq_drain_formal.sv
g4: read_slang -I. -DGROUP=4 --top lvl_sq_drain_formal lvl_sq_drain_formal.sv
g5: read_slang -I. -DGROUP=5 --top lvl_sq_drain_formal lvl_sq_drain_formal.sv
g6: read_slang -I. -DGROUP=6 --top lvl_sq_drain_formal lvl_sq_drain_formal.sv
g7: read_slang -I. -DGROUP=7 --top lvl_sq_drain_formal lvl_sq_drain_formal.sv
g8: read_slang -I. -DGROUP=8 --top lvl_sq_drain_formal lvl_sq_drain_formal.sv
cover: read_slang -I. -DCOVER --top lvl_sq_drain_formal lvl_sq_drain_formal.sv
prep -top lvl_sq_drain_formal
delete t:$dlatch t:$adlatch
flatten
memory_map
delete -input w:probe_*
cd lvl_sq_drain_formal
connect -set probe_state u_drain.u_group.fl_state
connect -set probe_tid u_drain.u_group.fl_tid
connect -set probe_kind u_drain.u_group.fl_kind
connect -set probe_line u_drain.u_group.fl_line
connect -set probe_count u_drain.u_group.fl_count
connect -set probe_wptr u_drain.u_group.fl_wptr
connect -set probe_pair u_drain.u_group.fl_pair
connect -set probe_drop u_drain.u_group.fl_drop
connect -set probe_bank u_drain.u_group.fl_bank
connect -set probe_mask u_drain.u_group.fl_mask
connect -set probe_data u_drain.u_group.fl_data
connect -set probe_idx u_drain.u_group.fl_idx
connect -set probe_last u_drain.u_group.fl_last
connect -set probe_older u_drain.u_group.older_reg
connect -set probe_start[6:0] u_drain.u_group.sl_start_reg[0]
connect -set probe_start[13:7] u_drain.u_group.sl_start_reg[1]
connect -set probe_start[20:14] u_drain.u_group.sl_start_reg[2]
connect -set probe_start[27:21] u_drain.u_group.sl_start_reg[3]
connect -set probe_start[34:28] u_drain.u_group.sl_start_reg[4]
connect -set probe_start[41:35] u_drain.u_group.sl_start_reg[5]
connect -set probe_start_part[0] u_drain.u_group.sl_start_part_reg[0]
connect -set probe_start_part[1] u_drain.u_group.sl_start_part_reg[1]
connect -set probe_start_part[2] u_drain.u_group.sl_start_part_reg[2]
connect -set probe_start_part[3] u_drain.u_group.sl_start_part_reg[3]
connect -set probe_start_part[4] u_drain.u_group.sl_start_part_reg[4]
connect -set probe_start_part[5] u_drain.u_group.sl_start_part_reg[5]
connect -set probe_fresh[0] u_drain.u_group.sl_fresh_reg[0]
connect -set probe_fresh[1] u_drain.u_group.sl_fresh_reg[1]
connect -set probe_fresh[2] u_drain.u_group.sl_fresh_reg[2]
connect -set probe_fresh[3] u_drain.u_group.sl_fresh_reg[3]
connect -set probe_fresh[4] u_drain.u_group.sl_fresh_reg[4]
connect -set probe_fresh[5] u_drain.u_group.sl_fresh_reg[5]
connect -set probe_cmask[31:0] u_drain.u_group.sl_cmask_reg[0]
connect -set probe_cmask[63:32] u_drain.u_group.sl_cmask_reg[1]
connect -set probe_cmask[95:64] u_drain.u_group.sl_cmask_reg[2]
connect -set probe_cmask[127:96] u_drain.u_group.sl_cmask_reg[3]
connect -set probe_cmask[159:128] u_drain.u_group.sl_cmask_reg[4]
connect -set probe_cmask[191:160] u_drain.u_group.sl_cmask_reg[5]
connect -set probe_dptr u_drain.dptr_reg
connect -set probe_dpart u_drain.dpart_reg
connect -set probe_tdrop u_drain.drop_reg
connect -set probe_uc_state u_drain.uc_state_reg
connect -set probe_w1_free u_drain.u_group.u_write.w1_free_reg
connect -set probe_w1_mnt u_drain.u_group.u_write.w1_mnt_reg
connect -set probe_w1_use u_drain.u_group.u_write.w1_use_reg
connect -set probe_mnt_wait u_drain.mnt_wait_reg
connect -set probe_kill u_drain.u_group.kill_reg
cd ..
peepopt
opt -full
wreduce
opt -full
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
../rtl/lvl_defs.vh
../rtl/lvl_sq_halves.vh
../rtl/lvl_select.vh
../rtl/lvl_sq_drain.v
../rtl/lvl_sq_pick.v
../rtl/lvl_sq_group.v
../rtl/lvl_sq_lookup.v
../rtl/lvl_sq_read.v
../rtl/lvl_sq_write.v
../rtl/lvl_sq_merge.v
../rtl/lvl_secded.v
lvl_sq_drain_formal.sv
