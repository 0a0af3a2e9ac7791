+incdir+rtl/include
+incdir+rtl/cmp
rtl/common/sch_ram_1r1w.v
rtl/common/sch_fifo.v
rtl/cmp/sch_cmp_beat.v
rtl/cmp/sch_cmp_jobs.v
rtl/cmp/sch_cmp_fetch.v
rtl/cmp/sch_cmp_rec.v
rtl/cmp/sch_cmp.v
