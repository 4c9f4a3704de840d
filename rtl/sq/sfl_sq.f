sfl_sq_fwd.sv
sfl_sq.sv
