-f rtl/fau/sch_fau.f
-f rtl/fau/sch_fau_checkers.f
-f rtl/mem/sch_mem.f
-f rtl/mem/sch_mem_checkers.f
+incdir+rtl/include
+incdir+dv/fau
dv/common/sch_dv_pkg.sv
dv/common/sch_axi_mem_port.sv
dv/common/sch_card_mem.sv
dv/common/sch_elastic.sv
dv/fau/sch_fau_dv_pkg.sv
dv/fau/tb_fau.sv
