// Reset from X of the dependence predictor netlist
`timescale 1ns / 1ps

module tb_reset_sfl_mdp;

  `define SFL_GATE_CHECK_CYCLES 650
  `include "sfl_gate_reset.svh"

  localparam int unsigned SLOTS = 3;
  localparam int unsigned SSIT_ENTRIES = 1024;
  localparam int unsigned LFST_ENTRIES = 64;
  localparam logic [3:0] MOP_LOAD = 4'd0;
  localparam logic [3:0] MOP_STORE = 4'd1;

  // Field positions of dispatch_uop_t and mdp_dep_t in sfl_pkg, because
  // Icarus does not read the package. The widths are checked at time zero.
  localparam int unsigned UOP_W = 111;
  localparam int unsigned UOP_SQ_PTR = 64;
  localparam int unsigned UOP_LQ_PTR = 71;
  localparam int unsigned UOP_MTYPE = 98;
  localparam int unsigned UOP_ROB = 102;
  localparam int unsigned DEP_W = 14;
  localparam int unsigned DEP_LQ_IDX = 7;

  // Phases of the stimulus, in check cycles after reset
  localparam int LOOKUP_START = 0;
  localparam int TRAIN_START = 343;
  localparam int TRAIN_CYCLES = 4;
  localparam int TRAINED_START = TRAIN_START + LFST_ENTRIES * TRAIN_CYCLES;
  localparam int PAIR_START = TRAINED_START + 23;
  localparam int PAIRS = 8;

  logic [      SLOTS-1:0] disp_valid;
  logic [SLOTS*UOP_W-1:0] disp_uop;
  logic                   train_valid;
  logic [           63:0] train_load_pc;
  logic [           63:0] train_store_pc;

  logic [      SLOTS-1:0] plan_valid            [CHECK_CYCLES];
  logic [SLOTS*UOP_W-1:0] plan_uop              [CHECK_CYCLES];
  logic                   plan_train            [CHECK_CYCLES];
  logic [           63:0] plan_train_load       [CHECK_CYCLES];
  logic [           63:0] plan_train_store      [CHECK_CYCLES];
  logic [      SLOTS-1:0] expect_dep            [CHECK_CYCLES];
  logic [SLOTS*DEP_W-1:0] expect_dep_fields     [CHECK_CYCLES];
  int                     wrong_predictions = 0;

  // Drive the plan of the current check cycle, and idle inputs before it
  assign disp_valid     = (check_cycle >= 0) ? plan_valid[check_cycle] : '0;
  assign disp_uop       = (check_cycle >= 0) ? plan_uop[check_cycle] : 'x;
  assign train_valid    = (check_cycle >= 0) ? plan_train[check_cycle] : 1'b0;
  assign train_load_pc  = (check_cycle >= 0) ? plan_train_load[check_cycle] : 'x;
  assign train_store_pc = (check_cycle >= 0) ? plan_train_store[check_cycle] : 'x;

  // Hold the events and the kill idle, the configuration at zero and every
  // field of a micro-op that the predictor does not read at X
  sfl_mdp_netlist dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .active_cfg_i    ('0),
    .disp_valid_i    (disp_valid),
    .disp_uop_i      (disp_uop),
    .dep_o           (),
    .kill_valid_i    (1'b0),
    .kill_i          ('x),
    .sq_addr_evt_i   ('0),
    .sq_drain_evt_i  ('0),
    .train_valid_i   (train_valid),
    .train_load_pc_i (train_load_pc),
    .train_store_pc_i(train_store_pc)
  );

  // The PC of SSIT entry index, with the upper index half zero
  function automatic logic [63:0] entry_pc(input int index);
    return 64'(index) << 1;
  endfunction

  function automatic logic [UOP_W-1:0] uop(input logic [3:0] mtype, input int index,
                                           input int lq_idx, input int sq_idx);
    logic [UOP_W-1:0] value = 'x;
    value[UOP_ROB+:9]    = 9'(lq_idx);
    value[UOP_MTYPE+:4]  = mtype;
    value[UOP_LQ_PTR+:7] = 7'(lq_idx);
    value[UOP_SQ_PTR+:7] = 7'(sq_idx);
    value[63:0]          = entry_pc(index);
    return value;
  endfunction

  // Place one op in a slot of a plan cycle
  task automatic place(input int cycle, input int slot, input logic [3:0] mtype, input int index,
                       input int lq_idx, input int sq_idx);
    plan_valid[cycle][slot] = 1'b1;
    plan_uop[cycle][slot*UOP_W+:UOP_W] = uop(mtype, index, lq_idx, sq_idx);
  endtask

  // Expect a dependence on a store one cycle after the load's dispatch
  task automatic expect_store(input int cycle, input int slot, input int lq_idx, input int sq_idx);
    expect_dep[cycle+1][slot] = 1'b1;
    expect_dep_fields[cycle+1][slot*DEP_W+:DEP_W] = {1'b1, 6'(lq_idx), 7'(sq_idx)};
  endtask

  initial begin
    int cycle;

    if (($bits(dut.disp_uop_i) != SLOTS * UOP_W) || ($bits(dut.dep_o) != SLOTS * DEP_W)) begin
      $display("gate: the netlist ports are %0d and %0d bits wide, the bench expects %0d and %0d",
               $bits(dut.disp_uop_i), $bits(dut.dep_o), SLOTS * UOP_W, SLOTS * DEP_W);
      $display("TEST FAILED");
      $finish;
    end

    // Start with every cycle idle and no dependence expected
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      plan_valid[cycle]        = '0;
      plan_uop[cycle]          = 'x;
      plan_train[cycle]        = 1'b0;
      plan_train_load[cycle]   = 'x;
      plan_train_store[cycle]  = 'x;
      expect_dep[cycle]        = '0;
      expect_dep_fields[cycle] = 'x;
    end

    // Look up every SSIT entry once, three loads a cycle, before any training
    for (int index = 0; index < SSIT_ENTRIES; index++) begin
      place(LOOKUP_START + index / SLOTS, index % SLOTS, MOP_LOAD, index, index % 64, 0);
    end

    // Train one pair per LFST entry: store entry set, load entry set plus 512
    for (int set = 0; set < LFST_ENTRIES; set++) begin
      plan_train[TRAIN_START+set*TRAIN_CYCLES]       = 1'b1;
      plan_train_load[TRAIN_START+set*TRAIN_CYCLES]  = entry_pc(SSIT_ENTRIES / 2 + set);
      plan_train_store[TRAIN_START+set*TRAIN_CYCLES] = entry_pc(set);
    end

    // Look up every trained load, none of whose stores has been dispatched
    for (int set = 0; set < LFST_ENTRIES; set++) begin
      place(TRAINED_START + set / SLOTS, set % SLOTS, MOP_LOAD, SSIT_ENTRIES / 2 + set, set, 0);
    end

    // Dispatch a store with its load in the same group, then the load again
    for (int set = 0; set < PAIRS; set++) begin
      cycle = PAIR_START + set * 3;
      place(cycle, 0, MOP_STORE, set, 0, set + 1);
      place(cycle, 1, MOP_LOAD, SSIT_ENTRIES / 2 + set, 2 * set, set + 2);
      expect_store(cycle, 1, 2 * set, set + 1);
      place(cycle + 1, 0, MOP_LOAD, SSIT_ENTRIES / 2 + set, 2 * set + 1, set + 2);
      expect_store(cycle + 1, 0, 2 * set + 1, set + 1);
    end
  end

  // Check the valid bits of dep_o against the plan, and the whole prediction
  // where a dependence is expected
  function automatic int check_controls(input int cycle);
    int          unknown = 0;
    logic [63:0] valid_bits;
    valid_bits = lead_bits(dut.dep_o, SLOTS, DEP_W);
    unknown += check_control("dep_o.valid", valid_bits, cycle);
    if ((unknown == 0) && (valid_bits[SLOTS-1:0] != expect_dep[cycle])) begin
      $display("gate: cycle %0d dep_o valid bits are %b, expected %b", cycle,
               valid_bits[SLOTS-1:0], expect_dep[cycle]);
      unknown++;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (expect_dep[cycle][slot] && (dut.dep_o[slot*DEP_W+:DEP_W] !== expect_dep_fields[cycle][slot*DEP_W+:DEP_W]))
      begin
        $display("gate: cycle %0d dep_o[%0d] is %h, expected %h", cycle, slot,
                 dut.dep_o[slot*DEP_W+:DEP_W], expect_dep_fields[cycle][slot*DEP_W+:DEP_W]);
        unknown++;
      end
    end
    if (unknown != 0) wrong_predictions++;
    if (cycle == TRAIN_START)
      $display("gate: cycle %0d, lookups of all %0d SSIT entries checked", cycle, SSIT_ENTRIES);
    if (cycle == TRAINED_START) $display("gate: cycle %0d, %0d pairs trained", cycle, LFST_ENTRIES);
    if (cycle == PAIR_START)
      $display("gate: cycle %0d, lookups of %0d trained loads checked", cycle, LFST_ENTRIES);
    return unknown;
  endfunction

  // Report the data outputs and the predictions
  task automatic report_outputs();
    report_data("dep_o", dut.dep_o, $bits(dut.dep_o), "a valid bit", |lead_bits(
                dut.dep_o, SLOTS, DEP_W));
    $display("gate: %0d store-load pairs dispatched, wrong or unknown predictions in %0d cycles",
             PAIRS, wrong_predictions);
  endtask

endmodule
