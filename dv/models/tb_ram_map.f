rtl/common/sch_ram_1r1w.v
dv/common/sch_dv_pkg.sv
dv/models/tb_ram_map_shape.sv
dv/models/tb_ram_map.sv
