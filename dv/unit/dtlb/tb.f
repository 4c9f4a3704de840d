+incdir+../../../rtl/common
-F ../../../rtl/common/common.f
../../../rtl/sfl_pkg.sv
-F ../../../rtl/dtlb/sfl_dtlb.f
tb_dtlb.sv
