-f rtl/hash/sch_hash.f
-f rtl/hash/sch_hash_checkers.f
dv/common/sch_dv_pkg.sv
dv/hash/sch_hash_ref_pkg.sv
dv/hash/tb_hash.sv
