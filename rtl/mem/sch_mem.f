+incdir+rtl/include
rtl/mem/sch_mem_skid.v
rtl/mem/sch_mem_rr.v
rtl/mem/sch_mem_free_list.v
rtl/mem/sch_mem_rsp_merge.v
rtl/mem/sch_mem_rd_port.v
rtl/mem/sch_mem_wr_port.v
rtl/mem/sch_mem.v
