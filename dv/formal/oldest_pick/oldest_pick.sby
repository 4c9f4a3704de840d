[tasks]
entries4
entries6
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
entries4: read_slang -D FORMAL -G N=4 --top formal_oldest_pick sfl_pkg.sv sfl_lq_age.sv formal_lq_queue.sv sfl_oldest_pick.sv formal_oldest_pick.sv
entries6: read_slang -D FORMAL -G N=6 --top formal_oldest_pick sfl_pkg.sv sfl_lq_age.sv formal_lq_queue.sv sfl_oldest_pick.sv formal_oldest_pick.sv
cover: read_slang -D FORMAL -G N=6 --top formal_oldest_pick sfl_pkg.sv sfl_lq_age.sv formal_lq_queue.sv sfl_oldest_pick.sv formal_oldest_pick.sv
entries8: read_slang -D FORMAL -G N=8 --top formal_oldest_pick sfl_pkg.sv sfl_lq_age.sv formal_lq_queue.sv sfl_oldest_pick.sv formal_oldest_pick.sv
prep -top formal_oldest_pick

[files]
../../../rtl/sfl_pkg.sv
../../../rtl/lq/sfl_lq_age.sv
../common/formal_lq_queue.sv
../../../rtl/common/sfl_oldest_pick.sv
../../../rtl/common/sfl_assert.svh
formal_oldest_pick.sv
