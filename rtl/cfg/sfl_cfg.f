sfl_cfg.sv
