+incdir+../common
+incdir+../../../rtl/common
-F ../../../rtl/common/common.f
../../../rtl/sfl_pkg.sv
-F ../../../rtl/dtlb/sfl_dtlb.f
../common/tb_unit_pkg.sv
tb_dtlb.sv
