-Irtl
rtl/lvl_ras_queue.v
rtl/lvl_ras_history.v
rtl/lvl_ras_event.v
rtl/lvl_ras.v
rtl/lvl_csr.v
dv/unit/ras/tb_ras.sv
dv/chk/lvl_ras_chk.sv
