+incdir+rtl/include
+incdir+rtl/hash
rtl/hash/sch_hash_key.v
rtl/hash/sch_hash_bucket.v
rtl/hash/sch_hash.v
rtl/common/sch_ram_1r1w.v
rtl/common/sch_fifo.v
rtl/reg/sch_reg_errlog.v
rtl/reg/sch_reg_stats.v
rtl/reg/sch_reg_desc.v
rtl/reg/sch_reg_maint.v
rtl/reg/sch_reg_claim.v
rtl/reg/sch_reg_tables.v
rtl/reg/sch_reg_queues.v
rtl/reg/sch_reg_slave.v
rtl/reg/sch_reg_global.v
rtl/reg/sch_reg.v
+incdir+rtl/qm
rtl/qm/sch_qm_rr.v
rtl/qm/sch_qm_sched.v
rtl/qm/sch_qm_buf.v
rtl/qm/sch_qm.v
+incdir+rtl/ctx
rtl/ctx/sch_ctx_queue.v
rtl/ctx/sch_ctx_pick.v
rtl/ctx/sch_ctx_alloc.v
rtl/ctx/sch_ctx_cam.v
rtl/ctx/sch_ctx_stash.v
rtl/ctx/sch_ctx_enable.v
rtl/ctx/sch_ctx_decide.v
rtl/ctx/sch_ctx_skid.v
rtl/ctx/sch_ctx_hash_port.v
rtl/ctx/sch_ctx_dispatch.v
rtl/ctx/sch_ctx.v
+incdir+rtl/cmp
rtl/cmp/sch_cmp_beat.v
rtl/cmp/sch_cmp_jobs.v
rtl/cmp/sch_cmp_fetch.v
rtl/cmp/sch_cmp_rec.v
rtl/cmp/sch_cmp.v
+incdir+rtl/bfs
rtl/bfs/sch_bfs_index.v
rtl/bfs/sch_bfs_store.v
rtl/bfs/sch_bfs_land.v
rtl/bfs/sch_bfs_expand.v
rtl/bfs/sch_bfs_walk.v
rtl/bfs/sch_bfs.v
+incdir+rtl/mov
rtl/mov/sch_mov_rr.v
rtl/mov/sch_mov_slot.v
rtl/mov/sch_mov_repair.v
rtl/mov/sch_mov.v
+incdir+rtl/cpl
rtl/cpl/sch_cpl_intake.v
rtl/cpl/sch_cpl_write.v
rtl/cpl/sch_cpl_irq.v
rtl/cpl/sch_cpl.v
rtl/common/sch_ram_sp.v
rtl/fau/sch_fau_alloc_pool.v
rtl/fau/sch_fau_alloc_in.v
rtl/fau/sch_fau_alloc_age.v
rtl/fau/sch_fau_alloc_lct.v
rtl/fau/sch_fau_alloc.v
rtl/fau/sch_fau_dp.v
rtl/fau/sch_fau_dp_commit.v
rtl/fau/sch_fau_dp_bank.v
rtl/fau/sch_fau_dp_move.v
rtl/fau/sch_fau_dp_op.v
rtl/fau/sch_fau_eng.v
rtl/fau/sch_fau_err.v
rtl/fau/sch_fau_far.v
rtl/fau/sch_fau_region.v
rtl/fau/sch_fau_host_req.v
rtl/fau/sch_fau_host_rsp.v
rtl/fau/sch_fau_host.v
rtl/fau/sch_fau_maint.v
rtl/fau/sch_fau_sched_fill.v
rtl/fau/sch_fau_sched_link.v
rtl/fau/sch_fau_sched_pick.v
rtl/fau/sch_fau_sched_way.v
rtl/fau/sch_fau_sched.v
rtl/fau/sch_fau_secded_dec.v
rtl/fau/sch_fau_secded_enc.v
rtl/fau/sch_fau.v
rtl/mem/sch_mem_skid.v
rtl/mem/sch_mem_rr.v
rtl/mem/sch_mem_free_list.v
rtl/mem/sch_mem_rsp_merge.v
rtl/mem/sch_mem_rd_port.v
rtl/mem/sch_mem_wr_port.v
rtl/mem/sch_mem.v
rtl/common/sch_rst_sync.v
rtl/top/sch_top.v
