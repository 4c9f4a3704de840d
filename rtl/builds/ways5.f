-F ../sfl_lsu.f
-GNUM_WAYS=5
