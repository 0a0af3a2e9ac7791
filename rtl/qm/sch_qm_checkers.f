rtl/qm/sch_qm_checker.sv
