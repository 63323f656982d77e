-Irtl
rtl/lvl_lq_entry.v
rtl/lvl_lq_age.v
rtl/lvl_lq_pick.v
rtl/lvl_lq_requests.v
rtl/lvl_lq.v
dv/chk/lvl_lq_chk.sv
dv/unit/lq/lq_ref_pkg.sv
dv/unit/lq/tb_lq.sv
