rtl/mov/sch_mov_checker.sv
