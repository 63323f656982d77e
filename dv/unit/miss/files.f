-Irtl
rtl/ram/fakeram7_256x32.v
rtl/ram/fakeram_64x22.v
rtl/ram/fakeram_512x8.v
rtl/ram/fakeram7_64x21.v
rtl/ram/fakeram7_64x25.v
rtl/lvl_ram_sp.v
rtl/lvl_ram_2p.v
rtl/lvl_bank_arb.v
rtl/lvl_dcache_tags.v
rtl/lvl_dcache_data.v
rtl/lvl_dcache_state.v
rtl/lvl_dcache.v
rtl/lvl_secded.v
rtl/lvl_miss_victim.v
rtl/lvl_miss_cam.v
rtl/lvl_miss_mshr.v
rtl/lvl_miss_pipe.v
rtl/lvl_miss_fill.v
rtl/lvl_miss_wb.v
rtl/lvl_miss_probe.v
rtl/lvl_miss_chan.v
rtl/lvl_miss_event.v
rtl/lvl_miss.v
dv/unit/miss/tb_miss.sv
dv/chk/lvl_dcache_chk.sv
dv/chk/lvl_miss_chk.sv
dv/chk/lvl_pf_drop_chk.sv
