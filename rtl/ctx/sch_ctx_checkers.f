rtl/ctx/sch_ctx_checker.sv
rtl/common/sch_fifo_checker.sv
