+incdir+rtl/include
+incdir+rtl/qm
formal/common/sch_ram_1r1w.v
rtl/qm/sch_qm_rr.v
rtl/qm/sch_qm_sched.v
rtl/qm/sch_qm_buf.v
rtl/qm/sch_qm.v
formal/qm/sch_qm_formal.sv
