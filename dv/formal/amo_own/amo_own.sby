[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 14

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top formal_amo_own sfl_pkg.sv sfl_amo_alu.sv sfl_amo.sv formal_amo_own.sv
prep -top formal_amo_own

[files]
../../../rtl/sfl_pkg.sv
../../../rtl/amo/sfl_amo_alu.sv
../../../rtl/amo/sfl_amo.sv
../../../rtl/common/sfl_assert.svh
formal_amo_own.sv
