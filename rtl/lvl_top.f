+incdir+rtl
rtl/ram/fakeram7_256x32.v
rtl/ram/fakeram_64x22.v
rtl/ram/fakeram_512x8.v
rtl/ram/fakeram7_64x21.v
rtl/ram/fakeram7_64x25.v
rtl/ram/fakeregfile_64x64.v
rtl/lvl_alloc.v
rtl/lvl_amo.v
rtl/lvl_amo_alu.v
rtl/lvl_bank_arb.v
rtl/lvl_core_if.v
rtl/lvl_csr.v
rtl/lvl_dcache.v
rtl/lvl_dcache_data.v
rtl/lvl_dcache_state.v
rtl/lvl_dcache_tags.v
rtl/lvl_dtlb.v
rtl/lvl_dtlb_match.v
rtl/lvl_dtlb_mq.v
rtl/lvl_ld_decode.v
rtl/lvl_ld_pipe.v
rtl/lvl_ld_pipe_access.v
rtl/lvl_ld_pipe_ls3.v
rtl/lvl_ld_pipe_ls3_status.v
rtl/lvl_lq.v
rtl/lvl_lq_age.v
rtl/lvl_lq_entry.v
rtl/lvl_lq_pick.v
rtl/lvl_lq_requests.v
rtl/lvl_mdp.v
rtl/lvl_misalign.v
rtl/lvl_pf.v
rtl/lvl_pf_queue.v
rtl/lvl_ras.v
rtl/lvl_ras_event.v
rtl/lvl_ras_history.v
rtl/lvl_ras_queue.v
rtl/lvl_miss.v
rtl/lvl_miss_chan.v
rtl/lvl_miss_event.v
rtl/lvl_miss_fill.v
rtl/lvl_miss_cam.v
rtl/lvl_miss_mshr.v
rtl/lvl_miss_pipe.v
rtl/lvl_miss_probe.v
rtl/lvl_miss_victim.v
rtl/lvl_miss_wb.v
rtl/lvl_ram_2p.v
rtl/lvl_ram_sp.v
rtl/lvl_secded.v
rtl/lvl_share_ctrl.v
rtl/lvl_sq.v
rtl/lvl_sq_drain.v
rtl/lvl_sq_fwd.v
rtl/lvl_sq_group.v
rtl/lvl_sq_lookup.v
rtl/lvl_sq_read.v
rtl/lvl_sq_merge.v
rtl/lvl_sq_pick.v
rtl/lvl_sq_ptr.v
rtl/lvl_sq_report.v
rtl/lvl_sq_write.v
rtl/lvl_st_pipe.v
rtl/lvl_top.v
