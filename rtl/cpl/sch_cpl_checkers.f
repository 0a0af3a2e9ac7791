rtl/cpl/sch_cpl_checker.sv
rtl/common/sch_fifo_checker.sv
