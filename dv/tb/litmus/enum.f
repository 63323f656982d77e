dv/tb/litmus/lvl_litmus_pkg.sv
dv/tb/litmus/tb_litmus_enum.sv
