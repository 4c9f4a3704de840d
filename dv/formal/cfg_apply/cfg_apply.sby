[tasks]
prove
ways
cover

[options]
prove: mode prove
ways: mode bmc
ways: depth 16
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
ways: smtbmc boolector
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D CFG_WAYS_KEPT --top formal_cfg_apply sfl_pkg.sv sfl_fifo.sv sfl_bit_pick.sv sfl_onehot_encode.sv sfl_cfg.sv formal_cfg_apply.sv
~prove: read_slang -D FORMAL --top formal_cfg_apply sfl_pkg.sv sfl_fifo.sv sfl_bit_pick.sv sfl_onehot_encode.sv sfl_cfg.sv formal_cfg_apply.sv
prep -top formal_cfg_apply

[files]
../../../rtl/sfl_pkg.sv
../../../rtl/common/sfl_fifo.sv
../../../rtl/common/sfl_bit_pick.sv
../../../rtl/common/sfl_onehot_encode.sv
../../../rtl/cfg/sfl_cfg.sv
../../../rtl/common/sfl_assert.svh
formal_cfg_apply.sv
