[tasks]
prove
pdr
cover
prove_partner: partner
cover_partner: partner

[options]
prove: mode prove
prove: depth 2
pdr: mode prove
cover: mode cover
cover: depth 22
prove_partner: mode prove
prove_partner: depth 6
cover_partner: mode cover
cover_partner: depth 22
vcd_sim on

[engines]
prove: smtbmc bitwuzla
pdr: abc pdr
cover: smtbmc boolector
prove_partner: smtbmc bitwuzla
cover_partner: smtbmc boolector

[script]
# The partner tasks put line 1 in way 2, which shares the data macro groups
# of line 0 in way 0
~partner: read_slang -D FORMAL --top formal_write_bound --blackboxed-module sfl_ram_1p sfl_pkg.sv fakeram_256x64.sv fakeregfile_64x64.sv sfl_ram_1p.sv sfl_rf_1r1w.sv sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv sfl_dcache_tag_copy.sv sfl_dcache_victim.sv sfl_dcache_load_yield.sv sfl_dcache_accept_port.sv sfl_dcache_state.sv sfl_dcache_data.sv sfl_dcache_coh.sv sfl_dcache_load_pipe.sv sfl_dcache.sv formal_write_bound.sv
partner: read_slang -D FORMAL -G SECOND_WAY=2 --top formal_write_bound --blackboxed-module sfl_ram_1p sfl_pkg.sv fakeram_256x64.sv fakeregfile_64x64.sv sfl_ram_1p.sv sfl_rf_1r1w.sv sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv sfl_dcache_tag_copy.sv sfl_dcache_victim.sv sfl_dcache_load_yield.sv sfl_dcache_accept_port.sv sfl_dcache_state.sv sfl_dcache_data.sv sfl_dcache_coh.sv sfl_dcache_load_pipe.sv sfl_dcache.sv formal_write_bound.sv
cutpoint -blackbox
prep -top formal_write_bound
# Remove the state and tag flops of the sets that no request names, which
# keep their reset value
flatten
opt -keepdc

[files]
../../../rtl/sfl_pkg.sv
../../../rtl/common/macros/fakeram_256x64.sv
../../../rtl/common/macros/fakeregfile_64x64.sv
../../../rtl/common/sfl_ram_1p.sv
../../../rtl/common/sfl_rf_1r1w.sv
../../../rtl/common/sfl_bit_pick.sv
../../../rtl/common/sfl_bit_pick_from.sv
../../../rtl/common/sfl_onehot_encode.sv
../../../rtl/common/sfl_assert.svh
../../../rtl/dcache/sfl_dcache_tag_copy.sv
../../../rtl/dcache/sfl_dcache_victim.sv
../../../rtl/dcache/sfl_dcache_load_yield.sv
../../../rtl/dcache/sfl_dcache_accept_port.sv
../../../rtl/dcache/sfl_dcache_state.sv
../../../rtl/dcache/sfl_dcache_data.sv
../../../rtl/dcache/sfl_dcache_coh.sv
../../../rtl/dcache/sfl_dcache_load_pipe.sv
../../../rtl/dcache/sfl_dcache.sv
formal_write_bound.sv
