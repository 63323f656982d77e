+incdir+rtl
dv/chk/lvl_alloc_chk.sv
dv/chk/lvl_amo_chk.sv
dv/chk/lvl_core_if_chk.sv
dv/chk/lvl_dcache_chk.sv
dv/chk/lvl_dtlb_chk.sv
dv/chk/lvl_ld_pipe_chk.sv
dv/chk/lvl_lq_chk.sv
dv/chk/lvl_mdp_chk.sv
dv/chk/lvl_miss_chk.sv
dv/chk/lvl_sq_chk.sv
dv/chk/lvl_sq_error_chk.sv
dv/chk/lvl_st_pipe_chk.sv
dv/chk/lvl_fwd_own_chk.sv
dv/chk/lvl_drain_order_chk.sv
dv/chk/lvl_lq_free_chk.sv
dv/chk/lvl_mshr_unique_chk.sv
dv/chk/lvl_write_unique_chk.sv
dv/chk/lvl_lq_count_chk.sv
dv/chk/lvl_pf_chk.sv
dv/chk/lvl_pf_drop_chk.sv
dv/chk/lvl_secded_chk.sv
dv/chk/lvl_ras_chk.sv
