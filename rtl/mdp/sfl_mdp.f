sfl_mdp.sv
