// Atomics, reservations and cache-block operations
module sfl_amo
  import sfl_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  lsu_cfg_t                      active_cfg_i,
  input  logic                          kill_valid_i,
  input  kill_t                         kill_i,
  input  logic                          head_valid_i,
  input  amo_head_t                     head_i,
  output logic                          head_done_o,
  input  logic                          sb_empty_i,
  output logic                          amo_done_valid_o,
  output amo_done_t                     amo_done_o,
  output logic                          coh_req_valid_o,
  input  logic                          coh_req_ready_i,
  output coh_req_t                      coh_req_o,
  input  logic                          coh_rsp_valid_i,
  input  coh_rsp_t                      coh_rsp_i,
  input  logic                          release_space_i,
  output logic                          miss_valid_o,
  output miss_req_t                     miss_req_o,
  input  miss_rsp_t                     miss_rsp_i,
  input  mshr_event_t                   fill_done_i,
  input  logic                          fill_error_i,
  input  line_event_t  [LOAD_PIPES-1:0] line_lost_i,
  input  logic                          word_wr_ready_i,
  output drain_word_t                   word_wr_o,
  input  logic                          cbo_valid_i,
  input  cbo_req_t                      cbo_i,
  output logic                          cbo_done_o,
  output line_event_t                   busy_line_o,
  output logic                          lock_o
);

  `include "sfl_assert.svh"

  localparam int unsigned WindowW = $clog2(RESV_WINDOW + 1);
  localparam int unsigned HoldW = $clog2(RESV_SNOOP_HOLD + 1);
  localparam int unsigned LockMax = 12;
  localparam int unsigned LockW = $clog2(LockMax + 1);
  localparam logic [WindowW-1:0] WindowStart = WindowW'(RESV_WINDOW);
  localparam logic [HoldW-1:0] HoldLimit = HoldW'(RESV_SNOOP_HOLD);

  typedef enum logic [3:0] {
    AMO_IDLE       = 4'd0,
    AMO_LOOKUP     = 4'd1,
    AMO_READ       = 4'd2,
    AMO_MISS       = 4'd3,
    AMO_FILL       = 4'd4,
    AMO_EXEC       = 4'd5,
    AMO_WRITE      = 4'd6,
    AMO_DONE       = 4'd7,
    CBO_LOOKUP     = 4'd8,
    CBO_LOOKUP_RSP = 4'd9,
    CBO_EVICT      = 4'd10,
    CBO_EVICT_RSP  = 4'd11,
    CBO_DONE       = 4'd12,
    CBO_GAP        = 4'd13
  } amo_state_e;

  function automatic logic kill_covers(rob_idx_t rob);
    return kill_valid_i &&
        (rob_older(kill_i.rob, rob) || (kill_i.inclusive && (rob == kill_i.rob)));
  endfunction

  amo_state_e               state_q;
  amo_state_e               state_d;

  // Operation in progress
  line_addr_t               head_line;
  logic                     head_reserved;
  logic                     head_start;
  logic                     head_fault_new;
  logic                     head_fault_free;
  logic                     coh_rsp_mine;
  logic                     owned_found;
  logic                     read_ok;
  logic                     read_fail;
  logic                     fill_mine;
  logic                     word_fire;
  way_t                     way_q;
  mshr_id_t                 mshr_q;
  mesi_e                    found_state_q;
  xdata_t                   word_q;
  xdata_t                   old_value;
  xdata_t                   new_word;
  xdata_t                   new_word_q;

  // Result to the core
  logic                     done_free_q;
  amo_done_t                result_q;

  // Fault already reported for the head, waiting for its kill or commit
  logic                     reported_q;
  rob_idx_t                 reported_rob_q;

  // Line lock between read and write
  logic                     lock_q;
  logic       [  LockW-1:0] lock_age_q;

  // Reservation
  logic                     resv_valid_q;
  line_addr_t               resv_line_q;
  logic       [WindowW-1:0] resv_window_q;
  logic                     resv_snooped_q;
  logic       [  HoldW-1:0] resv_hold_q;
  logic                     resv_holds;
  logic                     resv_lost;
  logic                     head_lost;
  logic                     resv_set;
  logic                     sc_started;
  logic                     resv_clear;
  logic                     lr_killed;
  mem_model_e               model_q;

  // CBO in progress
  logic                     cbo_presented_q;
  logic                     cbo_evict_go;

  assign head_line = head_i.pa[PA_W-1:LINE_OFF_W];
  // A reservation that has let a held snoop go no longer counts for an SC
  assign head_reserved = resv_valid_q && (resv_line_q == head_line) &&
      !(resv_snooped_q && (resv_hold_q == HoldLimit));

  // Start a head operation once the store buffer is empty, or report its fault.
  // A fault is not reported for a head that the kill of this cycle covers,
  // because the report would name a killed op in the cycle after the kill.
  assign head_start = head_valid_i && !head_i.fault.valid && head_i.committed && sb_empty_i;
  assign head_fault_new = head_valid_i && head_i.fault.valid && !kill_covers(head_i.rob) &&
      !(reported_q && (reported_rob_q == head_i.rob));
  assign head_fault_free = head_valid_i && head_i.fault.valid && head_i.committed && reported_q
      && (reported_rob_q == head_i.rob);

  // Classify the coherence answer
  assign coh_rsp_mine = coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_AMO);
  assign owned_found = coh_rsp_i.hit && (coh_rsp_i.state inside {MESI_E, MESI_M});
  assign read_ok = coh_rsp_mine && !coh_rsp_i.retry && owned_found &&
      ((head_i.mtype != MOP_SC) || head_reserved);
  assign read_fail = coh_rsp_mine && !coh_rsp_i.retry && !read_ok && (head_i.mtype == MOP_SC);
  assign fill_mine = fill_done_i.valid && (fill_done_i.mshr_id == mshr_q);
  assign word_fire = word_wr_o.valid && word_wr_ready_i;

  // Wait for release space before dropping a line, and for an open
  // reservation window on it
  assign cbo_evict_go = cbo_presented_q ||
      (release_space_i && !(resv_holds && (resv_line_q == cbo_i.line)));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      AMO_IDLE: begin
        if (head_fault_new) begin
          state_d = AMO_DONE;
        end else if (head_start && (head_i.mtype == MOP_SC) && !head_reserved) begin
          state_d = AMO_DONE;
        end else if (head_start) begin
          state_d = AMO_LOOKUP;
        end else if (cbo_valid_i) begin
          state_d = (cbo_i.op == CBO_CLEAN) ? CBO_LOOKUP : CBO_EVICT;
        end
      end
      AMO_LOOKUP: begin
        if (coh_req_ready_i) begin
          state_d = AMO_READ;
        end
      end
      AMO_READ: begin
        if (coh_rsp_mine) begin
          if (coh_rsp_i.retry) begin
            state_d = AMO_LOOKUP;
          end else if (read_ok) begin
            state_d = AMO_EXEC;
          end else if (read_fail) begin
            state_d = AMO_DONE;
          end else begin
            state_d = AMO_MISS;
          end
        end
      end
      AMO_MISS: begin
        if (miss_rsp_i.accepted) begin
          state_d = AMO_FILL;
        end
      end
      AMO_FILL: begin
        if (fill_mine) begin
          state_d = fill_error_i ? AMO_DONE : AMO_LOOKUP;
        end
      end
      AMO_EXEC: begin
        state_d = (head_i.mtype == MOP_LR) ? AMO_DONE : AMO_WRITE;
      end
      AMO_WRITE: begin
        if (word_fire) begin
          state_d = AMO_DONE;
        end
      end
      AMO_DONE: begin
        state_d = AMO_IDLE;
      end
      CBO_LOOKUP: begin
        if (coh_req_ready_i) begin
          state_d = CBO_LOOKUP_RSP;
        end
      end
      CBO_LOOKUP_RSP: begin
        if (coh_rsp_mine) begin
          state_d = (coh_rsp_i.hit && (coh_rsp_i.state == MESI_M)) ? CBO_EVICT : CBO_DONE;
        end
      end
      CBO_EVICT: begin
        if (coh_req_valid_o && coh_req_ready_i) begin
          state_d = CBO_EVICT_RSP;
        end
      end
      CBO_EVICT_RSP: begin
        if (coh_rsp_mine) begin
          state_d = coh_rsp_i.retry ? CBO_EVICT : CBO_DONE;
        end
      end
      // The store buffer drops the CBO in the cycle after the answer
      CBO_DONE: begin
        state_d = CBO_GAP;
      end
      CBO_GAP: begin
        state_d = AMO_IDLE;
      end
      default: begin
        state_d = AMO_IDLE;
      end
    endcase
  end

  // Drive the coherence port
  always_comb begin
    coh_req_valid_o = 1'b0;
    coh_req_o       = '0;
    unique case (state_q)
      AMO_LOOKUP: begin
        coh_req_valid_o = 1'b1;
        coh_req_o.op    = COH_ATOMIC;
        coh_req_o.line  = head_line;
      end
      CBO_LOOKUP: begin
        coh_req_valid_o = 1'b1;
        coh_req_o.op    = COH_LOOKUP;
        coh_req_o.line  = cbo_i.line;
      end
      CBO_EVICT: begin
        coh_req_valid_o = cbo_evict_go;
        coh_req_o.op    = COH_EVICT;
        coh_req_o.line  = cbo_i.line;
      end
      default: begin
        coh_req_valid_o = 1'b0;
      end
    endcase
    coh_req_o.set = coh_req_o.line[SET_W-1:0];
  end

  // Ask the MSHRs for ownership of the line
  assign miss_valid_o           = state_q == AMO_MISS;
  assign miss_req_o.kind        = MISS_OWN;
  assign miss_req_o.line        = head_line;
  assign miss_req_o.have_shared = found_state_q == MESI_S;
  assign miss_req_o.way         = way_q;

  // Compute the old value and the new word
  sfl_amo_alu u_alu (
    .mtype_i  (head_i.mtype),
    .op_i     (head_i.amo_op),
    .size_i   (head_i.size),
    .upper_i  (head_i.pa[WORD_OFF_W-1]),
    .word_i   (word_q),
    .operand_i(head_i.data),
    .old_o    (old_value),
    .word_o   (new_word)
  );

  // Write the new word through the array write port
  always_ff @(posedge clk_i) begin
    if (state_q == AMO_EXEC) begin
      new_word_q <= new_word;
    end
  end

  always_comb begin
    word_wr_o       = '0;
    word_wr_o.valid = state_q == AMO_WRITE;
    word_wr_o.line  = head_line;
    word_wr_o.way   = way_q;
    word_wr_o.word  = head_i.pa[LINE_OFF_W-1:WORD_OFF_W];
    word_wr_o.last  = 1'b1;
    word_wr_o.data  = new_word_q;
    word_wr_o.mask  = '1;
  end

  // Hold the state of one operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= AMO_IDLE;
      way_q           <= '0;
      mshr_q          <= '0;
      found_state_q   <= MESI_I;
      word_q          <= '0;
      done_free_q     <= 1'b0;
      result_q        <= '0;
      reported_q      <= 1'b0;
      reported_rob_q  <= '0;
      lock_q          <= 1'b0;
      lock_age_q      <= '0;
      cbo_presented_q <= 1'b0;
    end else begin
      state_q <= state_d;

      // Capture the line's way, state and addressed word
      if ((state_q == AMO_READ) && coh_rsp_mine) begin
        way_q         <= coh_rsp_i.way;
        found_state_q <= coh_rsp_i.hit ? coh_rsp_i.state : MESI_I;
        word_q        <= coh_rsp_i.data[32'(head_i.pa[LINE_OFF_W-1:WORD_OFF_W])*XLEN+:XLEN];
      end
      if ((state_q == AMO_MISS) && miss_rsp_i.accepted) begin
        mshr_q <= miss_rsp_i.mshr_id;
      end

      // Lock the line from the read of an AMO or SC until its write, and
      // from the read of an LR until its reservation takes over
      if ((state_q == AMO_LOOKUP) && coh_req_ready_i) begin
        lock_q <= 1'b1;
      end else if (word_fire || ((state_q == AMO_READ) && coh_rsp_mine && !read_ok)
                   || ((state_q == AMO_EXEC) && (head_i.mtype == MOP_LR))) begin
        lock_q <= 1'b0;
      end
      lock_age_q <= lock_q ? lock_age_q + LockW'(1) : '0;

      // Load the result. An AMO or SC that writes loads it in AMO_EXEC, so that
      // the array accept of its word write stays off the result register.
      if (((state_d == AMO_DONE) && !(state_q inside {AMO_DONE, AMO_WRITE}))
          || ((state_q == AMO_EXEC) && (head_i.mtype != MOP_LR))) begin
        result_q.rob <= head_i.rob;
        result_q.tval <= head_i.va;
        result_q.data <= '0;
        result_q.fault <= '0;
        done_free_q <= 1'b1;
        if (state_q == AMO_IDLE && head_fault_new) begin
          result_q.fault <= head_i.fault;
          done_free_q    <= head_i.committed;
        end else if (state_q == AMO_FILL) begin
          result_q.fault.valid <= 1'b1;
          result_q.fault.cause <= (head_i.mtype == MOP_LR) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
        end else if (head_i.mtype == MOP_SC) begin
          result_q.data <= XLEN'(state_q != AMO_EXEC);
        end else begin
          result_q.data <= old_value;
        end
      end

      // Remember a reported fault until the op is killed or committed
      if ((state_q == AMO_IDLE) && head_fault_new) begin
        reported_q     <= 1'b1;
        reported_rob_q <= head_i.rob;
      end else if (kill_covers(reported_rob_q) || head_done_o) begin
        reported_q <= 1'b0;
      end

      // Present a CBO eviction until it is taken
      if (coh_req_valid_o && coh_req_ready_i) begin
        cbo_presented_q <= 1'b0;
      end else if (state_q == CBO_EVICT && coh_req_valid_o) begin
        cbo_presented_q <= 1'b1;
      end
    end
  end

  // Report the result, and free the SQ entry unless an uncommitted fault
  // waits for its kill
  assign amo_done_valid_o = state_q == AMO_DONE;
  assign amo_done_o = result_q;
  assign head_done_o      = ((state_q == AMO_DONE) && done_free_q) ||
                            ((state_q == AMO_IDLE) && head_fault_free);
  assign cbo_done_o = state_q == CBO_DONE;

  // Set, hold and clear the reservation
  always_comb begin
    resv_lost = 1'b0;
    head_lost = 1'b0;
    for (int slot = 0; slot < LOAD_PIPES; slot++) begin
      if (line_lost_i[slot].valid && (line_lost_i[slot].line == resv_line_q)) begin
        resv_lost = 1'b1;
      end
      if (line_lost_i[slot].valid && (line_lost_i[slot].line == head_line)) begin
        head_lost = 1'b1;
      end
    end
  end

  // Drop the reservation on a kill only while its LR is still in the unit.
  // The LR performs after its commit and a committed op is never killed, so
  // a kill of younger ops leaves the reservation for the SC on the right path.
  assign lr_killed = (head_i.mtype == MOP_LR) && kill_covers(head_i.rob) &&
      ((state_q == AMO_EXEC) || ((state_q == AMO_DONE) && !result_q.fault.valid));

  // A clearing event in the cycle of an LR wins over the new reservation
  assign resv_clear = resv_lost || lr_killed || (active_cfg_i.model != model_q) ||
      ((state_q == AMO_DONE) && (head_i.mtype == MOP_SC) && !result_q.fault.valid);
  assign resv_set = (state_q == AMO_EXEC) && (head_i.mtype == MOP_LR) && !head_lost &&
      !lr_killed && (active_cfg_i.model == model_q);
  // Stop the snoop hold count once an SC has started on the reservation, so
  // that the SC succeeds while its line lock keeps the snoop waiting
  assign sc_started = (head_i.mtype == MOP_SC) &&
      (((state_q == AMO_IDLE) && head_start && head_reserved) ||
       (state_q inside {AMO_LOOKUP, AMO_READ, AMO_EXEC, AMO_WRITE}));
  assign resv_holds = resv_valid_q && (resv_window_q != '0) &&
      !(resv_snooped_q && (resv_hold_q >= HoldLimit));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q   <= 1'b0;
      resv_line_q    <= '0;
      resv_window_q  <= '0;
      resv_snooped_q <= 1'b0;
      resv_hold_q    <= '0;
      model_q        <= MODEL_RVWMO;
    end else begin
      model_q <= active_cfg_i.model;
      // Keep the snoop hold count when an LR sets the reservation again on
      // its own line, because a refused snoop would otherwise wait twice.
      if (resv_set) begin
        resv_valid_q  <= 1'b1;
        resv_line_q   <= head_line;
        resv_window_q <= WindowStart;
        if (!resv_valid_q || (resv_line_q != head_line)) begin
          resv_snooped_q <= 1'b0;
          resv_hold_q    <= '0;
        end
      end else if (resv_clear || ((state_q == AMO_EXEC) && (head_i.mtype == MOP_LR))) begin
        resv_valid_q  <= 1'b0;
        resv_window_q <= '0;
      end else begin
        if (resv_window_q != '0) begin
          resv_window_q <= resv_window_q - WindowW'(1);
        end

        // Count from the first snoop that the reservation refused
        if (coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_SNOOP) && coh_rsp_i.retry &&
            (coh_rsp_i.line == resv_line_q) && resv_holds) begin
          resv_snooped_q <= 1'b1;
        end
        if (resv_snooped_q && (resv_hold_q != HoldLimit) && !sc_started) begin
          resv_hold_q <= resv_hold_q + HoldW'(1);
        end
      end
    end
  end

  // Name the locked line, else the reserved line while it resists. Only the
  // lock holds a snoop whose hold budget is spent.
  assign lock_o = lock_q;

  always_comb begin
    busy_line_o = '0;
    if (lock_q) begin
      busy_line_o.valid = 1'b1;
      busy_line_o.line  = head_line;
    end else if (resv_holds) begin
      busy_line_o.valid = 1'b1;
      busy_line_o.line  = resv_line_q;
    end
  end

  // Fields that other units use
  logic unused_inputs;
  assign unused_inputs = ^{active_cfg_i.fwd_disable, active_cfg_i.mdp_disable,
                           active_cfg_i.lq_limit, active_cfg_i.sq_limit, active_cfg_i.mshr_limit,
                           active_cfg_i.way_enable, head_i.sq_ptr, coh_rsp_i.released,
                           coh_rsp_i.dirty};

  // Checks
  `SFL_ASSERT(a_lock_bound, lock_q |-> (32'(lock_age_q) < LockMax))
  `SFL_ASSERT(a_lock_at_head, lock_q |-> head_valid_i)
  `SFL_ASSERT(a_done_at_head, head_done_o |-> head_valid_i)
  `SFL_ASSERT(a_start_with_empty_sb, (state_q == AMO_LOOKUP) |-> sb_empty_i)
  `SFL_ASSERT(a_coh_request_stable,
              coh_req_valid_o && !coh_req_ready_i |=> coh_req_valid_o && $stable(coh_req_o))
  `SFL_ASSERT(a_write_owned_word, word_wr_o.valid |-> lock_q)
  `SFL_ASSERT(a_fill_after_accept, (state_q == AMO_MISS) && miss_rsp_i.accepted
              |-> !(fill_done_i.valid && (fill_done_i.mshr_id == miss_rsp_i.mshr_id)))
  `SFL_ASSERT(a_lr_lock_until_reserved,
              (state_q == AMO_EXEC) && (head_i.mtype == MOP_LR) |-> lock_q)
  `SFL_ASSERT(
      a_cbo_held,
      (state_q inside {CBO_LOOKUP, CBO_LOOKUP_RSP, CBO_EVICT, CBO_EVICT_RSP}) |-> cbo_valid_i)
  `SFL_ASSERT(a_sc_writes_reserved_line,
              (state_q == AMO_EXEC) && (head_i.mtype == MOP_SC) |-> (resv_line_q == head_line))
  `SFL_ASSERT(a_sc_reserved_at_exec,
              (state_q == AMO_EXEC) && (head_i.mtype == MOP_SC) |-> resv_valid_q)
  `SFL_ASSERT(a_locked_line_kept, lock_q && (state_q inside {AMO_EXEC, AMO_WRITE}) |-> !head_lost)
  `SFL_ASSERT_KNOWN(a_state_known, state_q)
  `SFL_ASSERT_KNOWN(a_outputs_known, {amo_done_valid_o, coh_req_valid_o, miss_valid_o,
                                      word_wr_o.valid, cbo_done_o, busy_line_o.valid})

endmodule
