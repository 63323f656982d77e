+incdir+rtl
rtl/ram/fakeram7_256x32.v
rtl/ram/fakeram_64x22.v
rtl/ram/fakeram_512x8.v
rtl/ram/fakeram7_64x21.v
rtl/ram/fakeram7_64x25.v
rtl/lvl_ram_sp.v
rtl/lvl_bank_arb.v
rtl/lvl_dcache_tags.v
rtl/lvl_dcache_data.v
rtl/lvl_dcache_state.v
rtl/lvl_dcache.v
dv/unit/dcache/tb_dcache.sv
dv/chk/lvl_dcache_chk.sv
dv/cov/lvl_dcache_cov.sv
