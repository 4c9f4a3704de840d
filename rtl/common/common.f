+incdir+.
sfl_fifo.sv
sfl_rr_arb.sv
sfl_oldest_pick.sv
sfl_ram_1p.sv
sfl_rf_1r1w.sv
sfl_bit_pick.sv
sfl_bit_pick_from.sv
sfl_onehot_encode.sv
sfl_lane_rotate.sv
