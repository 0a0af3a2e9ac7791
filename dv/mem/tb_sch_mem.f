+incdir+rtl/include
+incdir+dv/mem
-f rtl/mem/sch_mem.f
-f rtl/mem/sch_mem_checkers.f
dv/common/sch_dv_pkg.sv
dv/common/sch_elastic.sv
dv/common/sch_axi_mem_port.sv
dv/common/sch_card_mem.sv
dv/mem/sch_mem_ref_pkg.sv
dv/mem/sch_mem_rd_client.sv
dv/mem/sch_mem_wr_client.sv
dv/mem/tb_sch_mem.sv
