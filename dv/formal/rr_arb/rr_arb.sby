[tasks]
ports4
ports5

[options]
mode prove

[engines]
abc pdr

[script]
ports4: read_slang -D FORMAL -G N=4 --top formal_rr_arb sfl_rr_arb.sv formal_rr_arb.sv
ports5: read_slang -D FORMAL -G N=5 --top formal_rr_arb sfl_rr_arb.sv formal_rr_arb.sv
prep -top formal_rr_arb

[files]
../../../rtl/common/sfl_rr_arb.sv
../../../rtl/common/sfl_assert.svh
formal_rr_arb.sv
