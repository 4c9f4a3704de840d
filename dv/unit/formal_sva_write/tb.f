+incdir+../common
-F ../../formal/write_bound/write_bound.f
tb_formal_sva_write.sv
