+incdir+../tb
../tb/sfl_tb_perf_probe.sv
../tb/sfl_lsu_if.sv
../tb/sfl_tb_pkg.sv
../tb/sfl_tb_ideal_lsu.sv
../tb/sfl_tb_top.sv
