// Store queue hand-off to the store buffer
module formal_sq_drain
  import sfl_pkg::*;
#(
  parameter int unsigned SQ_DEPTH = 4,
  parameter int unsigned LQ_DEPTH = 16
) (
  input logic          clk_i,
  input logic          rst_ni,
  input logic    [1:0] disp_count_i,
  input logic          issue_valid_i,
  input sq_idx_t       issue_slot_i,
  input logic    [3:0] issue_word_i,
  input logic          data_valid_i,
  input sq_idx_t       data_slot_i,
  input logic    [7:0] data_i,
  input logic    [1:0] commit_count_i,
  input logic          kill_valid_i,
  input sq_idx_t       kill_slot_i,
  input logic          kill_inclusive_i,
  input logic          sb_write_ready_i
);

  localparam int unsigned CountW = $clog2(SQ_DEPTH + 1);

  // Slot pointers of the core: dispatch tail, commit point, expected drain
  sq_ptr_t tail_q;
  sq_ptr_t commit_q;
  sq_ptr_t drain_q;
  sq_ptr_t written_q;

  function automatic sq_ptr_t ptr_add(sq_ptr_t ptr, int unsigned amount);
    sq_ptr_t result;
    int unsigned sum;
    sum = 32'(ptr.idx) + amount;
    result = ptr;
    if (sum >= SQ_DEPTH) begin
      result.idx  = sq_idx_t'(sum - SQ_DEPTH);
      result.wrap = !ptr.wrap;
    end else begin
      result.idx = sq_idx_t'(sum);
    end
    return result;
  endfunction

  function automatic int unsigned ptr_distance(sq_ptr_t from, sq_ptr_t to);
    if (from.wrap == to.wrap) return 32'(to.idx) - 32'(from.idx);
    return 32'(to.idx) + SQ_DEPTH - 32'(from.idx);
  endfunction

  // Store of each slot as the core issued it
  logic          [  SQ_DEPTH-1:0]      addr_given_q;
  logic          [  SQ_DEPTH-1:0]      data_given_q;
  logic          [  SQ_DEPTH-1:0]      done_seen_q;
  logic          [  SQ_DEPTH-1:0][3:0] word_q;
  logic          [  SQ_DEPTH-1:0][7:0] value_q;

  // Ports of the SQ
  logic          [DISPATCH_W-1:0]      disp_valid;
  dispatch_uop_t [DISPATCH_W-1:0]      disp_uop;
  logic          [SQ_LIMIT_W-1:0]      sq_count;
  queue_info_t                         info;
  logic                                replay_valid;
  pipe_replay_t                        replay;
  pipe_e2_t      [  LOAD_PIPES:0]      e2;
  pipe_e3_t      [  LOAD_PIPES:0]      e3;
  pipe_e2_t                            issue_q;
  fwd_result_t   [LOAD_PIPES-1:0]      fwd;
  logic                                std_ready;
  store_data_t                         std;
  logic                                st_done_valid;
  store_done_t                         st_done;
  sq_event_t                           data_evt;
  sq_event_t                           addr_evt;
  sq_event_t                           drain_evt;
  sq_event_t                           order_block;
  logic                                commit_empty;
  logic                                sb_write_valid;
  sb_write_t                           sb_write;
  logic                                amo_head_valid;
  amo_head_t                           amo_head;
  vaddr_t                              pc_read;
  lsu_cfg_t                            active_cfg;

  always_comb begin
    active_cfg            = '0;
    active_cfg.model      = MODEL_RVWMO;
    active_cfg.lq_limit   = LQ_LIMIT_W'(LQ_DEPTH);
    active_cfg.sq_limit   = SQ_LIMIT_W'(SQ_DEPTH);
    active_cfg.mshr_limit = MSHR_LIMIT_W'(4);
    active_cfg.way_enable = '1;
  end

  // Dispatch aligned doubleword stores in slot order
  for (genvar s = 0; s < DISPATCH_W; s++) begin : g_slot
    sq_ptr_t ptr;
    assign ptr           = ptr_add(tail_q, s);
    assign disp_valid[s] = (32'(disp_count_i) > s);
    always_comb begin
      disp_uop[s]        = '0;
      disp_uop[s].rob    = '{wrap: ptr.wrap, idx: ROB_IDX_W'(ptr.idx)};
      disp_uop[s].mtype  = MOP_STORE;
      disp_uop[s].size   = SIZE_D;
      disp_uop[s].sq_ptr = ptr;
    end
  end

  // Pointer of a slot that lies between the commit point and the tail
  function automatic sq_ptr_t slot_ptr(sq_ptr_t tail, sq_idx_t slot);
    return '{wrap: (slot < tail.idx) ? tail.wrap : !tail.wrap, idx: slot};
  endfunction

  // Issue the address of one store: E2 now, E3 next cycle
  sq_ptr_t issue_ptr;
  sq_ptr_t data_ptr;
  paddr_t  issue_pa;

  assign issue_ptr = slot_ptr(tail_q, issue_slot_i);
  assign data_ptr  = slot_ptr(tail_q, data_slot_i);

  always_comb begin
    issue_pa = paddr_t'({issue_word_i, 3'b000});
    e2 = '0;
    if (issue_valid_i) begin
      e2[LOAD_PIPES].valid  = 1'b1;
      e2[LOAD_PIPES].rob    = '{wrap: issue_ptr.wrap, idx: ROB_IDX_W'(issue_slot_i)};
      e2[LOAD_PIPES].mtype  = MOP_STORE;
      e2[LOAD_PIPES].size   = SIZE_D;
      e2[LOAD_PIPES].sq_ptr = issue_ptr;
      e2[LOAD_PIPES].va     = vaddr_t'(issue_pa);
      e2[LOAD_PIPES].mask   = '1;
    end
    e3                       = '0;
    e3[LOAD_PIPES].req       = issue_q;
    e3[LOAD_PIPES].pa        = paddr_t'(issue_q.va);
    e3[LOAD_PIPES].cacheable = issue_q.valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else begin
      issue_q <= e2[LOAD_PIPES];
    end
  end

  // Kill from one live store on, or from the one after it
  sq_ptr_t kill_ptr;
  sq_ptr_t kill_first;
  kill_t   kill;

  assign kill_ptr   = slot_ptr(tail_q, kill_slot_i);
  assign kill_first = kill_inclusive_i ? kill_ptr : ptr_add(kill_ptr, 1);

  always_comb begin
    kill           = '0;
    kill.rob.wrap  = kill_ptr.wrap;
    kill.rob.idx   = ROB_IDX_W'(kill_slot_i);
    kill.inclusive = kill_inclusive_i;
  end

  assign std = '{sq_idx: data_slot_i, data: xdata_t'(data_i)};

  sfl_sq #(
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH)
  ) u_sq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .active_cfg_i    (active_cfg),
    .disp_valid_i    (disp_valid),
    .disp_uop_i      (disp_uop),
    .sq_count_o      (sq_count),
    .info_idx_i      ('0),
    .info_o          (info),
    .replay_valid_o  (replay_valid),
    .replay_o        (replay),
    .e2_i            (e2),
    .e3_i            (e3),
    .fwd_o           (fwd),
    .std_valid_i     (data_valid_i),
    .std_ready_o     (std_ready),
    .std_i           (std),
    .st_done_valid_o (st_done_valid),
    .st_done_o       (st_done),
    .commit_count_i  (commit_count_i),
    .kill_valid_i    (kill_valid_i),
    .kill_i          (kill),
    .walk_done_i     ('0),
    .data_evt_o      (data_evt),
    .addr_evt_o      (addr_evt),
    .drain_evt_o     (drain_evt),
    .order_block_o   (order_block),
    .commit_empty_o  (commit_empty),
    .sb_empty_i      (1'b1),
    .sb_write_valid_o(sb_write_valid),
    .sb_write_ready_i(sb_write_ready_i),
    .sb_write_o      (sb_write),
    .amo_head_valid_o(amo_head_valid),
    .amo_head_o      (amo_head),
    .amo_head_done_i (1'b0),
    .pc_read_idx_i   ('0),
    .pc_read_o       (pc_read)
  );

  // Occupancy seen by the core and the stores it may commit
  logic    [CountW-1:0] live_count;
  logic    [CountW-1:0] committable;
  logic                 data_fire;
  logic                 write_fire;
  logic                 oldest_committed;
  sq_idx_t              written_slot;
  sq_idx_t              commit_slot_0;
  sq_idx_t              commit_slot_1;
  sq_idx_t              done_slot;

  assign live_count       = CountW'(ptr_distance(written_q, tail_q));
  assign data_fire        = data_valid_i && std_ready;
  assign write_fire       = sb_write_valid && sb_write_ready_i;
  assign written_slot     = written_q.idx;
  assign oldest_committed = (written_q != commit_q);
  assign commit_slot_0    = commit_q.idx;
  assign commit_slot_1    = ptr_add(commit_q, 1).idx;

  always_comb begin
    committable = '0;
    if (commit_q != tail_q && done_seen_q[commit_slot_0] && data_given_q[commit_slot_0]) begin
      committable = 1;
      if (ptr_add(
              commit_q, 1
          ) != tail_q && done_seen_q[commit_slot_1] && data_given_q[commit_slot_1]) begin
        committable = 2;
      end
    end
  end

  // Track dispatch, issue, data, completion, commit and the hand-off
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q       <= '0;
      commit_q     <= '0;
      drain_q      <= '0;
      written_q    <= '0;
      addr_given_q <= '0;
      data_given_q <= '0;
      done_seen_q  <= '0;
      word_q       <= '0;
      value_q      <= '0;
    end else begin
      tail_q   <= kill_valid_i ? kill_first : ptr_add(tail_q, 32'(disp_count_i));
      commit_q <= ptr_add(commit_q, 32'(commit_count_i));
      for (int unsigned s = 0; s < DISPATCH_W; s++) begin
        if (s < 32'(disp_count_i)) begin
          addr_given_q[ptr_add(tail_q, s).idx] <= 1'b0;
          data_given_q[ptr_add(tail_q, s).idx] <= 1'b0;
          done_seen_q[ptr_add(tail_q, s).idx]  <= 1'b0;
        end
      end
      if (issue_valid_i) begin
        addr_given_q[issue_slot_i] <= 1'b1;
        word_q[issue_slot_i]       <= issue_word_i;
      end
      if (data_fire) begin
        data_given_q[data_slot_i] <= 1'b1;
        value_q[data_slot_i]      <= data_i;
      end
      if (st_done_valid) begin
        done_seen_q[done_slot] <= 1'b1;
      end
      if (write_fire) begin
        written_q <= ptr_add(written_q, 1);
      end
      if (drain_evt.valid) begin
        drain_q <= ptr_add(drain_q, 1);
      end
    end
  end

  // Dispatch is closed in the first cycle after reset
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Offsets from the commit point, which bound the live stores
  int unsigned uncommitted;
  int unsigned issue_offset;
  int unsigned data_offset;
  int unsigned done_offset;
  int unsigned kill_offset;
  int unsigned kill_first_offset;
  sq_ptr_t     done_ptr;

  assign done_slot = st_done.rob.idx[$bits(sq_idx_t)-1:0];
  assign done_ptr  = '{wrap: st_done.rob.wrap, idx: done_slot};

  always_comb begin
    uncommitted       = ptr_distance(commit_q, tail_q);
    issue_offset      = ptr_distance(commit_q, issue_ptr);
    data_offset       = ptr_distance(commit_q, data_ptr);
    done_offset       = ptr_distance(commit_q, done_ptr);
    kill_offset       = ptr_distance(commit_q, kill_ptr);
    kill_first_offset = ptr_distance(commit_q, kill_first);
  end

  // Dispatch is closed in a kill cycle and the cycle after it
  logic kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
    end else begin
      kill_q <= kill_valid_i;
    end
  end

  // Inputs the core may present
  logic issue_allowed;
  logic data_allowed;
  logic kill_allowed;

  assign issue_allowed = !issue_valid_i || (32'(issue_slot_i) < SQ_DEPTH &&
                         issue_offset < uncommitted && !addr_given_q[issue_slot_i] &&
                         !replay_valid);
  assign data_allowed = !data_valid_i || (32'(data_slot_i) < SQ_DEPTH &&
                        data_offset < uncommitted && !data_given_q[data_slot_i]);
  assign kill_allowed = !kill_valid_i || (32'(kill_slot_i) < SQ_DEPTH &&
                        kill_offset < uncommitted && 32'(commit_count_i) <= kill_first_offset &&
                        disp_count_i == '0 && !issue_valid_i && !data_valid_i);

  // Checks of the hand-off
  logic write_in_order;
  logic drain_in_order;
  logic done_known;

  assign write_in_order = !write_fire || (oldest_committed &&
                          sb_write.mtype == MOP_STORE && !sb_write.epoch_close &&
                          sb_write.pa[PA_W-1:3] == (PA_W - 3)'(word_q[written_slot]) &&
                          sb_write.mask == '1 && sb_write.data == xdata_t'(value_q[written_slot]));
  assign drain_in_order = !drain_evt.valid || (drain_evt.sq_ptr == drain_q && drain_q != written_q);
  assign done_known = !st_done_valid || (addr_given_q[done_slot] && !done_seen_q[done_slot] &&
                      done_offset < uncommitted);

`ifdef FORMAL
  // Start in reset, dispatch into free slots, issue and give data once per
  // live store, commit only completed stores, and kill only uncommitted ones
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) disp_count_i <= 3);
  assume property (@(posedge clk_i) 32'(disp_count_i) + 32'(sq_count) <= SQ_DEPTH);
  assume property (@(posedge clk_i) 32'(disp_count_i) + 32'(live_count) <= SQ_DEPTH);
  assume property (@(posedge clk_i) issue_allowed);
  assume property (@(posedge clk_i) data_allowed);
  assume property (@(posedge clk_i) commit_count_i <= committable);
  assume property (@(posedge clk_i) rst_ni || (disp_count_i == 0 && !issue_valid_i && !data_valid_i));
  assume property (@(posedge clk_i) out_of_reset_q || disp_count_i == 0);
  assume property (@(posedge clk_i) kill_allowed);
  assume property (@(posedge clk_i) !kill_q || disp_count_i == 0);

  // Check order, contents, exactly-once hand-off and the drain events
  assert property (@(posedge clk_i) !rst_ni || write_in_order);
  assert property (@(posedge clk_i) !rst_ni || drain_in_order);
  assert property (@(posedge clk_i) !rst_ni || done_known);
  assert property (@(posedge clk_i) !rst_ni || 32'(live_count) <= SQ_DEPTH);

  // Reach a hand-off of a store dispatched into a killed slot
  logic    killed_q = 1'b0;
  sq_idx_t killed_slot_q = '0;
  always_ff @(posedge clk_i) begin
    if (kill_valid_i && kill_first != tail_q) begin
      killed_q      <= 1'b1;
      killed_slot_q <= kill_first.idx;
    end
  end
  cover property (@(posedge clk_i) rst_ni && killed_q && write_fire &&
                                   written_slot == killed_slot_q);

  // Reach a wrapped hand-off of back-to-back stores
  logic write_fire_q = 1'b0;
  always_ff @(posedge clk_i) write_fire_q <= write_fire;
  cover property (@(posedge clk_i) rst_ni && write_fire && write_fire_q && written_q.wrap &&
                                   written_q.idx == 1);
`else
  // Dispatch into free slots, issue and give data once per live store, commit
  // only completed stores, and kill only uncommitted ones
  m_dispatch_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    32'(disp_count_i) + 32'(sq_count) <= SQ_DEPTH && 32'(disp_count_i) + 32'(live_count) <= SQ_DEPTH);
  m_dispatch_closed :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !out_of_reset_q |-> disp_count_i == 0);
  m_issue_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> issue_allowed);
  m_data_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni) data_valid_i |-> data_allowed);
  m_kill_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni) kill_valid_i |-> kill_allowed);
  m_dispatch_after_kill :
  assume property (@(posedge clk_i) disable iff (!rst_ni) kill_q |-> disp_count_i == 0);
  m_commit_done :
  assume property (@(posedge clk_i) disable iff (!rst_ni) commit_count_i <= committable);

  // Check order, contents, exactly-once hand-off and the drain events
  a_write_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_fire |-> write_in_order);
  a_drain_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_evt.valid |-> drain_in_order);
  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_done_valid |-> done_known);
  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(live_count) <= SQ_DEPTH);
`endif

endmodule
