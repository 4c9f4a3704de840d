sfl_lq_pkg.sv
sfl_lq_age.sv
sfl_lq_entry.sv
sfl_lq_st_cam.sv
sfl_lq_lost_cam.sv
sfl_lq_viol.sv
sfl_lq_replay.sv
sfl_lq_route.sv
sfl_lq_retire.sv
sfl_lq_order.sv
sfl_lq.sv
