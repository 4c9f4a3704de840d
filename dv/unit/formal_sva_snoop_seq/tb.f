+incdir+../common
-F ../../formal/snoop_seq/snoop_seq.f
tb_formal_sva_snoop_seq.sv
