+incdir+rtl/include
+incdir+rtl/cpl
rtl/common/sch_ram_1r1w.v
rtl/common/sch_fifo.v
rtl/cpl/sch_cpl_intake.v
rtl/cpl/sch_cpl_write.v
rtl/cpl/sch_cpl_irq.v
rtl/cpl/sch_cpl.v
