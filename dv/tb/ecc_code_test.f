+incdir+rtl
dv/tb/lvl_tb_pkg.sv
dv/tb/lvl_ecc_code_test.sv
