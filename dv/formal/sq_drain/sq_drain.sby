[tasks]
prove_order
prove_events
cover

[options]
prove_order: mode prove
prove_events: mode prove
cover: mode cover
cover: depth 20

[engines]
# Turn off the anytime schedule that SymbiYosys asks for, because with one
# property it only restarts the search
prove_order: abc pdr -l
prove_events: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top formal_sq_drain sfl_pkg.sv sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv sfl_lane_rotate.sv sfl_fifo.sv sfl_sq_pkg.sv sfl_sq_fwd.sv sfl_sq_pick.sv sfl_sq_head.sv sfl_sq.sv formal_sq_drain.sv
prep -top formal_sq_drain
# Prove the hand-off order alone, because abc pdr shares its time between
# properties and keeps restarting the slow one
prove_order: chformal -assert -remove formal_sq_drain/c:* formal_sq_drain/order_check %d
prove_events: chformal -assert -remove formal_sq_drain/order_check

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
