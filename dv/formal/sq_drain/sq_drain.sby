[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top formal_sq_drain sfl_pkg.sv sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv sfl_lane_rotate.sv sfl_fifo.sv sfl_sq_pkg.sv sfl_sq_fwd.sv sfl_sq_pick.sv sfl_sq_head.sv sfl_sq.sv formal_sq_drain.sv
prep -top formal_sq_drain

[files]
../../../rtl/sfl_pkg.sv
../../../rtl/common/sfl_bit_pick.sv
../../../rtl/common/sfl_bit_pick_from.sv
../../../rtl/common/sfl_onehot_encode.sv
../../../rtl/common/sfl_lane_rotate.sv
../../../rtl/common/sfl_fifo.sv
../../../rtl/common/sfl_assert.svh
../../../rtl/sq/sfl_sq_pkg.sv
../../../rtl/sq/sfl_sq_fwd.sv
../../../rtl/sq/sfl_sq_pick.sv
../../../rtl/sq/sfl_sq_head.sv
../../../rtl/sq/sfl_sq.sv
formal_sq_drain.sv
