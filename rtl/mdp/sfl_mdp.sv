// Store-set dependence predictor
module sfl_mdp
  import sfl_pkg::*;
#(
  parameter int unsigned CLEAR_PERIOD = MDP_CLEAR_PERIOD
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  lsu_cfg_t                       active_cfg_i,
  input  logic          [DISPATCH_W-1:0] disp_valid_i,
  input  dispatch_uop_t [DISPATCH_W-1:0] disp_uop_i,
  output mdp_dep_t      [DISPATCH_W-1:0] dep_o,
  input  logic                           kill_valid_i,
  input  kill_t                          kill_i,
  input  sq_event_t                      sq_addr_evt_i,
  input  sq_event_t                      sq_drain_evt_i,
  input  logic                           train_valid_i,
  input  vaddr_t                         train_load_pc_i,
  input  vaddr_t                         train_store_pc_i
);

  `include "sfl_assert.svh"

  localparam int unsigned RowW = $clog2(SSIT_ROWS);
  localparam int unsigned ColW = $clog2(SSIT_ROW_ENTRIES);
  localparam int unsigned RowBits = SSIT_ROW_ENTRIES * SSID_W;
  localparam int unsigned ClearW = $clog2(CLEAR_PERIOD);
  localparam int unsigned WaitW = 2;

  // Training borrows the read ports of slots 1 and 2, which dispatch leaves
  // idle first because the valid slots form a prefix.
  localparam int unsigned TrainLoadPort = 1;
  localparam int unsigned TrainStorePort = 2;
  localparam logic [WaitW-1:0] TrainWaitLimit = WaitW'(3);

  typedef logic [RowW-1:0] row_t;
  typedef logic [ColW-1:0] col_t;
  typedef logic [RowBits-1:0] row_data_t;

  // Position of an SSIT entry: macro row and field within the row
  typedef struct packed {
    row_t row;
    col_t col;
  } ssit_pos_t;

  typedef struct packed {
    logic     valid;
    sq_ptr_t  store;
    rob_idx_t rob;
  } lfst_entry_t;

  // Lookup of one dispatch slot, registered with its macro read
  typedef struct packed {
    logic     lookup;
    logic     is_load;
    logic     entry_valid;
    col_t     col;
    lq_idx_t  lq_idx;
    sq_ptr_t  sq_ptr;
    rob_idx_t rob;
  } slot_t;

  typedef enum logic [1:0] {
    TRAIN_IDLE,
    TRAIN_READ,
    TRAIN_MERGE,
    TRAIN_WRITE_STORE
  } train_state_e;

  // Only PC[20:1] take part in the index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ssit_idx_t ssit_index(vaddr_t pc);
    return pc[SSIT_IDX_W:1] ^ pc[2*SSIT_IDX_W:SSIT_IDX_W+1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ssid_t field_of(row_data_t data, col_t col);
    return data[col*SSID_W+:SSID_W];
  endfunction

  function automatic row_data_t field_mask(col_t col);
    return row_data_t'({SSID_W{1'b1}}) << (col * SSID_W);
  endfunction

  function automatic logic kill_covers(logic valid, kill_t kill, rob_idx_t rob);
    return valid && (rob_older(kill.rob, rob) || (kill.inclusive && (rob == kill.rob)));
  endfunction

  function automatic logic uses_ssit(mop_type_e mtype);
    return mtype inside {MOP_LOAD, MOP_STORE, MOP_CBO};
  endfunction

  logic disabled;

  assign disabled = active_cfg_i.mdp_disable;

  // Configuration fields used elsewhere
  logic unused_cfg;
  assign unused_cfg = ^{active_cfg_i.model, active_cfg_i.fwd_disable, active_cfg_i.lq_limit,
                        active_cfg_i.sq_limit, active_cfg_i.mshr_limit, active_cfg_i.way_enable};

  // ---------------------------------------------------------------------------
  // Periodic clear
  // ---------------------------------------------------------------------------
  logic [ClearW-1:0] clear_count_q;
  logic              clear_now;

  assign clear_now = (clear_count_q == ClearW'(CLEAR_PERIOD - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_count_q <= '0;
    end else if (clear_now) begin
      clear_count_q <= '0;
    end else begin
      clear_count_q <= clear_count_q + ClearW'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Training control
  // ---------------------------------------------------------------------------
  train_state_e                  train_state_q;
  train_state_e                  train_state_d;
  ssit_pos_t                     train_load_q;
  ssit_pos_t                     train_store_q;
  logic         [   WaitW-1:0]   train_wait_q;
  ssid_t                         train_target_q;
  ssid_t                         train_target_d;
  logic                          train_read;
  logic                          train_cancel;

  // Macro ports and the valid bits
  logic         [DISPATCH_W-1:0] rf_read;
  row_t         [DISPATCH_W-1:0] rf_read_row;
  row_data_t    [DISPATCH_W-1:0] rf_read_data;
  logic                          rf_write;
  row_t                          rf_write_row;
  row_data_t                     rf_write_data;
  row_data_t                     rf_write_mask;
  logic         [SSIT_ENTRIES-1:0] ssit_valid_q;
  logic         [SSIT_ENTRIES-1:0] ssit_valid_d;

  assign train_read = (train_state_q == TRAIN_READ) &&
      (!disp_valid_i[TrainLoadPort] || (train_wait_q == TrainWaitLimit));
  assign train_cancel = clear_now || disabled;

  // ---------------------------------------------------------------------------
  // Lookup, first cycle: SSIT read
  // ---------------------------------------------------------------------------
  ssit_pos_t [DISPATCH_W-1:0] slot_index;
  logic      [DISPATCH_W-1:0] slot_lookup;
  slot_t     [DISPATCH_W-1:0] slot_d;
  slot_t     [DISPATCH_W-1:0] slot_q;

  always_comb begin
    for (int k = 0; k < DISPATCH_W; k++) begin
      slot_index[k]  = ssit_pos_t'(ssit_index(disp_uop_i[k].pc));
      slot_lookup[k] = disp_valid_i[k] && uses_ssit(disp_uop_i[k].mtype) && !disabled &&
          !(train_read && (k >= TrainLoadPort));
      slot_d[k] = '{
          lookup: slot_lookup[k],
          is_load: (disp_uop_i[k].mtype == MOP_LOAD),
          entry_valid: ssit_valid_q[ssit_idx_t'(slot_index[k])],
          col: slot_index[k].col,
          lq_idx: disp_uop_i[k].lq_ptr.idx,
          sq_ptr: disp_uop_i[k].sq_ptr,
          rob: disp_uop_i[k].rob
      };
      rf_read[k] = slot_lookup[k];
      rf_read_row[k] = slot_index[k].row;
    end

    // Training reads the load's row on port 1 and the store's row on port 2
    if (train_read) begin
      rf_read[TrainLoadPort]      = 1'b1;
      rf_read_row[TrainLoadPort]  = train_load_q.row;
      rf_read[TrainStorePort]     = 1'b1;
      rf_read_row[TrainStorePort] = train_store_q.row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  // One register-file copy per dispatch slot, every write to all three
  for (genvar k = 0; k < DISPATCH_W; k++) begin : g_copy
    sfl_rf_1r1w #(
      .DEPTH(SSIT_ROWS),
      .WIDTH(RowBits)
    ) u_ssit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rf_read[k]),
      .raddr_i(rf_read_row[k]),
      .rdata_o(rf_read_data[k]),
      .we_i   (rf_write),
      .waddr_i(rf_write_row),
      .wdata_i(rf_write_data),
      .wmask_i(rf_write_mask)
    );
  end

  // ---------------------------------------------------------------------------
  // Lookup, second cycle: LFST and the dependence
  // ---------------------------------------------------------------------------
  lfst_entry_t [LFST_ENTRIES-1:0] lfst_q;
  lfst_entry_t [LFST_ENTRIES-1:0] lfst_d;
  logic        [LFST_ENTRIES-1:0] lfst_drop;
  logic        [LFST_ENTRIES-1:0] lfst_addr_match;
  logic        [LFST_ENTRIES-1:0] lfst_drain_match;
  ssid_t       [  DISPATCH_W-1:0] slot_ssid;
  logic        [  DISPATCH_W-1:0] slot_hit;
  logic        [  DISPATCH_W-1:0] slot_killed;
  logic        [LFST_ENTRIES-1:0] lfst_live_match;

  // Drop stores whose address is known, that left the SQ or that a kill covers
  always_comb begin
    for (int s = 0; s < LFST_ENTRIES; s++) begin
      lfst_addr_match[s] = sq_addr_evt_i.valid && (sq_addr_evt_i.sq_ptr == lfst_q[s].store);
      lfst_drain_match[s] = sq_drain_evt_i.valid && (sq_drain_evt_i.sq_ptr == lfst_q[s].store);
      lfst_drop[s] = lfst_addr_match[s] || lfst_drain_match[s] ||
          kill_covers(kill_valid_i, kill_i, lfst_q[s].rob);
    end
  end

  always_comb begin
    for (int k = 0; k < DISPATCH_W; k++) begin
      slot_ssid[k]   = field_of(rf_read_data[k], slot_q[k].col);
      slot_hit[k]    = slot_q[k].lookup && slot_q[k].entry_valid;
      slot_killed[k] = kill_covers(kill_valid_i, kill_i, slot_q[k].rob);
    end
  end

  // Walk the group in program order: an earlier store of the set comes before the LFST
  always_comb begin
    for (int k = 0; k < DISPATCH_W; k++) begin
      logic    dep_valid;
      sq_ptr_t dep_store;
      dep_valid = lfst_q[slot_ssid[k]].valid && !lfst_drop[slot_ssid[k]];
      dep_store = lfst_q[slot_ssid[k]].store;
      for (int j = 0; j < k; j++) begin
        if (slot_hit[j] && !slot_q[j].is_load && (slot_ssid[j] == slot_ssid[k])) begin
          dep_valid = 1'b1;
          dep_store = slot_q[j].sq_ptr;
        end
      end
      dep_o[k] = '{
          valid: dep_valid && slot_hit[k] && slot_q[k].is_load && !slot_killed[k],
          lq_idx: slot_q[k].lq_idx,
          store: dep_store
      };
    end
  end

  // Record the last store of each set
  always_comb begin
    for (int s = 0; s < LFST_ENTRIES; s++) begin
      lfst_d[s] = lfst_q[s];
      if (lfst_drop[s]) begin
        lfst_d[s].valid = 1'b0;
      end
    end
    for (int k = 0; k < DISPATCH_W; k++) begin
      if (slot_hit[k] && !slot_q[k].is_load && !slot_killed[k]) begin
        lfst_d[slot_ssid[k]] = '{valid: 1'b1, store: slot_q[k].sq_ptr, rob: slot_q[k].rob};
      end
    end
    if (disabled) begin
      for (int s = 0; s < LFST_ENTRIES; s++) begin
        lfst_d[s].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfst_q <= '0;
    end else begin
      lfst_q <= lfst_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Training: read both entries, merge, write one or two rows
  // ---------------------------------------------------------------------------
  logic  load_valid;
  logic  store_valid;
  ssid_t load_ssid;
  ssid_t store_ssid;
  logic  same_entry;
  logic  same_row;
  logic  write_load;
  logic  write_store;

  assign load_valid  = ssit_valid_q[ssit_idx_t'(train_load_q)];
  assign store_valid = ssit_valid_q[ssit_idx_t'(train_store_q)];
  assign load_ssid   = field_of(rf_read_data[TrainLoadPort], train_load_q.col);
  assign store_ssid  = field_of(rf_read_data[TrainStorePort], train_store_q.col);
  assign same_entry  = (train_load_q == train_store_q);
  assign same_row    = (train_load_q.row == train_store_q.row);

  // Pick the set both PCs end up in
  always_comb begin
    unique case ({load_valid, store_valid})
      2'b00:   train_target_d = ssid_t'(ssit_idx_t'(train_store_q));
      2'b10:   train_target_d = load_ssid;
      2'b01:   train_target_d = store_ssid;
      default: train_target_d = (load_ssid < store_ssid) ? load_ssid : store_ssid;
    endcase
  end

  assign write_load  = !load_valid || (load_ssid != train_target_d);
  assign write_store = !same_entry && (!store_valid || (store_ssid != train_target_d));

  always_comb begin
    train_state_d = train_state_q;
    rf_write      = 1'b0;
    rf_write_row  = train_load_q.row;
    rf_write_data = {SSIT_ROW_ENTRIES{train_target_d}};
    rf_write_mask = '0;
    ssit_valid_d  = ssit_valid_q;

    unique case (train_state_q)
      TRAIN_IDLE: begin
        if (train_valid_i) begin
          train_state_d = TRAIN_READ;
        end
      end
      TRAIN_READ: begin
        if (train_read) begin
          train_state_d = TRAIN_MERGE;
        end
      end
      TRAIN_MERGE: begin
        // Write the load's row, with the store's entry if it shares the row
        if (write_load) begin
          rf_write = 1'b1;
          rf_write_mask = field_mask(train_load_q.col);
          ssit_valid_d[ssit_idx_t'(train_load_q)] = 1'b1;
          if (write_store && same_row) begin
            rf_write_mask = rf_write_mask | field_mask(train_store_q.col);
            ssit_valid_d[ssit_idx_t'(train_store_q)] = 1'b1;
          end
        end else if (write_store) begin
          rf_write = 1'b1;
          rf_write_row = train_store_q.row;
          rf_write_mask = field_mask(train_store_q.col);
          ssit_valid_d[ssit_idx_t'(train_store_q)] = 1'b1;
        end
        train_state_d = (write_load && write_store && !same_row) ? TRAIN_WRITE_STORE : TRAIN_IDLE;
      end
      TRAIN_WRITE_STORE: begin
        rf_write = 1'b1;
        rf_write_row = train_store_q.row;
        rf_write_data = {SSIT_ROW_ENTRIES{train_target_q}};
        rf_write_mask = field_mask(train_store_q.col);
        ssit_valid_d[ssit_idx_t'(train_store_q)] = 1'b1;
        train_state_d = TRAIN_IDLE;
      end
      default: train_state_d = TRAIN_IDLE;
    endcase

    // A clear or the disable bit drops the training and empties the table
    if (train_cancel) begin
      train_state_d = TRAIN_IDLE;
      rf_write      = 1'b0;
      ssit_valid_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_state_q  <= TRAIN_IDLE;
      train_load_q   <= '0;
      train_store_q  <= '0;
      train_wait_q   <= '0;
      train_target_q <= '0;
      ssit_valid_q   <= '0;
    end else begin
      train_state_q <= train_state_d;
      ssit_valid_q  <= ssit_valid_d;
      if ((train_state_q == TRAIN_IDLE) && train_valid_i) begin
        train_load_q  <= ssit_pos_t'(ssit_index(train_load_pc_i));
        train_store_q <= ssit_pos_t'(ssit_index(train_store_pc_i));
        train_wait_q  <= '0;
      end else if ((train_state_q == TRAIN_READ) && (train_wait_q != TrainWaitLimit)) begin
        train_wait_q <= train_wait_q + WaitW'(1);
      end
      if (train_state_q == TRAIN_MERGE) begin
        train_target_q <= train_target_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `SFL_ASSERT_INIT(a_period_range, (CLEAR_PERIOD >= 2) && (CLEAR_PERIOD <= (1 << ClearW)))
  `SFL_ASSERT_INIT(a_slots_for_training, DISPATCH_W > TrainStorePort)
  `SFL_ASSERT_INIT(a_row_shape, (SSIT_ROWS * SSIT_ROW_ENTRIES) == SSIT_ENTRIES)

  for (genvar k = 0; k < DISPATCH_W; k++) begin : g_checks
    `SFL_ASSERT(a_dep_older, dep_o[k].valid |-> sq_ptr_older(dep_o[k].store, slot_q[k].sq_ptr))
    `SFL_ASSERT(a_dep_load_only, dep_o[k].valid |-> slot_q[k].lookup && slot_q[k].is_load)
  end

  `SFL_ASSERT(a_train_ports_free, train_read |-> !slot_lookup[TrainLoadPort] &&
                                                 !slot_lookup[TrainStorePort])
  `SFL_ASSERT(a_train_bounded, (train_state_q == TRAIN_READ) && (train_wait_q == TrainWaitLimit)
                               |=> (train_state_q != TRAIN_READ))
  `SFL_ASSERT(a_disabled_empty, disabled |=> (ssit_valid_q == '0))
  always_comb begin
    for (int s = 0; s < LFST_ENTRIES; s++) begin
      lfst_live_match[s] = lfst_q[s].valid && lfst_addr_match[s];
    end
  end

  `SFL_ASSERT_ONEHOT0(a_addr_match_onehot0, lfst_live_match)
  `SFL_ASSERT_KNOWN(a_state_known, {train_state_q, dep_o})
  `SFL_COVER(c_train_steals_slots, train_read && disp_valid_i[TrainLoadPort])
  `SFL_COVER(c_train_two_writes, train_state_q == TRAIN_WRITE_STORE)
  `SFL_COVER(c_group_store_load, dep_o[1].valid && slot_hit[0] && !slot_q[0].is_load)
  `SFL_COVER(c_periodic_clear, clear_now && (ssit_valid_q != '0))

endmodule
