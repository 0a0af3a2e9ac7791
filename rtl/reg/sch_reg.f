+incdir+rtl/include
rtl/common/sch_ram_1r1w.v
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
