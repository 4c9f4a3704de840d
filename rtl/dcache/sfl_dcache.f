sfl_dcache_tag_copy.sv
sfl_dcache_victim.sv
sfl_dcache_load_yield.sv
sfl_dcache_accept_port.sv
sfl_dcache_state.sv
sfl_dcache_data.sv
sfl_dcache_coh.sv
sfl_dcache_load_pipe.sv
sfl_dcache.sv
