sfl_sb_pkg.sv
sfl_sb_drain.sv
sfl_sb_fwd.sv
sfl_sb_stage.sv
sfl_sb_own.sv
sfl_sb.sv
