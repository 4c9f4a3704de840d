+incdir+../common
+incdir+../../../rtl/common
-F ../../../rtl/common/common.f
../../../rtl/sfl_pkg.sv
-F ../../../rtl/common/macros/macros_sim.f
-F ../../../rtl/sb/sfl_sb.f
../common/tb_unit_pkg.sv
sb_model.sv
tb_sb.sv
