+incdir+../common
-F ../../../rtl/common/common.f
../../../rtl/sfl_pkg.sv
-F ../../../rtl/common/macros/macros_sim.f
-F ../../../rtl/lq/sfl_lq.f
../common/tb_unit_pkg.sv
lq_model.sv
tb_lq.sv
