rtl/cmp/sch_cmp_checker.sv
