+incdir+../common
+incdir+../../../rtl/common
-F ../../../rtl/common/common.f
../../../rtl/sfl_pkg.sv
-F ../../../rtl/common/macros/macros_sim.f
-F ../../../rtl/mdp/sfl_mdp.f
../common/tb_unit_pkg.sv
mdp_model.sv
tb_mdp.sv
