-f rtl/top/sch_top.f
+incdir+rtl/include
+incdir+dv/perf
dv/perf/tb_perf_mem.sv
dv/perf/tb_perf_mem.cpp
dv/perf/tb_perf_main.cpp
dv/hash/sch_hash_ref_pkg.sv
dv/perf/tb_perf.sv
