-F ../sfl_lsu.f
-GSQ_DEPTH=12
