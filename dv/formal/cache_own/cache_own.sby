[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 10
cover: mode cover
cover: depth 10
# Write traces by simulation from the witness, because asking the solver for
# every array value takes minutes
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top formal_cache_own --blackboxed-module sfl_ram_1p sfl_pkg.sv fakeram_256x64.sv fakeregfile_64x64.sv sfl_ram_1p.sv sfl_rf_1r1w.sv sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv sfl_dcache_tag_copy.sv sfl_dcache_victim.sv sfl_dcache_load_yield.sv sfl_dcache_accept_port.sv sfl_dcache_state.sv sfl_dcache_data.sv sfl_dcache_coh.sv sfl_dcache_load_pipe.sv sfl_dcache.sv formal_cache_own.sv
cutpoint -blackbox
prep -top formal_cache_own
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
formal_cache_own.sv
