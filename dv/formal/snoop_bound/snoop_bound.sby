[tasks]
shared
alone
handshake
cover

[options]
shared: mode bmc
shared: depth 45
shared: skip 42
alone: mode bmc
alone: depth 45
alone: skip 42
handshake: mode bmc
handshake: depth 16
cover: mode cover
cover: depth 36
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
shared: read_slang -D FORMAL --top formal_snoop_mshr sfl_pkg.sv sfl_fifo.sv sfl_rr_arb.sv sfl_oldest_pick.sv sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv sfl_mshr_pkg.sv sfl_mshr_alloc.sv sfl_mshr_table.sv sfl_mshr_victim.sv sfl_mshr_wb.sv sfl_mshr_l2_req.sv sfl_mshr_fill.sv sfl_mshr_snoop.sv sfl_mshr.sv formal_snoop_mshr.sv
alone: read_slang -D FORMAL -G OTHER_CLIENTS=0 --top formal_snoop_mshr sfl_pkg.sv sfl_fifo.sv sfl_rr_arb.sv sfl_oldest_pick.sv sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv sfl_mshr_pkg.sv sfl_mshr_alloc.sv sfl_mshr_table.sv sfl_mshr_victim.sv sfl_mshr_wb.sv sfl_mshr_l2_req.sv sfl_mshr_fill.sv sfl_mshr_snoop.sv sfl_mshr.sv formal_snoop_mshr.sv
handshake: read_slang -D FORMAL -D SNOOP_HANDSHAKE --top formal_snoop_mshr sfl_pkg.sv sfl_fifo.sv sfl_rr_arb.sv sfl_oldest_pick.sv sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv sfl_mshr_pkg.sv sfl_mshr_alloc.sv sfl_mshr_table.sv sfl_mshr_victim.sv sfl_mshr_wb.sv sfl_mshr_l2_req.sv sfl_mshr_fill.sv sfl_mshr_snoop.sv sfl_mshr.sv formal_snoop_mshr.sv
cover: read_slang -D FORMAL --top formal_snoop_mshr sfl_pkg.sv sfl_fifo.sv sfl_rr_arb.sv sfl_oldest_pick.sv sfl_bit_pick.sv sfl_bit_pick_from.sv sfl_onehot_encode.sv sfl_mshr_pkg.sv sfl_mshr_alloc.sv sfl_mshr_table.sv sfl_mshr_victim.sv sfl_mshr_wb.sv sfl_mshr_l2_req.sv sfl_mshr_fill.sv sfl_mshr_snoop.sv sfl_mshr.sv formal_snoop_mshr.sv
prep -top formal_snoop_mshr

[files]
../../../rtl/sfl_pkg.sv
../../../rtl/common/sfl_assert.svh
../../../rtl/common/sfl_fifo.sv
../../../rtl/common/sfl_rr_arb.sv
../../../rtl/common/sfl_oldest_pick.sv
../../../rtl/common/sfl_bit_pick.sv
../../../rtl/common/sfl_bit_pick_from.sv
../../../rtl/common/sfl_onehot_encode.sv
../../../rtl/mshr/sfl_mshr_pkg.sv
../../../rtl/mshr/sfl_mshr_alloc.sv
../../../rtl/mshr/sfl_mshr_table.sv
../../../rtl/mshr/sfl_mshr_victim.sv
../../../rtl/mshr/sfl_mshr_wb.sv
../../../rtl/mshr/sfl_mshr_l2_req.sv
../../../rtl/mshr/sfl_mshr_fill.sv
../../../rtl/mshr/sfl_mshr_snoop.sv
../../../rtl/mshr/sfl_mshr.sv
formal_snoop_mshr.sv
