rtl/ram/fakeram_512x8.v
rtl/ram/fakeram7_64x21.v
rtl/ram/fakeram7_64x25.v
rtl/ram/fakeram_64x22.v
rtl/lvl_ram_sp.v
dv/unit/ram/tb_ram_sp.sv
