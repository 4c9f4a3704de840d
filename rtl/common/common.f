+incdir+.
sfl_fifo.sv
sfl_rr_arb.sv
sfl_oldest_pick.sv
sfl_ram_1p.sv
sfl_rf_1r1w.sv
