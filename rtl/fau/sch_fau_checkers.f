rtl/fau/sch_fau_alloc_checker.sv
rtl/fau/sch_fau_checker.sv
rtl/fau/sch_fau_ctl_checker.sv
rtl/fau/sch_fau_queue_checker.sv
rtl/fau/sch_fau_dp_checker.sv
rtl/fau/sch_fau_move_checker.sv
rtl/fau/sch_fau_front_checker.sv
rtl/fau/sch_fau_host_checker.sv
rtl/fau/sch_fau_eng_checker.sv
rtl/common/sch_fifo_checker.sv
rtl/fau/sch_fau_order_checker.sv
