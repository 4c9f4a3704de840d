-F ../../../rtl/common/macros/macros_sim.f
-F ../../../rtl/sfl_lsu.f
+incdir+../../tb
../../tb/sfl_lsu_if.sv
../../tb/sfl_tb_pkg.sv
../../tb/sfl_tb_ideal_lsu.sv
../../tb/sfl_tb_top.sv
-GNUM_HARTS=4
