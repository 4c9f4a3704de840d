-F ../sfl_lsu.f
-GLQ_DEPTH=8
