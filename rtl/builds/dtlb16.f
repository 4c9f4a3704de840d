-F ../sfl_lsu.f
+define+SFL_DTLB_ENTRIES=16
