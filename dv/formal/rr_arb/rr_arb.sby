[tasks]
ports4
ports5
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
ports4: read_slang -D FORMAL -G N=4 --top formal_rr_arb sfl_rr_arb.sv formal_rr_arb.sv
ports5: read_slang -D FORMAL -G N=5 --top formal_rr_arb sfl_rr_arb.sv formal_rr_arb.sv
cover: read_slang -D FORMAL -G N=5 --top formal_rr_arb sfl_rr_arb.sv formal_rr_arb.sv
prep -top formal_rr_arb

[files]
../../../rtl/common/sfl_rr_arb.sv
../../../rtl/common/sfl_assert.svh
formal_rr_arb.sv
