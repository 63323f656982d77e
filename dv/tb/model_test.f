+incdir+rtl
dv/tb/lvl_tb_pkg.sv
dv/tb/lvl_tso_model.sv
dv/tb/lvl_tso_model_test.sv
