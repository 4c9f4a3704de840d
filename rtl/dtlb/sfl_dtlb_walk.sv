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
  input  priv_e                    priv_i,
  input  logic                     sum_i,
  input  logic                     mxr_i,
  input  logic       [PORTS-1:0]   translated_i,
  input  logic       [PORTS-1:0]   need_walk_i,
  input  logic       [PORTS-1:0]   need_dirty_i,
  input  logic       [PORTS-1:0]   may_wait_i,
  input  vpn_t       [PORTS-1:0]   vpn_i,
  input  logic       [PORTS-1:0]   is_store_i,
  input  logic       [PORTS-1:0]   is_manage_i,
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
  slot_vec_t              abandon;
  slot_vec_t              abandon_q;
  slot_vec_t              report_q;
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
  slot_vec_t              manage_q;
  slot_vec_t              manage_d;
  priv_e     [SLOTS-1:0]  priv_q;
  priv_e     [SLOTS-1:0]  priv_d;
  slot_vec_t              sum_q;
  slot_vec_t              sum_d;
  slot_vec_t              mxr_q;
  slot_vec_t              mxr_d;
  rob_idx_t  [SLOTS-1:0]  owner_q;
  rob_idx_t  [SLOTS-1:0]  owner_d;

  // Request register
  logic                   req_valid_q;
  walk_req_t              req_q;
  walk_req_t              req_d;
  logic                   req_fire;
  logic                   req_load;
  slot_vec_t              req_candidate;
  slot_vec_t              req_pick_vec;
  logic                   req_found;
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

  // Each port sees the slots as the ports before it left them. Only one-bit
  // flags ripple from port to port, and each port passes on the flags that
  // the later ports pick from (free, plain, and merge and release per later
  // port). The page and age compares are made once, in parallel, and a slot
  // claimed in the cycle takes its flags from the port-to-port compares.
  slot_vec_t                          cancel;
  slot_vec_t                          owner_back;
  slot_vec_t                          head_owned;
  slot_vec_t                          head_slot;
  slot_vec_t                          releasable;
  slot_vec_t                          release_slot;
  logic      [PORTS-1:0][PORTS-1:0]   same_page;
  logic      [PORTS-1:0][PORTS-1:0]   port_older;
  slot_vec_t [PORTS-1:0]              key_hit;
  slot_vec_t [PORTS-1:0]              owner_younger;
  slot_vec_t [PORTS-1:0]              merge_base;
  slot_vec_t [PORTS-1:0]              yield_base;
  slot_vec_t [PORTS-1:0]              allocated;
  slot_vec_t [PORTS-1:0]              claimed;

  // Drop unsent D updates whose owner is killed
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      cancel[slot] = busy_q[slot] && dirty_q[slot] && !loaded_q[slot] &&
          killed(kill_valid_i, kill_i, owner_q[slot]);
    end
  end

  // Find unsent D updates whose owner executes again
  always_comb begin
    owner_back = '0;
    abandon    = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int port = 0; port < PORTS; port++) begin
        if (translated_i[port] && key_hit[port][slot] && (rob_i[port] == owner_q[slot])) begin
          owner_back[slot] = 1'b1;
          abandon[slot]    = abandon[slot] || !need_dirty_i[port];
        end
      end
    end
    owner_back = owner_back & dirty_q & ~loaded_q;
    abandon    = abandon & owner_back;
  end

  // Find D updates owned by the head, which are never released
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      head_owned[slot] = busy_q[slot] && dirty_q[slot] && !loaded_q[slot] &&
          (owner_q[slot] == rob_head_i) && !kill_valid_i;
    end
  end

  // Present a head D update next, but hold it back in the cycle its owner
  // executes again, so that an owner that no longer needs D drops it instead
  assign head_slot = head_owned & ~owner_back & ~abandon_q;

  // Keep sent and head D updates out of every release. A slot that a port
  // takes in this cycle is neither, so these flags need no update per port.
  assign releasable = ~loaded_q & ~head_owned;

  // Compare the ports with each other
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      for (int other = 0; other < PORTS; other++) begin
        same_page[port][other]  = (vpn_i[port] == vpn_i[other]);
        port_older[port][other] = rob_older(rob_i[port], rob_i[other]);
      end
    end
  end

  // Compare the ports with the slots
  for (genvar port = 0; port < PORTS; port++) begin : g_key
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assign key_hit[port][slot] = busy_q[slot] && !stale_q[slot] &&
          (vpn_q[slot] == vpn_i[port]) && (asid_q[slot] == asid_i) && (mode_q[slot] == mode_i);
      assign owner_younger[port][slot] = rob_older(rob_i[port], owner_q[slot]);
    end
    assign merge_base[port] = key_hit[port] & (need_dirty_i[port] ? dirty_q : ~dirty_q);
    assign yield_base[port] = busy_q & dirty_q & releasable & owner_younger[port];
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_attach
    slot_vec_t                         busy_in;
    slot_vec_t                         dirty_in;
    slot_vec_t                         free_in;
    slot_vec_t                         plain_in;
    slot_vec_t                         release_in;
    slot_vec_t [PORTS-1:0]             merge_in;
    slot_vec_t [PORTS-1:0]             younger_in;
    slot_vec_t [PORTS-1:0]             yield_in;
    rob_idx_t  [SLOTS-1:0]             owner_in;
    slot_vec_t                         busy_out;
    slot_vec_t                         dirty_out;
    slot_vec_t                         free_out;
    slot_vec_t                         plain_out;
    slot_vec_t                         release_out;
    slot_vec_t [PORTS-1:0]             merge_out;
    slot_vec_t [PORTS-1:0]             younger_out;
    slot_vec_t [PORTS-1:0]             yield_out;
    rob_idx_t  [SLOTS-1:0]             owner_out;
    logic                              want;
    slot_vec_t                         merge;
    slot_vec_t                         free;
    slot_vec_t                         yield;
    slot_vec_t                         plain;
    slot_vec_t                         merge_pick;
    slot_vec_t                         free_pick;
    slot_vec_t                         yield_pick;
    slot_vec_t                         plain_pick;
    logic                              merge_found;
    logic                              free_found;
    logic                              yield_found;
    logic                              plain_found;
    logic                              use_merge;
    logic                              use_free;
    logic                              use_yield;
    logic                              use_plain;
    logic                              use_fallback;
    slot_vec_t                         chosen;
    slot_vec_t                         taken;
    slot_vec_t                         owned;
    slot_vec_t                         released;

    // Take the slots as the previous port left them
    if (port == 0) begin : g_first
      assign busy_in    = busy_q;
      assign dirty_in   = dirty_q;
      assign free_in    = ~busy_q;
      assign plain_in   = busy_q & ~dirty_q;
      assign release_in = '0;
      assign merge_in   = merge_base;
      assign younger_in = owner_younger;
      assign yield_in   = yield_base;
      assign owner_in   = owner_q;
    end else begin : g_next
      assign busy_in    = g_attach[port-1].busy_out;
      assign dirty_in   = g_attach[port-1].dirty_out;
      assign free_in    = g_attach[port-1].free_out;
      assign plain_in   = g_attach[port-1].plain_out;
      assign release_in = g_attach[port-1].release_out;
      assign merge_in   = g_attach[port-1].merge_out;
      assign younger_in = g_attach[port-1].younger_out;
      assign yield_in   = g_attach[port-1].yield_out;
      assign owner_in   = g_attach[port-1].owner_out;
    end

    assign want  = need_walk_i[port] || need_dirty_i[port];
    assign merge = merge_in[port];
    assign free  = free_in;
    assign plain = plain_in;

    // Release only D updates held for younger ops as the earlier ports left
    // them, or this part could wait on one that an earlier port just took
    assign yield = yield_in[port];

    sfl_bit_pick #(
      .N(SLOTS)
    ) u_merge_pick (
      .vec_i   (merge),
      .onehot_o(merge_pick),
      .found_o (merge_found)
    );

    sfl_bit_pick #(
      .N(SLOTS)
    ) u_free_pick (
      .vec_i   (free),
      .onehot_o(free_pick),
      .found_o (free_found)
    );

    sfl_bit_pick #(
      .N(SLOTS)
    ) u_yield_pick (
      .vec_i   (yield),
      .onehot_o(yield_pick),
      .found_o (yield_found)
    );

    sfl_bit_pick #(
      .N(SLOTS)
    ) u_plain_pick (
      .vec_i   (plain),
      .onehot_o(plain_pick),
      .found_o (plain_found)
    );

    // Merge, else take a free slot, else release a D update held for a
    // younger op so the table cannot deadlock, else wait on a plain walk.
    // The releasing part takes the slot over at once. A freed slot would go
    // to a younger waiter that executes again on an earlier pipe in the same
    // cycle, and the two would trade the slot forever.
    assign use_merge = want && merge_found;
    assign use_free  = want && !merge_found && free_found;
    assign use_yield = want && !merge_found && !free_found && may_wait_i[port] && yield_found;
    assign use_plain = want && !merge_found && !free_found && !(may_wait_i[port] && yield_found) &&
        plain_found;

    // Wait on slot 0 when nothing else fits. Every slot then holds a D update
    // that is sent, owned by the head or held for an op no younger than this
    // part, and a later port can only hand it to an older op.
    assign use_fallback = want && !merge_found && !free_found && !(may_wait_i[port] && yield_found) &&
        !plain_found;

    // Select with flat AND-OR terms, to keep the port-to-port chain short
    assign taken    = ({SLOTS{use_free}} & free_pick) | ({SLOTS{use_yield}} & yield_pick);
    assign owned    = taken | ({SLOTS{use_merge && need_dirty_i[port]}} & merge_pick & younger_in[port]);
    assign released = {SLOTS{use_yield}} & yield_pick;
    assign chosen   = taken | ({SLOTS{use_merge}} & merge_pick) | ({SLOTS{use_plain}} & plain_pick) |
        slot_vec_t'(use_fallback);

    sfl_onehot_encode #(
      .N(SLOTS)
    ) u_id (
      .onehot_i(chosen),
      .index_o (walk_id_o[port])
    );

    assign allocated[port] = taken;
    assign claimed[port]   = owned;

    // Pass the slots on to the next port
    assign busy_out    = busy_in | taken;
    assign dirty_out   = (dirty_in & ~taken) | (taken & {SLOTS{need_dirty_i[port]}});
    assign free_out    = free_in & ~taken;
    assign plain_out   = (plain_in & ~taken) | (taken & {SLOTS{!need_dirty_i[port]}});
    assign release_out = release_in | released;

    for (genvar other = 0; other < PORTS; other++) begin : g_other
      assign merge_out[other] = (merge_in[other] & ~taken) |
          (taken & {SLOTS{same_page[other][port] && (need_dirty_i[other] == need_dirty_i[port])}});
      assign younger_out[other] = (younger_in[other] & ~owned) |
          (owned & {SLOTS{port_older[other][port]}});
      assign yield_out[other] = (yield_in[other] & ~owned) |
          (owned & releasable & {SLOTS{need_dirty_i[port] && port_older[other][port]}});
    end

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_owner
      assign owner_out[slot] = owned[slot] ? rob_i[port] : owner_in[slot];
    end

    `SFL_ASSERT(a_wait_on_busy_slot, (want && may_wait_i[port]) |-> ((chosen & busy_out) != '0))
  end

  assign busy_d       = g_attach[PORTS-1].busy_out;
  assign dirty_d      = g_attach[PORTS-1].dirty_out;
  assign owner_d      = g_attach[PORTS-1].owner_out;
  assign release_slot = g_attach[PORTS-1].release_out;

  // Flags that no port after the last one reads
  logic unused_last;
  assign unused_last = ^{g_attach[PORTS-1].free_out, g_attach[PORTS-1].plain_out,
                         g_attach[PORTS-1].merge_out, g_attach[PORTS-1].younger_out,
                         g_attach[PORTS-1].yield_out};

  // Write the keys of new slots
  always_comb begin
    vpn_d    = vpn_q;
    asid_d   = asid_q;
    mode_d   = mode_q;
    store_d  = store_q;
    manage_d = manage_q;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int port = 0; port < PORTS; port++) begin
        if (allocated[port][slot]) begin
          vpn_d[slot]    = vpn_i[port];
          asid_d[slot]   = asid_i;
          mode_d[slot]   = mode_i;
          store_d[slot]  = is_store_i[port];
          manage_d[slot] = is_manage_i[port];
        end
      end
    end
  end

  // Take the privilege, SUM and MXR of the part that owns the slot. An older
  // part that takes over a D update brings the settings of its own E2 cycle.
  always_comb begin
    priv_d = priv_q;
    sum_d  = sum_q;
    mxr_d  = mxr_q;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int port = 0; port < PORTS; port++) begin
        if (claimed[port][slot]) begin
          priv_d[slot] = priv_i;
          sum_d[slot]  = sum_i;
          mxr_d[slot]  = mxr_i;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Close, free and report slots
  // ---------------------------------------------------------------------------

  // Keep a released slot busy for its new owner, and only report it
  always_comb begin
    close = cancel | abandon_q;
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

  // Report a closed or released walk two cycles later, so every part that
  // attached by that cycle has reached its queue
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

  assign done_pend_d = (done_pend_q & ~done_grant) | report_q;

  sfl_onehot_encode #(
    .N(SLOTS)
  ) u_done_id (
    .onehot_i(done_grant),
    .index_o (walk_done_o.walk_id)
  );

  assign walk_done_o.valid = done_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      dirty_q     <= '0;
      loaded_q    <= '0;
      sent_q      <= '0;
      stale_q     <= '0;
      report_q    <= '0;
      abandon_q   <= '0;
      done_pend_q <= '0;
      store_q     <= '0;
      manage_q    <= '0;
      owner_q     <= '0;
    end else begin
      busy_q      <= busy_d & ~close;
      dirty_q     <= dirty_d;
      loaded_q    <= loaded_d;
      sent_q      <= sent_d;
      stale_q     <= stale_d;
      report_q    <= close | release_slot;
      abandon_q   <= abandon & ~close;
      done_pend_q <= done_pend_d;
      store_q     <= store_d;
      manage_q    <= manage_d;
      owner_q     <= owner_d;
    end
  end

  // Slot keys, guarded by busy_q
  always_ff @(posedge clk_i) begin
    vpn_q  <= vpn_d;
    asid_q <= asid_d;
    mode_q <= mode_d;
    priv_q <= priv_d;
    sum_q  <= sum_d;
    mxr_q  <= mxr_d;
  end

  // ---------------------------------------------------------------------------
  // Walk requests
  // ---------------------------------------------------------------------------

  // Send a D update only for the head, in a cycle without a kill. A candidate
  // never closes in this cycle: a sent walk is loaded, a cancel needs a kill,
  // a dropped D update is held out of head_slot, and a head slot is never
  // released.
  assign req_candidate = busy_q & ~loaded_q & (~dirty_q | head_slot);

  sfl_bit_pick #(
    .N(SLOTS)
  ) u_req_pick (
    .vec_i   (req_candidate),
    .onehot_o(req_pick_vec),
    .found_o (req_found)
  );

  sfl_onehot_encode #(
    .N(SLOTS)
  ) u_req_id (
    .onehot_i(req_pick_vec),
    .index_o (req_pick)
  );
  assign req_load = live_q && req_found && (!req_valid_q || req_fire) &&
      !fence_pending_i;

  // Build the request from the picked slot
  always_comb begin
    req_d              = '0;
    req_d.id           = req_pick;
    req_d.vpn          = vpn_q[req_pick];
    req_d.asid         = asid_q[req_pick];
    req_d.mode         = mode_q[req_pick];
    req_d.priv         = priv_q[req_pick];
    req_d.sum          = sum_q[req_pick];
    req_d.mxr          = mxr_q[req_pick];
    req_d.is_store     = store_q[req_pick] || dirty_q[req_pick];
    req_d.is_manage    = manage_q[req_pick] && !dirty_q[req_pick];
    req_d.set_accessed = 1'b1;
    req_d.set_dirty    = dirty_q[req_pick];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      if (req_load) begin
        req_valid_q <= 1'b1;
        req_q       <= req_d;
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
  `SFL_ASSERT(a_candidate_stays_open, (req_candidate & close) == '0)
  `SFL_ASSERT(a_release_unsent_update,
              ((release_slot & sent_q) == '0) && !(req_valid_q && release_slot[req_q.id]))
  `SFL_ASSERT(a_no_request_in_fence, (walk_req_valid_o && !$past(walk_req_valid_o)) |-> !$past(fence_pending_i))


  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    `SFL_ASSERT(a_update_ends_with_owner, (abandon[slot] && !close[slot]) |=> ##1 !busy_q[slot])
  end

`ifndef SYNTHESIS
  // Check each waiting part against the slots as every port left them
  for (genvar port = 0; port < PORTS; port++) begin : g_wait_check
    slot_vec_t held_for_younger;

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assign held_for_younger[slot] = busy_d[slot] && dirty_d[slot] && !loaded_q[slot] &&
          rob_older(rob_i[port], owner_d[slot]);
    end

    `SFL_ASSERT(a_wait_not_on_younger_update,
                (g_attach[port].want && may_wait_i[port]) |-> ((g_attach[port].chosen & held_for_younger) == '0))
  end
`endif

endmodule
