rtl/cpl/sch_cpl_checker.sv
