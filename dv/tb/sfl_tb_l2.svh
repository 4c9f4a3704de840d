// Coherent L2 and directory model with a snoop injector

class sfl_tb_l2_knobs;
  int unsigned latency = 30;
  int unsigned ack_latency = 30;
  int unsigned req_stall_pct = 10;
  int unsigned req_stall_max = 8;
  int unsigned snp_rsp_stall_pct = 10;
  int unsigned snp_rsp_stall_max = 4;
  int unsigned read_error_pct = 0;
  int unsigned unique_error_pct = 0;
  int unsigned upgrade_error_pct = 0;
  int unsigned writeback_error_pct = 0;
  int unsigned evict_error_pct = 0;
  int unsigned bus_error_window = 3;
  int unsigned snoop_pct = 0;
  int unsigned snoop_after_fill_pct = 0;
  int unsigned snoop_held_weight = 4;
  int unsigned snoop_filling_weight = 2;
  int unsigned snoop_writeback_weight = 2;
  int unsigned snoop_absent_weight = 1;
  int unsigned snoop_stop_wait = 40;
  int unsigned rsp_wait_limit = 93;
  int unsigned grant_modified_pct = 30;
  int unsigned awaited_limit = 64;
  bit          awaited_strict = 0;
  bit          accept_check = 1;
  bit          hold_check = 1;
  int unsigned fill_burst = 0;
  int unsigned fill_burst_wait = 40;
  int unsigned fill_after_snoop_pct = 0;
endclass

typedef enum int {
  TXN_WAITING,
  TXN_SNOOPING,
  TXN_RESPONDING,
  TXN_DONE
} sfl_tb_txn_state_e;

class sfl_tb_l2_txn;
  bit              injected;
  l2_req_op_e      op;
  l2_snp_op_e      snoop_op;
  int              hart;
  logic [41:0]     line;
  l2_txn_t         id;
  longint unsigned arrival;
  longint unsigned eligible;
  sfl_tb_txn_state_e state;
  int unsigned     snoops_open;
  bit              error;
  bit              filled;
  int unsigned     epoch;
endclass

class sfl_tb_dir_line;
  int owner = -1;
  bit [3:0] sharers;
  bit [3:0] awaited;
  longint unsigned awaited_since[4];
  bit busy;
  sfl_tb_l2_txn order[$];
endclass

typedef struct {
  l2_rsp_t      beat;
  sfl_tb_l2_txn txn;
  l2_req_op_e   release_op;
  logic [41:0]  release_line;
  int unsigned  epoch;
} sfl_tb_rsp_beat_t;

typedef struct {
  l2_snp_t         snoop;
  sfl_tb_l2_txn    txn;
  longint unsigned presented;
  longint unsigned accepted;
  int unsigned     held_off;
  bit              overdue;
  bit              answered;
  bit              spent;
  bit              crossing;
  logic [255:0]    first_beat;
  bit              have_first;
} sfl_tb_snoop_t;

typedef struct {
  longint unsigned due;
  l2_txn_t         id;
  bit              error;
  l2_req_op_e      op;
  logic [41:0]     line;
  int unsigned     epoch;
} sfl_tb_ack_t;

// An error response that owes, or may owe, one bus-error pulse
typedef struct {
  int              hart;
  logic [41:0]     line;
  l2_req_op_e      op;
  longint unsigned accepted;
  bit              required;
} sfl_tb_bus_error_t;

typedef struct {
  int              hart;
  logic [41:0]     line;
  l2_snp_op_e      op;
  mesi_e           state;
  bit              has_data;
  bit              was_owner;
  longint unsigned cycle;
} sfl_tb_snoop_answer_t;

typedef struct {
  int              hart;
  logic [41:0]     line;
  l2_snp_op_e      op;
  longint unsigned presented;
  int unsigned     held_off;
  int unsigned     wait_cycles;
} sfl_tb_snoop_wait_t;

class sfl_tb_l2_port;
  int hart;
  virtual sfl_lsu_if vif;

  // Request side
  bit           wb_open;
  bit           req_waiting;
  l2_req_t      wb_first;
  int unsigned  stall_run;
  bit           read_open[int];
  logic [41:0]  release_line[int];

  // Response side
  sfl_tb_rsp_beat_t rsp_queue[$];
  bit               rsp_driven;
  sfl_tb_rsp_beat_t rsp_staged[$];
  int unsigned      staged_fills;
  longint unsigned  staged_since;
  int unsigned      burst_run;
  bit               hold_allowed;
  bit               first_beat_taken;
  sfl_tb_ack_t      acks[$];
  longint unsigned  rsp_waiting_since;
  bit               rsp_overdue;
  int unsigned      epoch;

  // Snoop side
  sfl_tb_snoop_t snoop_queue[$];
  sfl_tb_snoop_t snoop_open[int];
  bit            snoop_driven;
  int unsigned   rsp_stall_run;
  bit            snp_rsp_ready;
  bit            snoop_hold;
  longint unsigned reset_cycle;

  function new(int index, virtual sfl_lsu_if port);
    hart = index;
    vif = port;
  endfunction

  function int free_snoop_id();
    for (int id = 0; id < SNOOP_MAX; id++) if (!snoop_open.exists(id)) return id;
    return -1;
  endfunction

  function bit releasing(logic [41:0] line);
    foreach (release_line[id]) if (release_line[id] == line) return 1;
    return 0;
  endfunction
endclass

// Lines that the snoop injector leaves alone
virtual class sfl_tb_snoop_filter;
  pure virtual function bit quiet(int hart, logic [41:0] line);
endclass

class sfl_tb_l2;
  sfl_tb_l2_knobs knobs;
  sfl_tb_snoop_filter filter;
  sfl_tb_memory memory;
  sfl_tb_refmodel refmodel;
  sfl_tb_core cores[];
  sfl_tb_l2_port ports[];
  sfl_tb_dir_line directory[logic [41:0]];
  sfl_tb_l2_txn pending[$];
  logic [41:0] line_pool[$];
  bit error_line[int][logic [41:0]];
  logic [511:0] write_after_snoop[logic [41:0]];
  sfl_tb_snoop_answer_t answers[$];
  sfl_tb_snoop_wait_t waits[$];
  int unsigned reads_of_line[logic [41:0]];
  longint unsigned fill_done_cycle[logic [41:0]];
  bit snooped_out[int][logic [41:0]];

  // Statistics
  int unsigned requests[l2_req_op_e];
  int unsigned snoops_sent;
  int unsigned snoops_injected;
  int unsigned snoop_categories[string];
  int unsigned quiet_draws;
  int unsigned errors_sent;
  int unsigned errors_by_op[l2_req_op_e];
  int unsigned bus_errors_seen;
  sfl_tb_bus_error_t bus_errors_owed[$];
  int unsigned awaited_expired;
  int unsigned max_snoop_response;
  int unsigned snoop_budget = 40;
  int unsigned snoops_refused;
  int unsigned snoops_discarded;
  int unsigned rsp_held_cycles;
  int unsigned rsp_held_with_beat;
  int unsigned rsp_open_when_allowed;
  int unsigned rsp_hold_violations;
  int unsigned bursts_sent;
  int unsigned longest_burst;
  int unsigned fills_after_snoop;
  int unsigned crossings_before_fill;
  int unsigned max_rsp_wait;
  int unsigned snoops_deferred;
  int unsigned beats_dropped;
  int unsigned release_order_violations;
  int unsigned upgrades_without_copy;
  longint unsigned last_request_cycle;

  function new(sfl_tb_ports port_list, bit loopback, sfl_tb_memory image, sfl_tb_refmodel model);
    int count = loopback ? port_list.loops.size() : port_list.harts.size();
    knobs = new();
    memory = image;
    refmodel = model;
    ports = new[count];
    foreach (ports[h]) begin
      if (loopback) ports[h] = new(h, port_list.loops[h]);
      else ports[h] = new(h, port_list.harts[h]);
    end
  endfunction

  function void dump();
    foreach (pending[i])
      $display("  l2 open: %s hart %0d line %h txn %0d state %s, arrived %0d, snoops open %0d, awaited %b",
               pending[i].injected ? "snoop" : pending[i].op.name(), pending[i].hart, pending[i].line, pending[i].id,
               pending[i].state.name(), pending[i].arrival, pending[i].snoops_open, dir(pending[i].line).awaited);
    foreach (ports[h]) begin
      foreach (ports[h].snoop_open[id])
        $display("  l2 hart %0d snoop id %0d line %h presented %0d answered %0d", h, id, ports[h].snoop_open[id].snoop.addr,
                 ports[h].snoop_open[id].presented, ports[h].snoop_open[id].answered);
      foreach (ports[h].release_line[id])
        $display("  l2 hart %0d release txn %0d line %h unacknowledged", h, id, ports[h].release_line[id]);
      $display("  l2 hart %0d: %0d response beats queued, %0d staged, %0d snoops queued", h,
               ports[h].rsp_queue.size(), ports[h].rsp_staged.size(), ports[h].snoop_queue.size());
    end
  endfunction

  function sfl_tb_dir_line dir(logic [41:0] line);
    if (!directory.exists(line)) directory[line] = new();
    return directory[line];
  endfunction

  function bit quiet();
    if (pending.size() != 0) return 0;
    foreach (ports[h]) begin
      if (ports[h].rsp_queue.size() != 0 || ports[h].rsp_staged.size() != 0 || ports[h].acks.size() != 0) return 0;
      if (ports[h].snoop_queue.size() != 0 || ports[h].snoop_open.size() != 0) return 0;
      if (ports[h].read_open.size() != 0 || ports[h].release_line.size() != 0 || ports[h].wb_open) return 0;
    end
    return 1;
  endfunction

  // Forget every line of a hart that was reset
  function void hart_reset(int hart);
    sfl_tb_l2_port port = ports[hart];
    foreach (directory[line]) begin
      if (directory[line].owner == hart) directory[line].owner = -1;
      directory[line].sharers[hart] = 0;
      directory[line].awaited[hart] = 0;
    end
    foreach (pending[i]) begin
      if (pending[i].hart == hart && pending[i].state != TXN_DONE) begin
        sfl_tb_dir_line entry = dir(pending[i].line);
        if (pending[i].state != TXN_WAITING) entry.busy = 0;
        pending[i].state = TXN_DONE;
      end
    end
    // Count every snoop the L1 accepted as answered I without data, because its reset discards them
    foreach (port.snoop_open[id]) begin
      snoops_discarded++;
      sfl_tb_log::debug($sformatf("l2 %0d: %s of line %h (id %0d) presented in cycle %0d discarded by the reset", hart,
                                  port.snoop_open[id].snoop.op.name(), port.snoop_open[id].snoop.addr, id,
                                  port.snoop_open[id].presented));
      if (port.snoop_open[id].txn.snoops_open != 0) port.snoop_open[id].txn.snoops_open--;
    end
    foreach (port.snoop_queue[i]) begin
      if (port.snoop_queue[i].txn.snoops_open != 0) port.snoop_queue[i].txn.snoops_open--;
    end
    port.snoop_open.delete();
    port.snoop_queue.delete();
    drop_responses(port);
    beats_dropped += port.rsp_staged.size();
    port.rsp_staged.delete();
    port.staged_fills = 0;
    port.burst_run = 0;
    port.acks.delete();
    port.read_open.delete();
    port.release_line.delete();
    port.wb_open = 0;
    port.req_waiting = 0;
    port.hold_allowed = 0;
    port.first_beat_taken = 0;
    error_line[hart].delete();
    snooped_out.delete(hart);
    begin
      sfl_tb_bus_error_t keep[$];
      foreach (bus_errors_owed[i]) if (bus_errors_owed[i].hart != hart) keep.push_back(bus_errors_owed[i]);
      bus_errors_owed = keep;
    end
    retire_done();
  endfunction

  function void retire_done();
    sfl_tb_l2_txn keep[$];
    foreach (pending[i]) if (pending[i].state != TXN_DONE) keep.push_back(pending[i]);
    pending = keep;
    foreach (directory[line]) begin
      sfl_tb_l2_txn order[$];
      foreach (directory[line].order[i]) if (directory[line].order[i].state != TXN_DONE)
        order.push_back(directory[line].order[i]);
      directory[line].order = order;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Drive phase
  // -------------------------------------------------------------------------

  function void drive();
    inject_snoop();
    advance();
    foreach (ports[h]) drive_port(ports[h]);
  endfunction

  function void queue_snoop(int target, sfl_tb_l2_txn txn, l2_snp_op_e op, logic [41:0] line);
    sfl_tb_snoop_t snoop;
    snoop.snoop = '{op: op, addr: line, id: '0};
    snoop.txn = txn;
    snoop.held_off = 0;
    snoop.overdue = 0;
    snoop.answered = 0;
    snoop.spent = 0;
    snoop.crossing = 0;
    snoop.have_first = 0;
    ports[target].snoop_queue.push_back(snoop);
    txn.snoops_open++;
    snoops_sent++;
  endfunction

  // Start, snoop and answer transactions in line order
  function void advance();
    bit changed = 0;
    foreach (pending[i]) begin
      sfl_tb_l2_txn txn = pending[i];
      sfl_tb_dir_line entry = dir(txn.line);
      // An owner that answered I without data either dropped a clean E copy or has a WriteBack on its way
      for (int h = 0; h < 4; h++) begin
        if (entry.awaited[h] && sfl_tb_log::cycle - entry.awaited_since[h] > knobs.awaited_limit) begin
          entry.awaited[h] = 0;
          awaited_expired++;
          if (knobs.awaited_strict)
            sfl_tb_log::error($sformatf("l2 %0d: owner of line %h answered SnpToInvalid with I and no data, and no WriteBack or Evict followed within %0d cycles",
                                        h, txn.line, knobs.awaited_limit));
        end
      end
      if (txn.state == TXN_WAITING) begin
        if (entry.busy || sfl_tb_log::cycle < txn.eligible) continue;
        if (entry.order.size() == 0 || entry.order[0] != txn) continue;
        entry.busy = 1;
        txn.state = TXN_SNOOPING;
        start(txn, entry);
      end
      if (txn.state == TXN_SNOOPING && txn.snoops_open == 0 && entry.awaited == 0) begin
        if (txn.injected) begin
          txn.state = TXN_DONE;
          entry.busy = 0;
          void'(entry.order.pop_front());
          changed = 1;
        end else begin
          respond(txn, entry);
        end
      end
    end
    if (changed) retire_done();
  endfunction

  function void start(sfl_tb_l2_txn txn, sfl_tb_dir_line entry);
    if (txn.injected) begin
      queue_snoop(txn.hart, txn, txn.snoop_op, txn.line);
      return;
    end
    if (txn.op == L2_READ_SHARED) begin
      if (entry.owner >= 0 && entry.owner != txn.hart) queue_snoop(entry.owner, txn, SNP_TO_SHARED, txn.line);
    end else begin
      if (entry.owner >= 0 && entry.owner != txn.hart) queue_snoop(entry.owner, txn, SNP_TO_INVALID, txn.line);
      for (int h = 0; h < ports.size(); h++)
        if (h != txn.hart && entry.sharers[h]) queue_snoop(h, txn, SNP_TO_INVALID, txn.line);
    end
  endfunction

  function void respond(sfl_tb_l2_txn txn, sfl_tb_dir_line entry);
    sfl_tb_l2_port port = ports[txn.hart];
    logic [511:0] data = memory.read_line(txn.line);
    l2_rsp_t beat;
    mesi_e grant;
    bit with_data = 1;
    bit others;
    bit crossing;
    int error_pct;
    case (txn.op)
      L2_READ_SHARED: error_pct = knobs.read_error_pct;
      L2_READ_UNIQUE: error_pct = knobs.unique_error_pct;
      default: error_pct = knobs.upgrade_error_pct;
    endcase
    txn.state = TXN_RESPONDING;
    if (snooped_out.exists(txn.hart)) snooped_out[txn.hart].delete(txn.line);
    sfl_tb_log::debug($sformatf("l2 %0d: respond %s line %h owner %0d sharers %b", txn.hart, txn.op.name(), txn.line,
                                entry.owner, entry.sharers));
    others = (entry.owner >= 0 && entry.owner != txn.hart) || (entry.sharers & ~(4'b1 << txn.hart)) != 0;
    txn.error = sfl_tb_random::chance(error_pct);
    if (txn.op == L2_UPGRADE && entry.sharers[txn.hart]) with_data = 0;
    if (txn.error) begin
      errors_sent++;
      errors_by_op[txn.op]++;
      error_line[txn.hart][txn.line] = 1;
      if (cores.size() > txn.hart) cores[txn.hart].fault_allowed_line[txn.line] = 1;
      grant = MESI_I;
    end else if (txn.op == L2_READ_SHARED && others) begin
      grant = MESI_S;
      entry.sharers[txn.hart] = 1;
    end else begin
      grant = (txn.op != L2_READ_SHARED && sfl_tb_random::chance(knobs.grant_modified_pct)) ? MESI_M : MESI_E;
      entry.sharers = '0;
      entry.owner = txn.hart;
    end
    // Send a snoop of the line just ahead of its fill now and then, which the L1 must order after the fill
    // when it meets it. A snoop that the L1 serves before the fill is told apart by its answer of I without data.
    crossing = with_data && !txn.error && txn.op != L2_UPGRADE && sfl_tb_random::chance(knobs.fill_after_snoop_pct) &&
               port.snoop_queue.size() == 0 && port.free_snoop_id() >= 0 && !snoop_outstanding(txn.hart, txn.line) &&
               !line_quiet(txn.hart, txn.line);
    if (crossing) begin
      queue_snoop(txn.hart, txn, grant == MESI_S || sfl_tb_random::chance(50) ? SNP_TO_SHARED : SNP_TO_INVALID, txn.line);
      port.snoop_queue[port.snoop_queue.size() - 1].crossing = 1;
      fills_after_snoop++;
    end

    // An error keeps the opcode the request would have received and carries no data
    for (int b = 0; b < (with_data && !txn.error ? 2 : 1); b++) begin
      sfl_tb_rsp_beat_t item;
      beat = '0;
      beat.op = with_data ? L2_RSP_DATA : L2_RSP_GRANT;
      beat.txn = txn.id;
      beat.grant = grant;
      beat.error = txn.error;
      beat.beat = 1'(b);
      beat.last = !with_data || txn.error || b == 1;
      beat.data = txn.error ? beat_data_t'(0) : data[b*256 +: 256];
      item.beat = beat;
      item.txn = beat.last ? txn : null;
      item.epoch = txn.epoch;
      if (knobs.fill_burst != 0 && !crossing) port.rsp_staged.push_back(item);
      else port.rsp_queue.push_back(item);
    end
    if (knobs.fill_burst != 0 && !crossing) begin
      if (port.staged_fills == 0) port.staged_since = sfl_tb_log::cycle;
      port.staged_fills++;
    end

    // Send the staged fills behind the one that follows its snoop
    if (crossing) release_burst(port);
  endfunction

  // Queue the staged responses at once, so that their beats go back to back
  function void release_burst(sfl_tb_l2_port port);
    if (port.rsp_staged.size() == 0) return;
    foreach (port.rsp_staged[i]) port.rsp_queue.push_back(port.rsp_staged[i]);
    sfl_tb_log::debug($sformatf("l2 %0d: %0d staged responses released", port.hart, port.staged_fills));
    port.rsp_staged.delete();
    port.staged_fills = 0;
    bursts_sent++;
  endfunction

  // Pick a line for the injector from the four categories
  function void inject_snoop();
    int hart;
    int unsigned weights[4];
    int unsigned total;
    int unsigned draw;
    logic [41:0] candidates[$];
    string category;
    logic [41:0] line;
    sfl_tb_l2_txn txn;
    if (knobs.snoop_pct == 0 || !sfl_tb_random::chance(knobs.snoop_pct)) return;
    hart = $urandom_range(ports.size() - 1);
    weights = '{knobs.snoop_held_weight, knobs.snoop_filling_weight, knobs.snoop_writeback_weight,
                knobs.snoop_absent_weight};
    total = weights[0] + weights[1] + weights[2] + weights[3];
    draw = $urandom_range(total - 1);
    if (draw < weights[0]) begin
      category = "held";
      foreach (directory[l]) if (directory[l].owner == hart || directory[l].sharers[hart]) candidates.push_back(l);
    end else if (draw < weights[0] + weights[1]) begin
      category = "filling";
      foreach (pending[i]) if (pending[i].hart == hart && !pending[i].injected && pending[i].state == TXN_WAITING)
        candidates.push_back(pending[i].line);
    end else if (draw < weights[0] + weights[1] + weights[2]) begin
      category = "writing back";
      foreach (ports[hart].release_line[id]) candidates.push_back(ports[hart].release_line[id]);
    end else begin
      category = "not held";
      foreach (line_pool[i]) begin
        sfl_tb_dir_line entry = dir(line_pool[i]);
        if (entry.owner != hart && !entry.sharers[hart]) candidates.push_back(line_pool[i]);
      end
    end

    // Drop the lines that the filter keeps quiet, and draw from the rest
    if (filter != null) begin
      logic [41:0] kept[$];
      foreach (candidates[i]) if (!line_quiet(hart, candidates[i])) kept.push_back(candidates[i]);
      if (kept.size() != candidates.size()) quiet_draws++;
      candidates = kept;
    end
    if (candidates.size() == 0) return;
    line = candidates[$urandom_range(candidates.size() - 1)];
    void'(inject(hart, line, sfl_tb_random::chance(50) ? SNP_TO_INVALID : SNP_TO_SHARED, category));
  endfunction

  function bit line_quiet(int hart, logic [41:0] line);
    return filter != null && filter.quiet(hart, line);
  endfunction

  // Report a snoop to the line that is queued or not yet answered
  function bit snoop_outstanding(int hart, logic [41:0] line);
    foreach (ports[hart].snoop_queue[i]) if (ports[hart].snoop_queue[i].snoop.addr == line) return 1;
    foreach (ports[hart].snoop_open[id]) if (ports[hart].snoop_open[id].snoop.addr == line) return 1;
    return 0;
  endfunction

  // Send a snoop ahead of any waiting request for the line
  function bit inject(int hart, logic [41:0] line, l2_snp_op_e op, string category);
    sfl_tb_dir_line entry = dir(line);
    sfl_tb_l2_txn txn;
    if (entry.busy) return 0;
    if (line_quiet(hart, line)) begin
      quiet_draws++;
      return 0;
    end
    txn = new();
    txn.injected = 1;
    txn.snoop_op = op;
    txn.hart = hart;
    txn.line = line;
    txn.arrival = sfl_tb_log::cycle;
    txn.eligible = sfl_tb_log::cycle;
    txn.state = TXN_SNOOPING;
    entry.busy = 1;
    entry.order.push_front(txn);
    pending.push_front(txn);
    start(txn, entry);
    snoops_injected++;
    snoop_categories[category]++;
    return 1;
  endfunction

  function void drive_port(sfl_tb_l2_port port);
    virtual sfl_lsu_if vif = port.vif;
    bit stall;

    // Drive request ready with bounded stalls
    stall = port.stall_run < knobs.req_stall_max && sfl_tb_random::chance(knobs.req_stall_pct);
    port.stall_run = stall ? port.stall_run + 1 : 0;
    vif.l2_req_ready = !stall;

    // Drive the snoop response ready with bounded stalls
    stall = port.rsp_stall_run < knobs.snp_rsp_stall_max && sfl_tb_random::chance(knobs.snp_rsp_stall_pct);
    port.rsp_stall_run = stall ? port.rsp_stall_run + 1 : 0;
    port.snp_rsp_ready = !stall;
    vif.l2_snp_rsp_ready = !stall;

    // Move due acknowledges to the response queue
    while (port.acks.size() != 0 && port.acks[0].due <= sfl_tb_log::cycle) begin
      sfl_tb_rsp_beat_t item;
      item.beat = '0;
      item.beat.op = L2_RSP_WB_ACK;
      item.beat.txn = port.acks[0].id;
      item.beat.error = port.acks[0].error;
      item.beat.last = 1'b1;
      item.txn = null;
      item.release_op = port.acks[0].op;
      item.release_line = port.acks[0].line;
      item.epoch = port.acks[0].epoch;
      port.rsp_queue.push_back(item);
      void'(port.acks.pop_front());
    end

    // Release the staged fills once enough are ready or the oldest has waited long enough
    if (port.staged_fills != 0 && (port.staged_fills >= knobs.fill_burst ||
                                   sfl_tb_log::cycle - port.staged_since >= knobs.fill_burst_wait))
      release_burst(port);

    // Drive the head response beat, never while the L1 is in reset
    port.rsp_driven = port.rsp_queue.size() != 0 && vif.rst_n === 1'b1;
    if (port.rsp_driven && port.rsp_waiting_since == 0) port.rsp_waiting_since = sfl_tb_log::cycle;
    vif.l2_rsp_valid = port.rsp_driven;
    vif.l2_rsp = port.rsp_driven ? port.rsp_queue[0].beat : l2_rsp_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});

    // Drive the head snoop while fewer than four are open
    port.snoop_driven = 0;
    if (port.snoop_queue.size() != 0 && port.free_snoop_id() >= 0 && !defer_snoop(port)) begin
      if (port.snoop_queue[0].presented == 0) begin
        port.snoop_queue[0].presented = sfl_tb_log::cycle;
        port.snoop_queue[0].snoop.id = snoop_id_t'(port.free_snoop_id());
      end
      port.snoop_driven = 1;
    end
    vif.l2_snp_valid = port.snoop_driven;
    vif.l2_snp = port.snoop_driven ? port.snoop_queue[0].snoop : l2_snp_t'({$urandom(), $urandom()});
  endfunction

  // -------------------------------------------------------------------------
  // Sample phase
  // -------------------------------------------------------------------------

  function void sample();
    foreach (ports[h]) sample_port(ports[h]);
    check_bus_errors();
    retire_done();
  endfunction

  function void owe_bus_error(int hart, logic [41:0] line, l2_req_op_e op, bit required);
    bus_errors_owed.push_back('{hart, line, op, sfl_tb_log::cycle, required});
  endfunction

  // Each error on a release, ReadUnique or Upgrade gives one pulse within the window
  function void check_bus_errors();
    sfl_tb_bus_error_t keep[$];
    foreach (bus_errors_owed[i]) begin
      if (sfl_tb_log::cycle <= bus_errors_owed[i].accepted + knobs.bus_error_window) begin
        keep.push_back(bus_errors_owed[i]);
        continue;
      end
      if (bus_errors_owed[i].required)
        sfl_tb_log::error($sformatf("l2 %0d: no bus error for line %h within %0d cycles of its %s error response",
                                    bus_errors_owed[i].hart, bus_errors_owed[i].line, knobs.bus_error_window,
                                    bus_errors_owed[i].op.name()));
    end
    bus_errors_owed = keep;
  endfunction

  function void sample_port(sfl_tb_l2_port port);
    virtual sfl_lsu_if vif = port.vif;
    // Forget the hart's lines and snoops in the first reset cycle, also when a test drives the reset itself
    if (!vif.rst_n) begin
      if (port.reset_cycle + 1 != sfl_tb_log::cycle) hart_reset(port.hart);
      port.reset_cycle = sfl_tb_log::cycle;
      return;
    end

    check_hold_off(port);

    // Leave out of every open answer the cycles after its presentation in which the snoop response channel is held off
    if (vif.l2_snp_rsp_valid === 1'b1 && !port.snp_rsp_ready) begin
      foreach (port.snoop_open[id]) if (port.snoop_open[id].presented < sfl_tb_log::cycle) port.snoop_open[id].held_off++;
      foreach (port.snoop_queue[i])
        if (port.snoop_queue[i].presented != 0 && port.snoop_queue[i].presented < sfl_tb_log::cycle)
          port.snoop_queue[i].held_off++;
    end

    // Response beat accepted
    watch_response(port);
    port.first_beat_taken = 0;
    if (port.rsp_driven && vif.l2_rsp_ready === 1'b1) port.burst_run++;
    else port.burst_run = 0;
    if (port.burst_run > longest_burst) longest_burst = port.burst_run;
    if (port.rsp_driven && vif.l2_rsp_ready === 1'b1) begin
      sfl_tb_rsp_beat_t item = port.rsp_queue.pop_front();
      port.first_beat_taken = !item.beat.last;
      if (item.epoch != port.epoch)
        sfl_tb_log::error($sformatf("l2 %0d: %s beat %0d of txn %0d, owed before the L1's reset, accepted after it",
                                    port.hart, item.beat.op.name(), item.beat.beat, item.beat.txn));
      if (item.beat.op == L2_RSP_WB_ACK) port.release_line.delete(int'(item.beat.txn));
      else if (item.beat.last) port.read_open.delete(int'(item.beat.txn));
      // A release error always owes a bus error, a read error only when a store waited on it
      if (item.beat.error && item.beat.op == L2_RSP_WB_ACK)
        owe_bus_error(port.hart, item.release_line, item.release_op, 1);
      else if (item.beat.error && item.txn != null)
        owe_bus_error(port.hart, item.txn.line, item.txn.op, item.txn.op != L2_READ_SHARED);
      if (item.txn != null) begin
        fill_done_cycle[item.txn.line] = sfl_tb_log::cycle;
        item.txn.filled = 1;
        if (item.txn.snoops_open == 0) close_fill(item.txn);
        if (knobs.snoop_after_fill_pct != 0 && !item.txn.error && sfl_tb_random::chance(knobs.snoop_after_fill_pct))
          void'(inject(port.hart, item.txn.line, SNP_TO_INVALID, "after fill"));
      end
    end

    // Require the snoop to be taken in the cycle it is first presented, because the L1 has a slot free
    if (port.snoop_driven && vif.l2_snp_ready !== 1'b1 && port.snoop_queue[0].presented == sfl_tb_log::cycle &&
        sfl_tb_log::cycle > port.reset_cycle + 1) begin
      snoops_refused++;
      if (knobs.accept_check)
        sfl_tb_log::error($sformatf("l2 %0d: %s of line %h presented in cycle %0d with %0d of %0d snoops open, not accepted in that cycle",
                                    port.hart, port.snoop_queue[0].snoop.op.name(), port.snoop_queue[0].snoop.addr,
                                    sfl_tb_log::cycle, port.snoop_open.size(), SNOOP_MAX));
    end

    // Check a release in its first cycle, before this cycle's snoop joins the open ones
    if (vif.l2_req_valid === 1'b1 && !port.req_waiting) check_release_order(port, vif.l2_req);
    port.req_waiting = vif.l2_req_valid === 1'b1 && vif.l2_req_ready !== 1'b1;

    // Snoop accepted
    if (port.snoop_driven && vif.l2_snp_ready === 1'b1) begin
      sfl_tb_snoop_t snoop = port.snoop_queue.pop_front();
      snoop.accepted = sfl_tb_log::cycle;
      port.snoop_open[int'(snoop.snoop.id)] = snoop;
    end

    if (vif.l2_req_valid === 1'b1 && vif.l2_req_ready) sample_request(port, vif.l2_req);
    if (vif.l2_snp_rsp_valid === 1'b1) sample_snoop_response(port, vif.l2_snp_rsp, port.snp_rsp_ready);
    foreach (port.snoop_open[id]) port.snoop_open[id] = watch_open(port.hart, port.snoop_open[id]);
    if (port.snoop_queue.size() != 0 && port.snoop_queue[0].presented != 0)
      port.snoop_queue[0] = watch_open(port.hart, port.snoop_queue[0]);
    if (vif.bus_err_valid === 1'b1) begin
      int owed = -1;
      foreach (bus_errors_owed[i]) begin
        if (bus_errors_owed[i].hart == port.hart && bus_errors_owed[i].line == vif.bus_err_line) begin
          owed = i;
          break;
        end
      end
      if (owed < 0) begin
        sfl_tb_log::error($sformatf("l2 %0d: bus error for line %h, which has no error response left to report",
                                    port.hart, vif.bus_err_line));
      end else begin
        sfl_tb_log::debug($sformatf("l2 %0d: bus error for line %h, %0d cycles after the %s error", port.hart,
                                    vif.bus_err_line, sfl_tb_log::cycle - bus_errors_owed[owed].accepted,
                                    bus_errors_owed[owed].op.name()));
        bus_errors_owed.delete(owed);
        bus_errors_seen++;
      end
      if (refmodel != null) refmodel.mark_unknown(port.hart, vif.bus_err_line);
    end
  endfunction

  // Free the line once its fill is in and the snoop sent ahead of the fill is answered
  function void close_fill(sfl_tb_l2_txn txn);
    sfl_tb_dir_line entry = dir(txn.line);
    txn.state = TXN_DONE;
    entry.busy = 0;
    if (entry.order.size() != 0 && entry.order[0] == txn) void'(entry.order.pop_front());
  endfunction

  // Check last cycle's response hold-off, and work out from the snoops held now whether next cycle's may be low
  function void check_hold_off(sfl_tb_l2_port port);
    virtual sfl_lsu_if vif = port.vif;
    int unsigned held = port.snoop_open.size();
    int unsigned accepting = port.snoop_driven && vif.l2_snp_ready === 1'b1;
    bit allowed = 0;

    // Check this cycle's ready against the condition of the cycle before
    if (sfl_tb_log::cycle > port.reset_cycle + 1 && vif.l2_rsp_ready !== 1'b1) begin
      rsp_held_cycles++;
      if (port.rsp_driven) rsp_held_with_beat++;
      if (port.first_beat_taken || !port.hold_allowed) begin
        rsp_hold_violations++;
        if (knobs.hold_check)
          sfl_tb_log::error($sformatf("l2 %0d: l2_rsp_ready_o low in cycle %0d, %s", port.hart, sfl_tb_log::cycle,
                                      port.first_beat_taken ? "after a first beat was accepted" :
                                      "though no held snoop met the hold-off condition and no atomic op was open in the cycle before"));
      end
    end else if (sfl_tb_log::cycle > port.reset_cycle + 1 && port.hold_allowed && !port.first_beat_taken) begin
      rsp_open_when_allowed++;
    end

    // Work out the condition of every held snoop whose response is not yet presented
    foreach (port.snoop_open[id]) begin
      sfl_tb_snoop_t snoop = port.snoop_open[id];
      int unsigned answer_cycle = int'(sfl_tb_log::cycle - snoop.presented) - snoop.held_off;
      bit presented = snoop.answered || (vif.l2_snp_rsp_valid === 1'b1 && int'(vif.l2_snp_rsp.id) == id);
      if (answer_cycle + 6 * (held - 1) >= 23) snoop.spent = 1;
      port.snoop_open[id] = snoop;
      if (presented) continue;
      if (snoop.spent || answer_cycle + 2 + 6 * (held - 1 + accepting) >= 23) allowed = 1;
    end
    port.snoop_hold = allowed;

    // An atomic op between its dispatch and its result may hold its line lock, which holds the channel off too
    if (vif.atomic_open === 1'b1) allowed = 1;
    port.hold_allowed = allowed;
  endfunction

  // Drop every response owed to a reset L1: held off, being presented, or a second beat
  function void drop_responses(sfl_tb_l2_port port);
    if (port.rsp_queue.size() != 0)
      sfl_tb_log::debug($sformatf("l2 %0d: %0d response beats dropped by the reset, head txn %0d beat %0d", port.hart,
                                  port.rsp_queue.size(), port.rsp_queue[0].beat.txn, port.rsp_queue[0].beat.beat));
    beats_dropped += port.rsp_queue.size();
    port.rsp_queue.delete();
    port.rsp_waiting_since = 0;
    port.rsp_overdue = 0;
    port.epoch++;
  endfunction

  // Present no new snoop while a response has waited snoop_stop_wait cycles
  function bit defer_snoop(sfl_tb_l2_port port);
    bit defer = port.snoop_queue[0].presented == 0 && port.rsp_waiting_since != 0 &&
                sfl_tb_log::cycle - port.rsp_waiting_since >= longint'(knobs.snoop_stop_wait);
    if (defer) snoops_deferred++;
    return defer;
  endfunction

  // Time the head response from its first presentation to its acceptance
  function void watch_response(sfl_tb_l2_port port);
    int unsigned waited;
    if (!port.rsp_driven) return;
    waited = int'(sfl_tb_log::cycle - port.rsp_waiting_since);
    if (waited > max_rsp_wait) max_rsp_wait = waited;
    if (waited > knobs.rsp_wait_limit && !port.rsp_overdue) begin
      port.rsp_overdue = 1;
      sfl_tb_log::error($sformatf("l2 %0d: %s beat %0d of txn %0d presented in cycle %0d, not accepted after %0d cycles, limit %0d",
                                  port.hart, port.rsp_queue[0].beat.op.name(), port.rsp_queue[0].beat.beat,
                                  port.rsp_queue[0].beat.txn, port.rsp_waiting_since, waited, knobs.rsp_wait_limit));
    end
    if (port.vif.l2_rsp_ready === 1'b1) begin
      port.rsp_waiting_since = 0;
      port.rsp_overdue = 0;
    end
  endfunction

  function void sample_request(sfl_tb_l2_port port, l2_req_t req);
    int hart = port.hart;
    sfl_tb_dir_line entry;
    last_request_cycle = sfl_tb_log::cycle;

    // Assemble WriteBack beats
    if (port.wb_open) begin
      logic [511:0] data;
      if (req.op != L2_WRITEBACK || req.txn != port.wb_first.txn || req.addr != port.wb_first.addr || !req.beat ||
          !req.last) begin
        sfl_tb_log::error($sformatf("l2 %0d: WriteBack beat 1 expected for txn %0d line %h, got %s txn %0d beat %0d",
                                    hart, port.wb_first.txn, port.wb_first.addr, req.op.name(), req.txn, req.beat));
        port.wb_open = 0;
        return;
      end
      port.wb_open = 0;
      data = {req.data, port.wb_first.data};
      receive_release(port, L2_WRITEBACK, req.addr, req.txn, data);
      return;
    end
    requests[req.op]++;
    if (req.op == L2_WRITEBACK) begin
      if (req.beat || req.last)
        sfl_tb_log::error($sformatf("l2 %0d: WriteBack starts with beat %0d last %0d", hart, req.beat, req.last));
      port.wb_open = 1;
      port.wb_first = req;
      return;
    end
    if (!req.last)
      sfl_tb_log::error($sformatf("l2 %0d: one-beat %s without last", hart, req.op.name()));
    if (req.op == L2_EVICT) begin
      receive_release(port, L2_EVICT, req.addr, req.txn, '0);
      return;
    end
    if (!(req.op inside {L2_READ_SHARED, L2_READ_UNIQUE, L2_UPGRADE})) begin
      sfl_tb_log::error($sformatf("l2 %0d: unknown request op %0d", hart, req.op));
      return;
    end

    // Check read transaction rules
    if (req.txn >= WB_TRACK_BASE)
      sfl_tb_log::error($sformatf("l2 %0d: %s uses tracker id %0d", hart, req.op.name(), req.txn));
    if (port.read_open.exists(int'(req.txn)))
      sfl_tb_log::error($sformatf("l2 %0d: %s reuses open txn %0d", hart, req.op.name(), req.txn));
    if (port.releasing(req.addr))
      sfl_tb_log::error($sformatf("l2 %0d: %s for line %h while its WriteBack or Evict is unacknowledged", hart,
                                  req.op.name(), req.addr));
    entry = dir(req.addr);
    // The L1 may ask again as soon as a snoop took its copy, before the directory saw the answer
    if (entry.owner == hart && !snoop_pending(port, req.addr))
      sfl_tb_log::error($sformatf("l2 %0d: %s for line %h from its recorded owner", hart, req.op.name(), req.addr));
    if (req.op != L2_UPGRADE && entry.sharers[hart] && !snoop_pending(port, req.addr))
      sfl_tb_log::error($sformatf("l2 %0d: %s for line %h from a recorded sharer", hart, req.op.name(), req.addr));
    // An Upgrade asks for a copy in S. A snoop may have taken that copy after the L1 chose the Upgrade, and the
    // Upgrade's response then brings data, so only a copy that a snoop took is excused.
    if (req.op == L2_UPGRADE) begin
      bit taken = snooped_out.exists(hart) && snooped_out[hart].exists(req.addr);
      if (!entry.sharers[hart] && !snoop_pending(port, req.addr) && !taken) begin
        upgrades_without_copy++;
        sfl_tb_log::error($sformatf("l2 %0d: Upgrade for line %h, which the directory does not record in S there (owner %0d, sharers %b) and no snoop took from it",
                                    hart, req.addr, entry.owner, entry.sharers));
      end
      if (taken) snooped_out[hart].delete(req.addr);
    end
    // A read whose last beat was accepted is closed for the L1, even while the model waits for the snoop sent ahead of it
    foreach (pending[i])
      if (!pending[i].injected && pending[i].hart == hart && pending[i].line == req.addr &&
          pending[i].state != TXN_DONE && !pending[i].filled)
        sfl_tb_log::error($sformatf("l2 %0d: second %s for line %h while one is open", hart, req.op.name(), req.addr));
    port.read_open[int'(req.txn)] = 1;
    reads_of_line[req.addr]++;
    sfl_tb_log::debug($sformatf("l2 %0d: %s line %h txn %0d", hart, req.op.name(), req.addr, req.txn));
    begin
      sfl_tb_l2_txn txn = new();
      txn.op = req.op;
      txn.hart = hart;
      txn.line = req.addr;
      txn.id = req.txn;
      txn.arrival = sfl_tb_log::cycle;
      txn.eligible = sfl_tb_log::cycle + knobs.latency;
      txn.state = TXN_WAITING;
      txn.epoch = port.epoch;
      pending.push_back(txn);
      entry.order.push_back(txn);
    end
  endfunction

  // A WriteBack or Evict may be presented only after the L2 has taken the last transfer of the response to
  // every snoop of its line that the L1 accepted in an earlier cycle. A snoop taken in the same cycle finds
  // the release in the tracker instead.
  function void check_release_order(sfl_tb_l2_port port, l2_req_t req);
    if (!(req.op == L2_EVICT || (req.op == L2_WRITEBACK && !req.beat))) return;
    foreach (port.snoop_open[id]) begin
      sfl_tb_snoop_t snoop = port.snoop_open[id];
      if (snoop.snoop.addr != req.addr) continue;
      release_order_violations++;
      sfl_tb_log::error($sformatf("l2 %0d: %s of line %h presented in cycle %0d while the %s of that line accepted in cycle %0d is unanswered",
                                  port.hart, req.op.name(), req.addr, sfl_tb_log::cycle, snoop.snoop.op.name(),
                                  snoop.accepted));
    end
  endfunction

  function bit snoop_pending(sfl_tb_l2_port port, logic [41:0] line);
    foreach (port.snoop_open[id]) if (port.snoop_open[id].snoop.addr == line) return 1;
    return 0;
  endfunction

  function void receive_release(sfl_tb_l2_port port, l2_req_op_e op, logic [41:0] line, l2_txn_t id,
                                logic [511:0] data);
    int hart = port.hart;
    sfl_tb_dir_line entry = dir(line);
    sfl_tb_ack_t ack;
    if (id < WB_TRACK_BASE)
      sfl_tb_log::error($sformatf("l2 %0d: %s uses read id %0d", hart, op.name(), id));
    if (port.release_line.exists(int'(id)))
      sfl_tb_log::error($sformatf("l2 %0d: %s reuses unacknowledged tracker id %0d", hart, op.name(), id));
    port.release_line[int'(id)] = line;
    ack.error = sfl_tb_random::chance(op == L2_WRITEBACK ? knobs.writeback_error_pct : knobs.evict_error_pct);
    ack.op = op;
    ack.line = line;
    if (ack.error) begin
      errors_sent++;
      errors_by_op[op]++;
    end
    sfl_tb_log::debug($sformatf("l2 %0d: %s line %h txn %0d owner %0d sharers %b", hart, op.name(), line, id,
                                entry.owner, entry.sharers));
    if (op == L2_WRITEBACK) begin
      if (refmodel != null) refmodel.observe_l2_data(hart, line, data, "WriteBack");
      // A WriteBack that ends in an error loses its data, so the line's values are no longer known
      if (ack.error && refmodel != null) refmodel.mark_unknown(hart, line);
      if (entry.owner == hart) begin
        if (!ack.error) memory.write_line(line, data);
        entry.owner = -1;
      end else if (entry.awaited[hart]) begin
        if (!ack.error) memory.write_line(line, data);
        entry.awaited[hart] = 0;
      end else begin
        sfl_tb_log::error($sformatf("l2 %0d: WriteBack of line %h, which it does not own (or which came %0d cycles after its snoop answer)",
                                    hart, line, knobs.awaited_limit));
      end
    end else begin
      if (entry.owner == hart) entry.owner = -1;
      else if (entry.sharers[hart]) entry.sharers[hart] = 0;
      else if (entry.awaited[hart]) entry.awaited[hart] = 0;
    end
    ack.due = sfl_tb_log::cycle + knobs.ack_latency;
    ack.id = id;
    ack.epoch = port.epoch;
    port.acks.push_back(ack);
  endfunction

  // Report a snoop still open at the bound when it happens, because a design assertion may stop the run first
  function sfl_tb_snoop_t watch_open(int hart, sfl_tb_snoop_t snoop);
    int unsigned open_cycles = int'(sfl_tb_log::cycle - snoop.presented) - snoop.held_off;
    string accepted = snoop.accepted == 0 ? "not accepted" : $sformatf("accepted in cycle %0d", snoop.accepted);
    if (open_cycles == snoop_budget - 2)
      sfl_tb_log::info($sformatf("l2 %0d: %s of line %h (id %0d) presented in cycle %0d, %s, still unanswered after %0d cycles",
                                 hart, snoop.snoop.op.name(), snoop.snoop.addr, snoop.snoop.id, snoop.presented,
                                 accepted, open_cycles));
    if (open_cycles > snoop_budget && !snoop.overdue) begin
      snoop.overdue = 1;
      sfl_tb_log::error($sformatf("l2 %0d: %s of line %h (id %0d) presented in cycle %0d, %s, unanswered after %0d cycles (%0d more held off by the L2), bound %0d",
                                  hart, snoop.snoop.op.name(), snoop.snoop.addr, snoop.snoop.id, snoop.presented,
                                  accepted, open_cycles, snoop.held_off, snoop_budget));
    end
    return snoop;
  endfunction

  // Count an answer from the cycle its snoop was presented to the cycle its last transfer was taken
  function void time_answer(int hart, sfl_tb_snoop_t snoop);
    int unsigned wait_cycles = int'(sfl_tb_log::cycle - snoop.presented) - snoop.held_off;
    if (wait_cycles > max_snoop_response) max_snoop_response = wait_cycles;
    waits.push_back('{hart, snoop.snoop.addr, snoop.snoop.op, snoop.presented, snoop.held_off, wait_cycles});
    if (wait_cycles > snoop_budget && !snoop.overdue)
      sfl_tb_log::error($sformatf("l2 %0d: %s of line %h presented in cycle %0d answered after %0d cycles (%0d more held off by the L2), bound %0d",
                                  hart, snoop.snoop.op.name(), snoop.snoop.addr, snoop.presented, wait_cycles,
                                  snoop.held_off, snoop_budget));
  endfunction

  function void sample_snoop_response(sfl_tb_l2_port port, l2_snp_rsp_t rsp, bit accepted);
    int hart = port.hart;
    int id = int'(rsp.id);
    sfl_tb_snoop_t snoop;
    sfl_tb_dir_line entry;
    if (!port.snoop_open.exists(id)) begin
      sfl_tb_log::error($sformatf("l2 %0d: snoop response with id %0d, which is not open", hart, id));
      return;
    end
    snoop = port.snoop_open[id];
    snoop.answered = 1;
    port.snoop_open[id] = snoop;
    if (!accepted) return;
    if (rsp.has_data && !rsp.last) begin
      if (snoop.have_first || rsp.beat)
        sfl_tb_log::error($sformatf("l2 %0d: snoop response id %0d beats out of order", hart, id));
      snoop.first_beat = rsp.data;
      snoop.have_first = 1;
      port.snoop_open[id] = snoop;
      return;
    end
    if (rsp.has_data && (!snoop.have_first || !rsp.beat))
      sfl_tb_log::error($sformatf("l2 %0d: snoop response id %0d ends without beat 0", hart, id));
    port.snoop_open.delete(id);
    time_answer(hart, snoop);
    entry = dir(snoop.snoop.addr);
    sfl_tb_log::debug($sformatf("l2 %0d: %s line %h answered %s data %0d, owner %0d sharers %b", hart,
                                snoop.snoop.op.name(), snoop.snoop.addr, rsp.state.name(), rsp.has_data, entry.owner,
                                entry.sharers));
    if (snoop.snoop.op == SNP_TO_INVALID && rsp.state != MESI_I)
      sfl_tb_log::error($sformatf("l2 %0d: SnpToInvalid of line %h answered %s", hart, snoop.snoop.addr,
                                  rsp.state.name()));
    if (snoop.snoop.op == SNP_TO_SHARED && !(rsp.state inside {MESI_S, MESI_I}))
      sfl_tb_log::error($sformatf("l2 %0d: SnpToShared of line %h answered %s", hart, snoop.snoop.addr,
                                  rsp.state.name()));
    if (rsp.has_data) begin
      logic [511:0] data = {rsp.data, snoop.first_beat};
      if (entry.owner != hart)
        sfl_tb_log::error($sformatf("l2 %0d: snoop data for line %h from a hart that does not own it (a WriteBack or Evict overtook its snoop answer)",
                                    hart, snoop.snoop.addr));
      if (refmodel != null) refmodel.observe_l2_data(hart, snoop.snoop.addr, data, "snoop data");
      memory.write_line(snoop.snoop.addr, data);
    end
    answers.push_back('{hart, snoop.snoop.addr, snoop.snoop.op, rsp.state, rsp.has_data, entry.owner == hart,
                        sfl_tb_log::cycle});

    // A snoop sent ahead of a fill and served before it leaves the granted copy alone
    if (snoop.crossing && rsp.state == MESI_I && !rsp.has_data) begin
      crossings_before_fill++;
      if (snoop.txn.snoops_open != 0) snoop.txn.snoops_open--;
      if (snoop.txn.filled && snoop.txn.snoops_open == 0 && snoop.txn.state != TXN_DONE) close_fill(snoop.txn);
      return;
    end

    // Let another agent write the line once the snoop took this copy
    if (write_after_snoop.exists(snoop.snoop.addr) && snoop.snoop.op == SNP_TO_INVALID) begin
      memory.write_line(snoop.snoop.addr, write_after_snoop[snoop.snoop.addr]);
      write_after_snoop.delete(snoop.snoop.addr);
    end
    if (entry.owner == hart) begin
      entry.owner = -1;
      if (rsp.state == MESI_S) entry.sharers[hart] = 1;
      else if (!rsp.has_data) begin
        entry.awaited[hart] = 1;
        entry.awaited_since[hart] = sfl_tb_log::cycle;
      end
    end else begin
      if (rsp.state == MESI_S && !entry.sharers[hart])
        sfl_tb_log::error($sformatf("l2 %0d: keeps line %h in S, but the directory has no copy there (a WriteBack or Evict overtook its snoop answer)",
                                    hart, snoop.snoop.addr));
      if (entry.sharers[hart] && rsp.state == MESI_I) snooped_out[hart][snoop.snoop.addr] = 1;
      entry.sharers[hart] = rsp.state == MESI_S;
    end
    if (snoop.txn.snoops_open != 0) snoop.txn.snoops_open--;
    if (snoop.crossing && snoop.txn.filled && snoop.txn.snoops_open == 0 && snoop.txn.state != TXN_DONE)
      close_fill(snoop.txn);
  endfunction

endclass
