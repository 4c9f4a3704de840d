-F ../../../rtl/common/common.f
-F ../../../rtl/common/macros/macros_sim.f
../../../rtl/sfl_pkg.sv
-F ../../../rtl/dcache/sfl_dcache.f
formal_write_bound.sv
