rtl/reg/sch_reg_checker.sv
