+incdir+../common
-F ../../formal/snoop_bound/snoop_bound.f
tb_formal_sva_snoop.sv
