[tasks]
entries4
entries8
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
entries4: read_slang -D FORMAL -G N=4 --top formal_lq_replay sfl_pkg.sv sfl_lq_pkg.sv sfl_bit_pick.sv sfl_oldest_pick.sv sfl_lq_age.sv formal_lq_queue.sv sfl_lq_replay.sv formal_lq_replay.sv
entries8: read_slang -D FORMAL -G N=8 --top formal_lq_replay sfl_pkg.sv sfl_lq_pkg.sv sfl_bit_pick.sv sfl_oldest_pick.sv sfl_lq_age.sv formal_lq_queue.sv sfl_lq_replay.sv formal_lq_replay.sv
cover: read_slang -D FORMAL -G N=8 --top formal_lq_replay sfl_pkg.sv sfl_lq_pkg.sv sfl_bit_pick.sv sfl_oldest_pick.sv sfl_lq_age.sv formal_lq_queue.sv sfl_lq_replay.sv formal_lq_replay.sv
prep -top formal_lq_replay

[files]
../../../rtl/sfl_pkg.sv
../../../rtl/lq/sfl_lq_pkg.sv
../../../rtl/common/sfl_bit_pick.sv
../../../rtl/common/sfl_oldest_pick.sv
../../../rtl/common/sfl_assert.svh
../../../rtl/lq/sfl_lq_age.sv
../common/formal_lq_queue.sv
../../../rtl/lq/sfl_lq_replay.sv
formal_lq_replay.sv
