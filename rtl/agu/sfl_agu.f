sfl_agu.sv
