+incdir+rtl
+incdir+dv/unit/sq
rtl/lvl_sq.v
rtl/lvl_sq_fwd.v
rtl/lvl_sq_group.v
rtl/lvl_sq_lookup.v
rtl/lvl_sq_read.v
rtl/lvl_sq_merge.v
rtl/lvl_secded.v
rtl/lvl_sq_drain.v
rtl/lvl_sq_write.v
rtl/lvl_sq_pick.v
rtl/lvl_sq_ptr.v
rtl/lvl_sq_report.v
dv/chk/lvl_sq_chk.sv
dv/chk/lvl_sq_error_chk.sv
dv/unit/sq/tb_sq.sv
