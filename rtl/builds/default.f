-F ../sfl_lsu.f
