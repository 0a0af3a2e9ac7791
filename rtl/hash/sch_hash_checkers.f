rtl/hash/sch_hash_checker.sv
