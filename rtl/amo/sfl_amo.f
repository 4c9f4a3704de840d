sfl_amo.sv
