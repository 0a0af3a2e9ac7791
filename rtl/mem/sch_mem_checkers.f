rtl/mem/sch_mem_checker.sv
