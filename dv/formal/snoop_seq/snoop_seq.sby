[tasks]
match
bound
cover

[options]
match: mode prove
match: depth 4
bound: mode prove
cover: mode cover
cover: depth 40
vcd_sim on

[engines]
match: smtbmc bitwuzla
bound: abc pdr
cover: smtbmc boolector

[script]
match: read_slang -D FORMAL -D SNOOP_MATCH --top formal_snoop_seq sfl_pkg.sv sfl_oldest_pick.sv sfl_mshr_pkg.sv sfl_mshr_snoop.sv formal_snoop_seq.sv
bound: read_slang -D FORMAL --top formal_snoop_seq sfl_pkg.sv sfl_oldest_pick.sv sfl_mshr_pkg.sv sfl_mshr_snoop.sv formal_snoop_seq.sv
cover: read_slang -D FORMAL --top formal_snoop_seq sfl_pkg.sv sfl_oldest_pick.sv sfl_mshr_pkg.sv sfl_mshr_snoop.sv formal_snoop_seq.sv
prep -top formal_snoop_seq

[files]
../../../rtl/sfl_pkg.sv
../../../rtl/common/sfl_assert.svh
../../../rtl/common/sfl_oldest_pick.sv
../../../rtl/mshr/sfl_mshr_pkg.sv
../../../rtl/mshr/sfl_mshr_snoop.sv
formal_snoop_seq.sv
