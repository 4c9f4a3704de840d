sfl_mshr_pkg.sv
sfl_mshr_alloc.sv
sfl_mshr_table.sv
sfl_mshr_victim.sv
sfl_mshr_wb.sv
sfl_mshr_l2_req.sv
sfl_mshr_fill.sv
sfl_mshr_snoop.sv
sfl_mshr.sv
