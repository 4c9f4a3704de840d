-F ../../../rtl/common/common.f
-F ../../../rtl/common/macros/macros_sim.f
tb_common.sv
