-F ../../../rtl/common/common.f
../../../rtl/sfl_pkg.sv
-F ../../../rtl/mshr/sfl_mshr.f
formal_snoop_mshr.sv
