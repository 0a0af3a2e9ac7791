-f rtl/top/sch_top.f
-f rtl/top/sch_top_checkers.f
-f dv/top/tb_top_dv.f
