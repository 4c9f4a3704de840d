[tasks]
bits12
bits16

[options]
mode prove

[engines]
abc pdr

[script]
bits12: read_slang -D FORMAL -G N=12 --top formal_bit_pick sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv formal_bit_pick.sv
bits16: read_slang -D FORMAL -G N=16 --top formal_bit_pick sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv formal_bit_pick.sv
prep -top formal_bit_pick

[files]
../../../rtl/common/sfl_bit_pick.sv
../../../rtl/common/sfl_bit_pick_from.sv
../../../rtl/common/sfl_onehot_encode.sv
../../../rtl/common/sfl_assert.svh
formal_bit_pick.sv
