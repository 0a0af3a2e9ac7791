rtl/bfs/sch_bfs_checker.sv
rtl/common/sch_fifo_checker.sv
