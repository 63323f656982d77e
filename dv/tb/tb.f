+incdir+rtl
+incdir+dv/tb
+incdir+dv/tb/litmus
+incdir+dv/tb/dir
dv/tb/lvl_tb_pkg.sv
dv/tb/lvl_tso_model.sv
dv/tb/lvl_pf_model.sv
dv/tb/litmus/lvl_litmus_pkg.sv
dv/tb/lvl_core_arb.sv
dv/tb/lvl_core_bfm.sv
dv/tb/lvl_l2_bfm.sv
dv/tb/lvl_walker_bfm.sv
dv/tb/lvl_ram_faults.sv
dv/tb/tb.sv
