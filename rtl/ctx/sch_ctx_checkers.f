rtl/ctx/sch_ctx_checker.sv
