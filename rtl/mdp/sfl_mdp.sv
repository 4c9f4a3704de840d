// Store-set dependence predictor
module sfl_mdp
  import sfl_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  lsu_cfg_t                            active_cfg_i,
  input  logic          [DISPATCH_W-1:0]      disp_valid_i,
  input  dispatch_uop_t [DISPATCH_W-1:0]      disp_uop_i,
  output mdp_dep_t      [DISPATCH_W-1:0]      dep_o,
  input  logic                                train_valid_i,
  input  vaddr_t                              train_load_pc_i,
  input  vaddr_t                              train_store_pc_i
);

  // The predictor is not built yet, so no load is held behind a predicted store
  assign dep_o = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, active_cfg_i, disp_valid_i, disp_uop_i,
                           train_valid_i, train_load_pc_i, train_store_pc_i};

endmodule
