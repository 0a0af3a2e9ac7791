+define+SCH_ASAP7_MACROS
-f dv/models/models.f
-f dv/models/tb_ram_map.f
