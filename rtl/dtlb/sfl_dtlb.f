sfl_dtlb_pmp.sv
sfl_dtlb_pma.sv
sfl_dtlb_phys.sv
sfl_dtlb_span.sv
sfl_dtlb_array.sv
sfl_dtlb_walk.sv
sfl_dtlb.sv
