rtl/common/sch_fifo_checker.sv
rtl/bfs/sch_bfs_checker.sv
rtl/cmp/sch_cmp_checker.sv
rtl/cpl/sch_cpl_checker.sv
rtl/ctx/sch_ctx_checker.sv
rtl/fau/sch_fau_alloc_checker.sv
rtl/fau/sch_fau_checker.sv
rtl/fau/sch_fau_ctl_checker.sv
rtl/fau/sch_fau_queue_checker.sv
rtl/fau/sch_fau_dp_checker.sv
rtl/fau/sch_fau_move_checker.sv
rtl/fau/sch_fau_eng_checker.sv
rtl/fau/sch_fau_front_checker.sv
rtl/fau/sch_fau_host_checker.sv
rtl/fau/sch_fau_order_checker.sv
rtl/hash/sch_hash_checker.sv
rtl/mem/sch_mem_checker.sv
rtl/mov/sch_mov_checker.sv
rtl/qm/sch_qm_checker.sv
rtl/reg/sch_reg_checker.sv
