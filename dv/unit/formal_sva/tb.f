+incdir+../common
-F ../../../rtl/common/common.f
-F ../../../rtl/common/macros/macros_sim.f
../../../rtl/sfl_pkg.sv
../../../rtl/lq/sfl_lq_pkg.sv
../../../rtl/lq/sfl_lq_age.sv
../../../rtl/lq/sfl_lq_replay.sv
../../../rtl/cfg/sfl_cfg.sv
-F ../../../rtl/sq/sfl_sq.f
-F ../../../rtl/sb/sfl_sb.f
-F ../../../rtl/amo/sfl_amo.f
-F ../../../rtl/dcache/sfl_dcache.f
../../formal/fifo/formal_fifo.sv
../../formal/rr_arb/formal_rr_arb.sv
../../formal/common/formal_lq_queue.sv
../../formal/oldest_pick/formal_oldest_pick.sv
../../formal/cfg_apply/formal_cfg_apply.sv
../../formal/sq_drain/formal_sq_drain.sv
../../formal/bit_pick/formal_bit_pick.sv
../../formal/lq_replay/formal_lq_replay.sv
../../formal/sb_drain/formal_sb_drain.sv
../../formal/amo_own/formal_amo_own.sv
../../formal/cache_own/formal_cache_own.sv
tb_formal_sva.sv
