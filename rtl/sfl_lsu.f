+incdir+common
-F common/common.f
sfl_pkg.sv
-F agu/sfl_agu.f
-F dtlb/sfl_dtlb.f
-F lq/sfl_lq.f
-F sq/sfl_sq.f
-F sb/sfl_sb.f
-F dcache/sfl_dcache.f
-F mshr/sfl_mshr.f
-F amo/sfl_amo.f
-F mdp/sfl_mdp.f
-F cfg/sfl_cfg.f
top/sfl_lsu.sv
