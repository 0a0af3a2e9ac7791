+incdir+rtl/include
+incdir+dv/top
dv/common/sch_dv_pkg.sv
dv/common/sch_axi_mem_port.sv
dv/common/sch_card_mem.sv
dv/common/sch_elastic.sv
dv/top/sch_top_ref_pkg.sv
dv/top/sch_top_host.sv
dv/top/sch_top_reg.sv
dv/top/tb_top.sv
