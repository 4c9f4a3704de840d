// DTLB walk table
module sfl_dtlb_walk
  import sfl_pkg::*;
#(
  parameter int unsigned PORTS = 3
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  asid_t                    asid_i,
  input  satp_mode_e               mode_i,
  input  logic       [PORTS-1:0]   need_walk_i,
  input  logic       [PORTS-1:0]   need_dirty_i,
  input  logic       [PORTS-1:0]   may_wait_i,
  input  vpn_t       [PORTS-1:0]   vpn_i,
  input  logic       [PORTS-1:0]   is_store_i,
  input  rob_idx_t   [PORTS-1:0]   rob_i,
  output walk_id_t   [PORTS-1:0]   walk_id_o,
  input  rob_idx_t                 rob_head_i,
  input  logic                     kill_valid_i,
  input  kill_t                    kill_i,
  input  logic                     fence_pending_i,
  input  logic                     fence_accept_i,
  output logic                     walk_req_valid_o,
  input  logic                     walk_req_ready_i,
  output walk_req_t                walk_req_o,
  input  logic                     walk_fill_valid_i,
  output logic                     walk_fill_ready_o,
  input  walk_fill_t               walk_fill_i,
  output logic                     fill_valid_o,
  output walk_fill_t               fill_o,
  output vpn_t                     fill_vpn_o,
  output asid_t                    fill_asid_o,
  output logic                     fill_stale_o,
  output walk_event_t              walk_done_o
);

  `include "sfl_assert.svh"

  localparam int unsigned SLOTS = WALK_SLOTS;

  typedef logic [SLOTS-1:0] slot_vec_t;

  function automatic logic killed(logic valid, kill_t kill, rob_idx_t rob);
    return valid && (rob_older(kill.rob, rob) || (kill.inclusive && (rob == kill.rob)));
  endfunction

  function automatic walk_id_t first_slot(slot_vec_t vec);
    walk_id_t id;
    id = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (vec[slot]) begin
        id = walk_id_t'(slot);
      end
    end
    return id;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  logic live_q;

  slot_vec_t              busy_q;
  slot_vec_t              busy_d;
  slot_vec_t              dirty_q;
  slot_vec_t              dirty_d;
  slot_vec_t              loaded_q;
  slot_vec_t              loaded_d;
  slot_vec_t              sent_q;
  slot_vec_t              sent_d;
  slot_vec_t              stale_q;
  slot_vec_t              stale_d;
  slot_vec_t              close;
  slot_vec_t              close_q;
  slot_vec_t              done_pend_q;
  slot_vec_t              done_pend_d;
  vpn_t      [SLOTS-1:0]  vpn_q;
  vpn_t      [SLOTS-1:0]  vpn_d;
  asid_t     [SLOTS-1:0]  asid_q;
  asid_t     [SLOTS-1:0]  asid_d;
  satp_mode_e [SLOTS-1:0] mode_q;
  satp_mode_e [SLOTS-1:0] mode_d;
  slot_vec_t              store_q;
  slot_vec_t              store_d;
  rob_idx_t  [SLOTS-1:0]  owner_q;
  rob_idx_t  [SLOTS-1:0]  owner_d;

  // Request register
  logic                   req_valid_q;
  walk_req_t              req_q;
  logic                   req_fire;
  logic                   req_load;
  slot_vec_t              req_candidate;
  walk_id_t               req_pick;

  // Fill register
  logic                   fill_valid_q;
  walk_fill_t             fill_q;
  vpn_t                   fill_vpn_q;
  asid_t                  fill_asid_q;
  logic                   fill_stale_q;
  logic                   fill_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign req_fire  = req_valid_q && walk_req_ready_i;
  assign fill_fire = walk_fill_valid_i && walk_fill_ready_o;

  // ---------------------------------------------------------------------------
  // Attach the E2 parts, in pipe order
  // ---------------------------------------------------------------------------

  slot_vec_t cancel;
  slot_vec_t release_slot;

  // Drop unsent D updates whose owner is killed
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      cancel[slot] = busy_q[slot] && dirty_q[slot] && !loaded_q[slot] &&
          killed(kill_valid_i, kill_i, owner_q[slot]);
    end
  end

  always_comb begin
    busy_d       = busy_q;
    dirty_d      = dirty_q;
    vpn_d        = vpn_q;
    asid_d       = asid_q;
    mode_d       = mode_q;
    store_d      = store_q;
    owner_d      = owner_q;
    release_slot = '0;
    walk_id_o    = '0;

    for (int port = 0; port < PORTS; port++) begin
      slot_vec_t merge;
      slot_vec_t free;
      slot_vec_t yield;
      slot_vec_t plain;
      walk_id_t  id;

      for (int slot = 0; slot < SLOTS; slot++) begin
        merge[slot] = busy_d[slot] && !stale_q[slot] && (dirty_d[slot] == need_dirty_i[port]) &&
            (vpn_d[slot] == vpn_i[port]) && (asid_d[slot] == asid_i) &&
            (mode_d[slot] == mode_i);
        free[slot] = !busy_d[slot];
        yield[slot] = busy_d[slot] && dirty_d[slot] && !loaded_q[slot] &&
            rob_older(rob_i[port], owner_d[slot]);
        plain[slot] = busy_d[slot] && !dirty_d[slot];
      end

      id = '0;
      if (need_walk_i[port] || need_dirty_i[port]) begin
        if (merge != '0) begin
          // Make the oldest part waiting for D the one that must reach the head
          id = first_slot(merge);
          if (need_dirty_i[port] && rob_older(rob_i[port], owner_d[id])) begin
            owner_d[id] = rob_i[port];
          end
        end else if (free != '0) begin
          id          = first_slot(free);
          busy_d[id]  = 1'b1;
          dirty_d[id] = need_dirty_i[port];
          vpn_d[id]   = vpn_i[port];
          asid_d[id]  = asid_i;
          mode_d[id]  = mode_i;
          store_d[id] = is_store_i[port];
          owner_d[id] = rob_i[port];
        end else if (may_wait_i[port] && (yield != '0)) begin
          // Release a D update held for a younger op, so the table cannot deadlock
          id               = first_slot(yield);
          release_slot[id] = 1'b1;
        end else if (plain != '0) begin
          id = first_slot(plain);
        end
      end
      walk_id_o[port] = id;
    end
  end

  // ---------------------------------------------------------------------------
  // Close, free and report slots
  // ---------------------------------------------------------------------------

  always_comb begin
    close = cancel | release_slot;
    if (fill_valid_q) begin
      close[fill_q.id] = 1'b1;
    end
  end

  always_comb begin
    loaded_d = loaded_q;
    sent_d   = sent_q;
    stale_d  = stale_q;

    if (req_load) begin
      loaded_d[req_pick] = 1'b1;
    end
    if (req_fire) begin
      sent_d[req_q.id] = 1'b1;
    end

    // Mark every walk already started when a fence is accepted
    if (fence_accept_i) begin
      stale_d = stale_d | (busy_q & sent_q);
      if (req_fire) begin
        stale_d[req_q.id] = 1'b1;
      end
    end

    for (int slot = 0; slot < SLOTS; slot++) begin
      if (close[slot]) begin
        loaded_d[slot] = 1'b0;
        sent_d[slot]   = 1'b0;
        stale_d[slot]  = 1'b0;
      end
    end
  end

  // Report a closed walk two cycles later, so every part that attached by the
  // closing cycle has reached its queue
  slot_vec_t done_grant;
  logic      done_any;

  sfl_rr_arb #(
    .N(SLOTS)
  ) u_done_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (done_pend_q),
    .advance_i    (done_any),
    .grant_o      (done_grant),
    .grant_valid_o(done_any)
  );

  assign done_pend_d = (done_pend_q & ~done_grant) | close_q;

  assign walk_done_o.valid   = done_any;
  assign walk_done_o.walk_id = first_slot(done_grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      dirty_q     <= '0;
      loaded_q    <= '0;
      sent_q      <= '0;
      stale_q     <= '0;
      close_q     <= '0;
      done_pend_q <= '0;
      store_q     <= '0;
      owner_q     <= '0;
    end else begin
      busy_q      <= busy_d & ~close;
      dirty_q     <= dirty_d;
      loaded_q    <= loaded_d;
      sent_q      <= sent_d;
      stale_q     <= stale_d;
      close_q     <= close;
      done_pend_q <= done_pend_d;
      store_q     <= store_d;
      owner_q     <= owner_d;
    end
  end

  // Slot keys, guarded by busy_q
  always_ff @(posedge clk_i) begin
    vpn_q  <= vpn_d;
    asid_q <= asid_d;
    mode_q <= mode_d;
  end

  // ---------------------------------------------------------------------------
  // Walk requests
  // ---------------------------------------------------------------------------

  // Send a D update only for the head, in a cycle without a kill
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      req_candidate[slot] = busy_q[slot] && !loaded_q[slot] && !close[slot] &&
          (!dirty_q[slot] || ((owner_q[slot] == rob_head_i) && !kill_valid_i));
    end
  end

  assign req_pick = first_slot(req_candidate);
  assign req_load = live_q && (req_candidate != '0) && (!req_valid_q || req_fire) &&
      !fence_pending_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      if (req_load) begin
        req_valid_q <= 1'b1;
        req_q <= '{
            id: req_pick,
            vpn: vpn_q[req_pick],
            asid: asid_q[req_pick],
            mode: mode_q[req_pick],
            is_store: store_q[req_pick] || dirty_q[req_pick],
            set_accessed: 1'b1,
            set_dirty: dirty_q[req_pick]
        };
      end else if (req_fire) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign walk_req_valid_o = req_valid_q;
  assign walk_req_o       = req_q;

  // ---------------------------------------------------------------------------
  // Fills
  // ---------------------------------------------------------------------------

  assign walk_fill_ready_o = live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_stale_q <= 1'b0;
    end else begin
      fill_valid_q <= fill_fire;
      fill_stale_q <= stale_q[walk_fill_i.id] || fence_accept_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_fire) begin
      fill_q      <= walk_fill_i;
      fill_vpn_q  <= vpn_q[walk_fill_i.id];
      fill_asid_q <= asid_q[walk_fill_i.id];
    end
  end

  assign fill_valid_o = fill_valid_q;
  assign fill_o       = fill_q;
  assign fill_vpn_o   = fill_vpn_q;
  assign fill_asid_o  = fill_asid_q;
  assign fill_stale_o = fill_stale_q || fence_accept_i;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `SFL_ASSERT(a_fill_for_sent_walk, fill_fire |-> busy_q[walk_fill_i.id] && sent_q[walk_fill_i.id])
  `SFL_ASSERT(a_fire_for_busy_slot, req_fire |-> busy_q[req_q.id] && loaded_q[req_q.id])
  `SFL_ASSERT(a_req_hold, (walk_req_valid_o && !walk_req_ready_i) |=> walk_req_valid_o && $stable(walk_req_o))
  `SFL_ASSERT(a_sent_is_loaded, (sent_q & ~loaded_q) == '0)
  `SFL_ASSERT(a_idle_slot_clear, ((loaded_q | stale_q) & ~busy_q) == '0)
  `SFL_ASSERT(a_one_fill_per_walk, fill_valid_o |-> !(fill_fire && (walk_fill_i.id == fill_o.id)))
  `SFL_ASSERT(a_no_request_in_fence, (walk_req_valid_o && !$past(walk_req_valid_o)) |-> !$past(fence_pending_i))

endmodule
