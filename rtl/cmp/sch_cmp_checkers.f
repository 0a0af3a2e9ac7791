rtl/cmp/sch_cmp_checker.sv
rtl/common/sch_fifo_checker.sv
