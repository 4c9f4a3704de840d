sfl_sb_fwd.sv
sfl_sb.sv
