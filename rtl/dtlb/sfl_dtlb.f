sfl_dtlb_pmp.sv
sfl_dtlb_pma.sv
sfl_dtlb.sv
