-F ../sfl_lsu.f
+define+SFL_SB_DEPTH=4
