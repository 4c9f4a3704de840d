sfl_amo_alu.sv
sfl_amo.sv
