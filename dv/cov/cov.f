+incdir+rtl
dv/cov/lvl_top_cov.sv
dv/cov/lvl_lq_cov.sv
dv/cov/lvl_sq_cov.sv
dv/cov/lvl_miss_cov.sv
dv/cov/lvl_ld_pipe_cov.sv
dv/cov/lvl_dcache_cov.sv
dv/cov/lvl_pf_cov.sv
dv/cov/lvl_ras_cov.sv
