-f rtl/top/sch_top.f
+incdir+rtl/include
+incdir+dv/perf
dv/common/sch_dv_pkg.sv
dv/common/sch_axi_mem_port.sv
dv/common/sch_card_mem.sv
dv/hash/sch_hash_ref_pkg.sv
dv/top/sch_top_ref_pkg.sv
dv/top/sch_top_reg.sv
dv/perf/tb_perf.sv
