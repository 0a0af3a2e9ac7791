-f dv/fau/tb_fau.f
dv/fau/tb_fau_small.sv
