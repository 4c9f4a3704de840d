[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 12
cover: mode cover
cover: depth 13

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector

[script]
# Prove at 2 entries, which reach a second write of one byte and both lines
# written under TSO in step 10 and a finished entry in step 11. The buffer
# first drains after writes to both lines in step 12, so the cover task runs
# one step further.
read_slang -D FORMAL -D SFL_SB_DEPTH=2 --top formal_sb_drain sfl_pkg.sv sfl_sb_pkg.sv sfl_fifo.sv sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv sfl_sb_stage.sv sfl_sb_own.sv sfl_sb_drain.sv sfl_sb_fwd.sv sfl_sb.sv formal_sb_drain.sv
prep -top formal_sb_drain

[files]
../../../rtl/sfl_pkg.sv
../../../rtl/sb/sfl_sb_pkg.sv
../../../rtl/common/sfl_fifo.sv
../../../rtl/common/sfl_bit_pick.sv
../../../rtl/common/sfl_bit_pick_from.sv
../../../rtl/common/sfl_onehot_encode.sv
../../../rtl/sb/sfl_sb_stage.sv
../../../rtl/sb/sfl_sb_own.sv
../../../rtl/sb/sfl_sb_drain.sv
../../../rtl/sb/sfl_sb_fwd.sv
../../../rtl/sb/sfl_sb.sv
../../../rtl/common/sfl_assert.svh
formal_sb_drain.sv
