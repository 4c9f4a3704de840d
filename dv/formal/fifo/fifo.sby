[tasks]
depth2
depth3
depth4
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
depth2: read_slang -D FORMAL -G DEPTH=2 --top formal_fifo sfl_fifo.sv formal_fifo.sv
depth3: read_slang -D FORMAL -G DEPTH=3 --top formal_fifo sfl_fifo.sv formal_fifo.sv
cover: read_slang -D FORMAL -G DEPTH=3 --top formal_fifo sfl_fifo.sv formal_fifo.sv
depth4: read_slang -D FORMAL -G DEPTH=4 --top formal_fifo sfl_fifo.sv formal_fifo.sv
prep -top formal_fifo

[files]
../../../rtl/common/sfl_fifo.sv
../../../rtl/common/sfl_assert.svh
formal_fifo.sv
