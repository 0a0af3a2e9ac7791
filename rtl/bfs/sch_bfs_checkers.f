rtl/bfs/sch_bfs_checker.sv
