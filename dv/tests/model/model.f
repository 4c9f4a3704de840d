-F ../../../rtl/common/macros/macros_sim.f
-F ../../../rtl/sfl_lsu.f
../../tb/sfl_tb_perf_probe.sv
../../tb/sfl_tb_snoop_probe.sv
