-f rtl/bfs/sch_bfs.f
-f rtl/bfs/sch_bfs_checkers.f
dv/common/sch_dv_pkg.sv
dv/bfs/tb_bfs.sv
