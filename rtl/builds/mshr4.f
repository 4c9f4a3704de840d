-F ../sfl_lsu.f
-GMSHR_COUNT=4
