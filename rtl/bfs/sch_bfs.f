+incdir+rtl/include
+incdir+rtl/bfs
rtl/common/sch_ram_1r1w.v
rtl/common/sch_fifo.v
rtl/bfs/sch_bfs_index.v
rtl/bfs/sch_bfs_store.v
rtl/bfs/sch_bfs_land.v
rtl/bfs/sch_bfs_expand.v
rtl/bfs/sch_bfs_walk.v
rtl/bfs/sch_bfs.v
