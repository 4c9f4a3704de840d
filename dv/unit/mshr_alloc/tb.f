+incdir+../common
+incdir+../../../rtl/common
-F ../../../rtl/common/common.f
../../../rtl/sfl_pkg.sv
-F ../../../rtl/common/macros/macros_sim.f
../../../rtl/mshr/sfl_mshr_pkg.sv
../../../rtl/mshr/sfl_mshr_alloc.sv
../../../rtl/mshr/sfl_mshr_table.sv
../common/tb_unit_pkg.sv
tb_mshr_alloc.sv
