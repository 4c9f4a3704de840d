sfl_lsu_port_cover.sv
sfl_lsu_corner_cover.sv
sfl_lq_cover.sv
sfl_dcache_cover.sv
sfl_amo_cover.sv
