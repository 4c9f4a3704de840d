-F ../../../rtl/common/common.f
../../../rtl/sfl_pkg.sv
../../../rtl/lq/sfl_lq_age.sv
../../../rtl/cfg/sfl_cfg.sv
../../formal/fifo/formal_fifo.sv
../../formal/rr_arb/formal_rr_arb.sv
../../formal/oldest_pick/formal_oldest_pick.sv
../../formal/cfg_apply/formal_cfg_apply.sv
tb_formal_sva.sv
