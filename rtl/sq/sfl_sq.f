sfl_sq_pkg.sv
sfl_sq_fwd.sv
sfl_sq_pick.sv
sfl_sq_head.sv
sfl_sq.sv
