sfl_sb_drain.sv
sfl_sb_fwd.sv
sfl_sb.sv
