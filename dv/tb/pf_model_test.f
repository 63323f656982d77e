+incdir+rtl
dv/tb/lvl_tb_pkg.sv
dv/tb/lvl_pf_model.sv
dv/tb/lvl_pf_model_test.sv
