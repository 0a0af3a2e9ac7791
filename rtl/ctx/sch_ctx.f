+incdir+rtl/include
+incdir+rtl/ctx
rtl/common/sch_ram_1r1w.v
rtl/common/sch_fifo.v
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
