+define+SNOOP_HOLDOFF
-F ../../../rtl/common/common.f
../../../rtl/sfl_pkg.sv
../../../rtl/mshr/sfl_mshr_pkg.sv
../../../rtl/mshr/sfl_mshr_snoop.sv
formal_snoop_seq.sv
