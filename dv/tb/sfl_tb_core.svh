// Core model: dispatch, out-of-order issue, commit, kill and replay

typedef class sfl_tb_walker;

typedef enum int {
  TAG_NONE,
  TAG_HIT,
  TAG_FORWARD,
  TAG_MISS,
  TAG_SPLIT
} sfl_tb_tag_e;

class sfl_tb_op;
  longint unsigned order;
  int unsigned     serial;
  mop_type_e       mtype;
  mem_size_e       size;
  bit              is_unsigned;
  logic [63:0]     va;
  logic [63:0]     data;
  logic [63:0]     pc;
  sfl_tb_tag_e     tag;
  int              addr_delay = -1;
  int              data_delay = -1;
  longint unsigned dispatch_at;
  longint unsigned issue_at;
  int              pair_id = -1;
  int              load_pipe = -1;
  bit              aq;
  bit              rl;
  amo_op_e         amo_op;
  cbo_op_e         cbo_op;
  bit              prefetch_write;
  fence_set_t      fence_pred = '{i: 1'b1, o: 1'b1, r: 1'b1, w: 1'b1};
  fence_set_t      fence_succ = '{i: 1'b1, o: 1'b1, r: 1'b1, w: 1'b1};
  bit              fault_free;

  // Dispatch state
  bit              dispatched;
  rob_idx_t        rob;
  lq_ptr_t         lq_ptr;
  sq_ptr_t         sq_ptr;
  longint unsigned dispatch_cycle;
  longint unsigned addr_ready_cycle;
  longint unsigned data_ready_cycle;
  logic [63:0]     base;
  logic [11:0]     imm;
  bit              addr_issued;
  bit              data_issued;
  bit              addr_on_port;
  bit              data_on_port;
  longint unsigned addr_issue_cycle;
  longint unsigned data_issue_cycle;
  bit              done;
  bit              faulted;
  bit              killed;
  longint unsigned done_cycle;
  logic [63:0]     expected;
  logic [7:0]      own_mask;
  logic [63:0]     seen;
  int unsigned     store_id;
  logic [47:0]     pa;
  fault_t          expect_fault;
  logic [63:0]     expect_tval;
  bit              expect_at_retire;
  bit              sq_committed;
  longint unsigned sq_commit_cycle;
  fault_t          seen_fault;
  logic [63:0]     seen_tval;

  function sfl_tb_op copy_static();
    sfl_tb_op twin = new();
    twin.order = order;
    twin.mtype = mtype;
    twin.size = size;
    twin.is_unsigned = is_unsigned;
    twin.va = va;
    twin.data = data;
    twin.pc = pc;
    twin.tag = tag;
    twin.addr_delay = addr_delay;
    twin.data_delay = data_delay;
    twin.dispatch_at = dispatch_at;
    twin.issue_at = issue_at;
    twin.pair_id = pair_id;
    twin.load_pipe = load_pipe;
    twin.aq = aq;
    twin.rl = rl;
    twin.amo_op = amo_op;
    twin.cbo_op = cbo_op;
    twin.prefetch_write = prefetch_write;
    twin.fence_pred = fence_pred;
    twin.fence_succ = fence_succ;
    twin.fault_free = fault_free;
    return twin;
  endfunction

  function int unsigned bytes();
    return 1 << size;
  endfunction

  function bit is_atomic();
    return mtype inside {MOP_AMO, MOP_LR, MOP_SC};
  endfunction

  function bit on_load_port();
    return mtype inside {MOP_LOAD, MOP_PREFETCH, MOP_AMO, MOP_LR, MOP_SC};
  endfunction

  function bit on_store_port();
    return mtype inside {MOP_STORE, MOP_CBO};
  endfunction

  function bit needs_data();
    return mtype inside {MOP_STORE, MOP_AMO, MOP_SC};
  endfunction

  // Store-type access for fault causes and permissions
  function bit writes();
    return mtype inside {MOP_STORE, MOP_AMO, MOP_SC, MOP_CBO};
  endfunction

  function string describe();
    string kind = mtype.name();
    if (mtype == MOP_AMO) kind = {amo_op.name(), size == SIZE_W ? ".W" : ".D"};
    else if (mtype == MOP_CBO) kind = cbo_op.name();
    return $sformatf("%s rob %0d.%0d va %h size %0d order %0d", kind, rob.wrap, rob.idx, va, bytes(), order);
  endfunction
endclass

// Stimulus source: returns the next op in stream order, or null when done
virtual class sfl_tb_stimulus;
  pure virtual function sfl_tb_op next_op(int hart);

  // A program that branches on a result holds dispatch until that op has retired
  virtual function bit waiting(int hart);
    return 0;
  endfunction

  virtual function void retired(int hart, sfl_tb_op op);
  endfunction
endclass

// Knobs of one core model
class sfl_tb_core_knobs;
  int unsigned dispatch_idle_pct = 10;
  int unsigned issue_delay_max = 6;
  int unsigned issue_idle_pct = 10;
  int unsigned commit_idle_pct = 10;
  int unsigned kill_pct = 0;
  int unsigned kill_inclusive_pct = 50;
  int unsigned kill_discard_pct = 50;
  int unsigned rob_gap_max = 2;
  int unsigned window = 160;
  int unsigned oldest_first_pct = 0;
  bit          full_width = 0;
  bit          sc_strict = 1;
endclass

// Reservation of the hart as the core sees it from the ports
typedef enum int {
  RES_NONE,
  RES_VALID,
  RES_GONE,
  RES_EITHER
} sfl_tb_reservation_e;

class sfl_tb_core;
  localparam int unsigned RESERVATION_WINDOW = 64;

  int hart;
  virtual sfl_lsu_if vif;
  sfl_tb_refmodel refmodel;
  sfl_tb_stimulus stimulus;
  sfl_tb_core_knobs knobs;
  int unsigned lq_depth;
  int unsigned sq_depth;

  sfl_tb_op stream[$];
  int unsigned dispatched_count;
  bit stimulus_done;
  longint unsigned next_order;
  int unsigned next_serial;
  logic [8:0] rob_next;
  lq_ptr_t lq_tail;
  sq_ptr_t sq_tail;
  sfl_tb_op by_rob[int];

  // Per-cycle drive state
  sfl_tb_op dispatch_slots[$];
  sfl_tb_op load_port[2];
  sfl_tb_op store_port;
  sfl_tb_op data_port;
  bit kill_now;
  kill_t kill_now_value;
  bit kill_last;
  kill_t kill_last_value;
  bit replay_pending;
  rob_idx_t replay_pending_rob;
  longint unsigned replay_seen_cycle;
  int unsigned commits_now;

  // Progress and statistics
  longint unsigned last_progress_cycle;
  int unsigned retired_loads;
  int unsigned committed_stores;
  int unsigned kills;
  int unsigned replays;
  int unsigned loads_done;
  int unsigned dispatch_short;
  int unsigned load_port_stalls;
  int unsigned store_port_stalls;
  int unsigned wb_per_pipe[2];
  int unsigned stores_done;
  int unsigned latency[sfl_tb_tag_e][int];
  longint unsigned pair_store_issue[int];
  longint unsigned pair_load_issue[int];
  bit fault_allowed_line[logic [41:0]];
  bit keep_retired;
  sfl_tb_op retired_ops[$];
  longint forced_kill_order = -1;
  bit trap_pending;
  rob_idx_t trap_rob;
  sfl_tb_op trapped_ops[$];

  // Translation reference, or none for Bare with no faults
  sfl_tb_walker translator;

  // Atomics
  sfl_tb_reservation_e reservation;
  logic [47:0] reservation_addr;
  longint unsigned reservation_cycle;
  string reservation_why;
  bit apply_pending;
  logic [41:0] snoop_line[int];
  logic [63:0] reservation_value;
  int unsigned reservation_bytes;
  int unsigned amo_results;
  int unsigned sc_results[2];
  int unsigned faults_seen[int];
  int unsigned prefetches_done;
  int unsigned cbos_done;

  // Committed ops in program order
  bit log_commits;
  sfl_tb_op committed_ops[$];

  function new(int index, virtual sfl_lsu_if port, sfl_tb_refmodel model, int unsigned lq_size,
               int unsigned sq_size);
    hart = index;
    vif = port;
    refmodel = model;
    lq_depth = lq_size;
    sq_depth = sq_size;
    knobs = new();
    restart();
  endfunction

  // Drop everything in flight, as after a reset
  function void restart();
    stream.delete();
    by_rob.delete();
    dispatched_count = 0;
    rob_next = '0;
    lq_tail = '0;
    sq_tail = '0;
    load_port[0] = null;
    load_port[1] = null;
    store_port = null;
    data_port = null;
    kill_now = 0;
    kill_last = 0;
    replay_pending = 0;
    trap_pending = 0;
    dispatch_slots.delete();
    reservation = RES_NONE;
    snoop_line.delete();
    last_progress_cycle = sfl_tb_log::cycle;
  endfunction

  function bit idle();
    return (stimulus == null || stimulus_done) && stream.size() == 0;
  endfunction

  function int unsigned inflight();
    return dispatched_count;
  endfunction

  static function lq_ptr_t lq_next(lq_ptr_t ptr, int unsigned depth);
    if (ptr.idx == lq_idx_t'(depth - 1)) return '{wrap: !ptr.wrap, idx: '0};
    return '{wrap: ptr.wrap, idx: ptr.idx + 1'b1};
  endfunction

  static function sq_ptr_t sq_next(sq_ptr_t ptr, int unsigned depth);
    if (ptr.idx == sq_idx_t'(depth - 1)) return '{wrap: !ptr.wrap, idx: '0};
    return '{wrap: ptr.wrap, idx: ptr.idx + 1'b1};
  endfunction

  static function bit covers(kill_t kill, rob_idx_t rob);
    return rob_older(kill.rob, rob) || (kill.inclusive && kill.rob == rob);
  endfunction

  // Value a load must write back: bytes placed, then sign or zero extended
  static function logic [63:0] extend(logic [63:0] raw, mem_size_e size, bit is_unsigned);
    case (size)
      SIZE_B: return is_unsigned ? {56'h0, raw[7:0]} : {{56{raw[7]}}, raw[7:0]};
      SIZE_H: return is_unsigned ? {48'h0, raw[15:0]} : {{48{raw[15]}}, raw[15:0]};
      SIZE_W: return is_unsigned ? {32'h0, raw[31:0]} : {{32{raw[31]}}, raw[31:0]};
      default: return raw;
    endcase
  endfunction

  // Fill the stream up to the dispatch point
  function void refill(int unsigned wanted);
    if (stimulus == null) return;
    while (!stimulus_done && stream.size() < dispatched_count + wanted) begin
      sfl_tb_op op;
      if (stimulus.waiting(hart)) break;
      op = stimulus.next_op(hart);
      if (op == null) begin
        stimulus_done = 1;
        break;
      end
      op.order = next_order++;
      if (op.pc == 0) op.pc = 64'h8000_0000 + 64'(op.order * 4);
      stream.push_back(op);
    end
  endfunction

  function int unsigned lq_used();
    int unsigned count = 0;
    for (int i = 0; i < dispatched_count; i++) if (mop_uses_lq(stream[i].mtype)) count++;
    return count;
  endfunction

  function int unsigned sq_uncommitted();
    int unsigned count = 0;
    for (int i = 0; i < dispatched_count; i++) if (mop_uses_sq(stream[i].mtype) && !stream[i].sq_committed) count++;
    return count;
  endfunction

  // -------------------------------------------------------------------------
  // Drive phase
  // -------------------------------------------------------------------------

  function void drive();
    kill_last = kill_now;
    kill_last_value = kill_now_value;
    kill_now = 0;
    drive_commit();
    drive_kill();
    drive_issue();
    drive_dispatch();
  endfunction

  // Retire loads and commit up to two stores, in order
  function void drive_commit();
    int unsigned stores = 0;
    int unsigned retired = 0;
    lq_ptr_t retire_ptr;
    commits_now = 0;
    if (!sfl_tb_random::chance(knobs.commit_idle_pct)) begin
      while (retired < 4 && stream.size() != 0 && dispatched_count != 0) begin
        sfl_tb_op op = stream[0];
        bit ready;
        if (replay_pending && op.rob == replay_pending_rob) break;

        // An atomic that faults after its commit traps at the head; younger ops are killed next
        if (op.faulted && op.sq_committed) begin
          trapped_ops.push_back(op);
          trap_pending = 1;
          trap_rob = op.rob;
          by_rob.delete(int'(op.rob));
          void'(stream.pop_front());
          dispatched_count--;
          last_progress_cycle = sfl_tb_log::cycle;
          break;
        end
        if (op.faulted) break;
        case (op.mtype)
          MOP_LOAD, MOP_PREFETCH: ready = op.done;
          MOP_STORE: ready = op.done && op.data_issued && stores < 2;
          MOP_CBO: ready = op.done && stores < 2;
          MOP_AMO, MOP_LR, MOP_SC: begin
            // Commit the SQ slot at the head, then hold the head until the result
            if (!op.sq_committed) begin
              if (stores >= 2 || !op.addr_issued || (op.needs_data() && !op.data_issued)) break;
              op.sq_committed = 1;
              op.sq_commit_cycle = sfl_tb_log::cycle;
              if (refmodel.shared_words) refmodel.atomic_committed();
              stores++;
              sfl_tb_log::debug($sformatf("core %0d: commit %s", hart, op.describe()));
              last_progress_cycle = sfl_tb_log::cycle;
              break;
            end
            ready = op.done;
          end
          default: ready = stores < 2;
        endcase
        if (!ready) break;
        if (mop_uses_sq(op.mtype) && !op.is_atomic()) begin
          stores++;
          if (op.mtype == MOP_STORE) begin
            sfl_tb_log::debug($sformatf("core %0d: commit store %0d %s data %h", hart, op.store_id, op.describe(),
                                        op.data));
            refmodel.store_commit(hart, op.store_id);
            committed_stores++;
          end else if (op.mtype == MOP_CBO) begin
            commit_cbo(op);
          end
        end else if (op.mtype == MOP_PREFETCH) begin
          prefetches_done++;
        end else if (op.mtype == MOP_LOAD) begin
          check_retiring_load(op);
          refmodel.load_retire(hart, op.pa, op.seen);
          retired_loads++;
        end
        refmodel.retire_event(hart, op.mtype, op.pa, op.bytes(), op.seen, op.data, op.amo_op, op.aq, op.rl,
                              op.fence_pred, op.fence_succ);
        if (keep_retired) retired_ops.push_back(op);
        if (stimulus != null) stimulus.retired(hart, op);
        by_rob.delete(int'(op.rob));
        if (log_commits) committed_ops.push_back(op);
        void'(stream.pop_front());
        dispatched_count--;
        retired++;
        last_progress_cycle = sfl_tb_log::cycle;
      end
    end
    commits_now = stores;
    vif.st_commit_count = 2'(stores);
    retire_ptr = lq_tail;
    for (int i = 0; i < dispatched_count; i++) begin
      if (mop_uses_lq(stream[i].mtype)) begin
        retire_ptr = stream[i].lq_ptr;
        break;
      end
    end
    vif.ld_retire_ptr = retire_ptr;
    vif.rob_head = dispatched_count != 0 ? stream[0].rob : rob_idx_t'(rob_next);
  endfunction

  // A CBO.ZERO writes its line; the other CBOs end a reservation of their line
  function void commit_cbo(sfl_tb_op op);
    cbos_done++;
    if (op.cbo_op == CBO_ZERO) begin
      refmodel.store_commit(hart, op.store_id);
      committed_stores++;
    end
    if (op.cbo_op != CBO_ZERO) lose_reservation(op.pa[47:6], $sformatf("%s", op.cbo_op.name()));
  endfunction

  // Kill on a replay, on a faulted load at the head, or on a random misprediction
  function void drive_kill();
    int first = -1;
    bit discard = 0;
    bit drop_head = 0;
    if (replay_pending) begin
      for (int i = 0; i < dispatched_count; i++) begin
        if (stream[i].rob == replay_pending_rob) first = i;
      end
      if (first < 0) begin
        sfl_tb_log::error($sformatf("core %0d: replay names rob %0d.%0d, which is not in flight", hart,
                                    replay_pending_rob.wrap, replay_pending_rob.idx));
        replay_pending = 0;
      end else begin
        kill_now_value = '{rob: replay_pending_rob, inclusive: 1'b1};
        replays++;
      end
    end else if (trap_pending) begin
      trap_pending = 0;
      if (dispatched_count != 0) begin
        first = 0;
        kill_now_value = '{rob: trap_rob, inclusive: 1'b0};
      end
    end else if (dispatched_count != 0 && stream[0].faulted && !stream[0].sq_committed) begin
      first = 0;
      kill_now_value = '{rob: stream[0].rob, inclusive: 1'b1};
      // The trap handler skips an op whose fault the test expected; a bus error runs it again
      drop_head = stream[0].expect_fault.valid || stream[0].fault_free;
    end else if (forced_kill_order >= 0) begin
      // A directed wrong path: kill from one op on and never dispatch it again
      for (int i = 0; i < dispatched_count; i++) if (stream[i].order == forced_kill_order) first = i;
      if (first >= 0 && stream[first].sq_committed) begin
        sfl_tb_log::error($sformatf("core %0d: forced kill of order %0d, which is committed", hart,
                                    forced_kill_order));
        first = -1;
      end else if (first >= 0) begin
        kill_now_value = '{rob: stream[first].rob, inclusive: 1'b1};
        discard = 1;
        kills++;
      end else begin
        sfl_tb_log::error($sformatf("core %0d: forced kill of order %0d, which is not in flight", hart,
                                    forced_kill_order));
      end
      forced_kill_order = -1;
    end else if (knobs.kill_pct != 0 && dispatched_count > 1 && sfl_tb_random::chance(knobs.kill_pct)) begin
      int point = $urandom_range(dispatched_count - 1);
      if (sfl_tb_random::chance(knobs.kill_inclusive_pct)) begin
        first = point;
        kill_now_value = '{rob: stream[point].rob, inclusive: 1'b1};
      end else if (point + 1 < dispatched_count) begin
        first = point + 1;
        kill_now_value = '{rob: stream[point].rob, inclusive: 1'b0};
      end

      // Start the kill after the committed ops at the head, which a kill never reaches
      while (first >= 0 && stream[first].sq_committed) begin
        kill_now_value = '{rob: stream[first].rob, inclusive: 1'b0};
        first = first + 1 < dispatched_count ? first + 1 : -1;
      end
      discard = sfl_tb_random::chance(knobs.kill_discard_pct);
      if (first >= 0) kills++;
    end
    vif.kill_valid = 1'b0;
    vif.kill = kill_now_value;
    if (first < 0) return;
    for (int i = first; i < dispatched_count; i++) begin
      if (stream[i].sq_committed)
        sfl_tb_log::error($sformatf("core %0d: kill of rob %0d.%0d inclusive %0d would cover committed %s", hart,
                                    kill_now_value.rob.wrap, kill_now_value.rob.idx, kill_now_value.inclusive,
                                    stream[i].describe()));
    end
    kill_now = 1;
    replay_pending = 0;
    vif.kill_valid = 1'b1;
    vif.kill = kill_now_value;
    // Keep the reservation, because the committed LR that set it is never covered by a kill
    sfl_tb_log::debug($sformatf("core %0d: kill from %s, rob %0d.%0d inclusive %0d, drop %0d", hart,
                                stream[first].describe(), kill_now_value.rob.wrap, kill_now_value.rob.idx,
                                kill_now_value.inclusive, drop_head));
    if (drop_head) trapped_ops.push_back(stream[first]);
    refmodel.kill(hart, stream[first].order);
    rob_next = stream[first].rob;
    lq_tail = stream[first].lq_ptr;
    sq_tail = stream[first].sq_ptr;
    for (int i = first; i < dispatched_count; i++) begin
      by_rob.delete(int'(stream[i].rob));
      stream[i].killed = 1;
      stream[i] = stream[i].copy_static();
    end
    dispatched_count = first;
    if (drop_head) stream.delete(first);
    if (discard) begin
      while (stream.size() > first) void'(stream.pop_back());
    end
    for (int p = 0; p < 2; p++) if (load_port[p] != null && load_port[p].killed) load_port[p] = null;
    if (store_port != null && store_port.killed) store_port = null;
    if (data_port != null && data_port.killed) data_port = null;
  endfunction

  function sfl_tb_op pick(bit want_load, bit want_data, int pipe = -1);
    sfl_tb_op candidates[$];
    for (int i = 0; i < dispatched_count; i++) begin
      sfl_tb_op op = stream[i];
      if (want_load) begin
        if (!op.on_load_port() || op.addr_issued || op.addr_on_port) continue;
        if (op.load_pipe >= 0 && op.load_pipe != pipe) continue;
        if (sfl_tb_log::cycle < op.addr_ready_cycle) continue;
      end else if (!want_data) begin
        if (!op.on_store_port() || op.addr_issued || op.addr_on_port) continue;
        if (sfl_tb_log::cycle < op.addr_ready_cycle) continue;
      end else begin
        if (!op.needs_data() || op.data_issued || op.data_on_port) continue;
        if (op.is_atomic() && (op.done || op.faulted)) continue;
        if (sfl_tb_log::cycle < op.data_ready_cycle) continue;
      end
      if ((want_data ? op.data_delay : op.addr_delay) >= 0 || (!want_data && op.issue_at != 0)) return op;
      candidates.push_back(op);
    end
    if (candidates.size() == 0) return null;
    if (sfl_tb_random::chance(knobs.oldest_first_pct)) return candidates[0];
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // Present issue ops, holding each until it is accepted
  function void drive_issue();
    for (int p = 0; p < 2; p++) begin
      if (load_port[p] == null && !sfl_tb_random::chance(knobs.issue_idle_pct)) begin
        load_port[p] = pick(1, 0, p);
        if (load_port[p] != null) load_port[p].addr_on_port = 1;
      end
      vif.ld_issue_valid[p] = load_port[p] != null;
      if (load_port[p] != null)
        vif.ld_issue[p] = '{lq_idx: load_port[p].lq_ptr.idx, base: load_port[p].base, imm: load_port[p].imm};
      else
        vif.ld_issue[p] = '{lq_idx: lq_idx_t'($urandom()), base: sfl_tb_random::word(), imm: imm_t'($urandom())};
    end
    if (store_port == null && !sfl_tb_random::chance(knobs.issue_idle_pct)) begin
      store_port = pick(0, 0);
      if (store_port != null) store_port.addr_on_port = 1;
    end
    vif.st_issue_valid = store_port != null;
    if (store_port != null)
      vif.st_issue = '{sq_idx: store_port.sq_ptr.idx, base: store_port.base, imm: store_port.imm};
    else
      vif.st_issue = '{sq_idx: sq_idx_t'($urandom()), base: sfl_tb_random::word(), imm: imm_t'($urandom())};
    // Withdraw the store data of an atomic op that has its result
    if (data_port != null && data_port.is_atomic() && (data_port.done || data_port.faulted)) begin
      data_port.data_on_port = 0;
      data_port = null;
    end
    if (data_port == null && !sfl_tb_random::chance(knobs.issue_idle_pct)) begin
      data_port = pick(0, 1);
      if (data_port != null) data_port.data_on_port = 1;
    end
    vif.std_valid = data_port != null;
    if (data_port != null) vif.std = '{sq_idx: data_port.sq_ptr.idx, data: data_port.data};
    else vif.std = '{sq_idx: sq_idx_t'($urandom()), data: sfl_tb_random::word()};
  endfunction

  function logic [8:0] rob_distance();
    if (dispatched_count == 0) return '0;
    return rob_next - 9'(stream[0].rob);
  endfunction

  // Offer up to three ops in stream order
  function void drive_dispatch();
    int unsigned wanted;
    lq_ptr_t lq = lq_tail;
    sq_ptr_t sq = sq_tail;
    logic [8:0] rob = rob_next;
    dispatch_slots.delete();
    vif.dispatch_valid = '0;
    for (int s = 0; s < DISPATCH_W; s++) vif.dispatch_uop[s] = dispatch_uop_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    if (kill_now || kill_last) return;
    if (sfl_tb_random::chance(knobs.dispatch_idle_pct)) return;
    wanted = knobs.full_width ? DISPATCH_W : $urandom_range(1, DISPATCH_W);
    refill(wanted);
    for (int s = 0; s < wanted; s++) begin
      sfl_tb_op op;
      dispatch_uop_t uop;
      if (dispatched_count + s >= stream.size()) break;
      if (rob_distance() + 9'(4 * (s + 1)) >= 9'(knobs.window)) break;
      op = stream[dispatched_count + s];
      if (op.dispatch_at > sfl_tb_log::cycle) break;
      op.rob = rob_idx_t'(rob);
      op.lq_ptr = lq;
      op.sq_ptr = sq;
      uop = '0;
      uop.rob = op.rob;
      uop.mtype = op.mtype;
      uop.size = op.size;
      uop.is_unsigned = op.is_unsigned;
      uop.lq_ptr = lq;
      uop.sq_ptr = sq;
      uop.pc = op.pc;
      uop.aq = op.aq;
      uop.rl = op.rl;
      uop.amo_op = op.amo_op;
      uop.cbo_op = op.cbo_op;
      uop.prefetch_write = op.prefetch_write;
      if (op.mtype == MOP_FENCE) begin
        uop.fence_pred = op.fence_pred;
        uop.fence_succ = op.fence_succ;
      end else if (op.mtype == MOP_FENCE_TSO) begin
        uop.fence_pred = '{i: 1'b0, o: 1'b0, r: 1'b1, w: 1'b1};
        uop.fence_succ = '{i: 1'b0, o: 1'b0, r: 1'b1, w: 1'b1};
      end
      vif.dispatch_uop[s] = uop;
      vif.dispatch_valid[s] = 1'b1;
      dispatch_slots.push_back(op);
      if (mop_uses_lq(op.mtype)) lq = lq_next(lq, lq_depth);
      if (mop_uses_sq(op.mtype)) sq = sq_next(sq, sq_depth);
      rob = rob + 9'(1 + $urandom_range(knobs.rob_gap_max));
    end
  endfunction

  // -------------------------------------------------------------------------
  // Sample phase
  // -------------------------------------------------------------------------

  function void sample();
    sample_dispatch();
    sample_issue();
    sample_results();
  endfunction

  // Expected fault and physical address of an op at dispatch
  function void expect_outcome(sfl_tb_op op);
    op.pa = op.va[47:0];
    op.expect_fault = '0;
    op.expect_tval = '0;
    if (op.is_atomic() && (op.va & 64'(op.bytes() - 1)) != 0) begin
      op.expect_fault = '{valid: 1'b1, cause: op.mtype == MOP_LR ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED};
      op.expect_tval = op.va;
      return;
    end
    if (translator != null) translator.expect_access(op);
    else if (vif.xlate_cfg.mode != SATP_BARE && vif.xlate_cfg.priv != PRIV_M)
      sfl_tb_log::error($sformatf("core %0d: %s dispatched under translation, but the core model has no translation reference",
                                  hart, op.describe()));
    if (op.mtype == MOP_PREFETCH) op.expect_fault = '0;
  endfunction

  function bit atomic_in_flight();
    for (int i = 0; i < dispatched_count; i++) if (stream[i].is_atomic() && !stream[i].done) return 1;
    return 0;
  endfunction

  function void accept_op(sfl_tb_op op);
    longint unsigned now = sfl_tb_log::cycle;
    op.dispatched = 1;
    op.serial = next_serial++;
    op.dispatch_cycle = now;
    op.addr_ready_cycle = now + (op.addr_delay >= 0 ? op.addr_delay : $urandom_range(knobs.issue_delay_max));
    if (op.issue_at != 0) op.addr_ready_cycle = op.issue_at > now ? op.issue_at : now;
    op.data_ready_cycle = now + (op.data_delay >= 0 ? op.data_delay : $urandom_range(knobs.issue_delay_max));
    op.imm = imm_t'($urandom());
    op.base = op.va - {{52{op.imm[11]}}, op.imm};
    expect_outcome(op);
    if (op.mtype == MOP_LOAD) begin
      logic [63:0] raw;
      refmodel.load_expect(hart, op.pa, op.bytes(), raw, op.own_mask);
      op.expected = extend(raw, op.size, op.is_unsigned);
      op.expect_at_retire = atomic_in_flight();
    end else if (op.mtype == MOP_STORE) begin
      op.store_id = refmodel.new_store_id();
      refmodel.store_dispatch(hart, op.store_id, op.order, op.pa, op.bytes(), op.data);
    end else if (op.mtype == MOP_CBO && op.cbo_op == CBO_ZERO) begin
      op.store_id = refmodel.new_store_id();
      refmodel.store_dispatch(hart, op.store_id, op.order, {op.pa[47:6], 6'h0}, 64, 64'h0);
    end else if (!mop_uses_lq(op.mtype) && op.mtype != MOP_STORE && op.mtype != MOP_CBO) begin
      op.done = 1;
    end
    by_rob[int'(op.rob)] = op;
    last_progress_cycle = now;
    rob_next = op.rob + 9'(1 + $urandom_range(knobs.rob_gap_max));
    if (mop_uses_lq(op.mtype)) lq_tail = lq_next(op.lq_ptr, lq_depth);
    else lq_tail = op.lq_ptr;
    if (mop_uses_sq(op.mtype)) sq_tail = sq_next(op.sq_ptr, sq_depth);
    else sq_tail = op.sq_ptr;
    dispatched_count++;
  endfunction

  function void sample_dispatch();
    int unsigned count = int'(vif.dispatch_ready);
    int unsigned accepted;
    if (!vif.rst_n) return;
    if ((kill_now || kill_last) && count != 0)
      sfl_tb_log::error($sformatf("core %0d: dispatch_ready_o is %0d in a kill cycle or the cycle after it", hart,
                                  count));
    accepted = count < dispatch_slots.size() ? count : dispatch_slots.size();
    if (accepted < dispatch_slots.size()) dispatch_short++;
    for (int s = 0; s < accepted; s++) begin
      if (lq_used() + (mop_uses_lq(dispatch_slots[s].mtype) ? 1 : 0) > lq_depth)
        sfl_tb_log::error($sformatf("core %0d: dispatch accepted with all %0d LQ entries in use", hart, lq_depth));
      if (sq_uncommitted() + (mop_uses_sq(dispatch_slots[s].mtype) ? 1 : 0) > sq_depth)
        sfl_tb_log::error($sformatf("core %0d: dispatch accepted with all %0d SQ entries uncommitted", hart,
                                    sq_depth));
      accept_op(dispatch_slots[s]);
    end
  endfunction

  function void sample_issue();
    for (int p = 0; p < 2; p++) if (load_port[p] != null && !vif.ld_issue_ready[p]) load_port_stalls++;
    if (store_port != null && !vif.st_issue_ready) store_port_stalls++;
    for (int p = 0; p < 2; p++) begin
      if (load_port[p] != null && vif.ld_issue_ready[p]) begin
        load_port[p].addr_issued = 1;
        load_port[p].addr_on_port = 0;
        load_port[p].addr_issue_cycle = sfl_tb_log::cycle;
        if (load_port[p].pair_id >= 0 && !pair_load_issue.exists(load_port[p].pair_id))
          pair_load_issue[load_port[p].pair_id] = sfl_tb_log::cycle;
        load_port[p] = null;
      end
    end
    if (store_port != null && vif.st_issue_ready) begin
      store_port.addr_issued = 1;
      store_port.addr_on_port = 0;
      store_port.addr_issue_cycle = sfl_tb_log::cycle;
      if (store_port.pair_id >= 0 && !pair_store_issue.exists(store_port.pair_id))
        pair_store_issue[store_port.pair_id] = sfl_tb_log::cycle;
      store_port = null;
    end
    if (data_port != null && vif.std_ready) begin
      data_port.data_issued = 1;
      data_port.data_on_port = 0;
      data_port.data_issue_cycle = sfl_tb_log::cycle;
      data_port = null;
    end
  endfunction

  // Decide whether a result may name a killed op
  function bit killed_recently(rob_idx_t rob);
    return kill_now && covers(kill_now_value, rob);
  endfunction

  function void sample_results();
    if (!vif.rst_n) return;
    for (int p = 0; p < 2; p++) begin
      if (vif.ld_wb_valid[p] === 1'b1) sample_writeback(p, vif.ld_wb[p]);
      else if (vif.ld_wb_valid[p] !== 1'b0)
        sfl_tb_log::error($sformatf("core %0d: ld_wb_valid_o[%0d] is unknown", hart, p));
    end
    if (vif.st_done_valid === 1'b1) sample_store_done(vif.st_done);
    if (vif.replay_valid === 1'b1) sample_replay(vif.replay_rob);
    if (vif.amo_done_valid === 1'b1) sample_amo_done(vif.amo_done);
    else if (vif.amo_done_valid !== 1'b0) sfl_tb_log::error($sformatf("core %0d: amo_done_valid_o is unknown", hart));
    observe_l2();
  endfunction

  // Compare a reported fault with the expected one; returns 1 when the op took an allowed fault
  function bit check_fault(sfl_tb_op op, fault_t fault, logic [63:0] tval, string port);
    op.seen_fault = fault;
    op.seen_tval = tval;
    if (fault.valid) faults_seen[int'(fault.cause)]++;
    if (!fault.valid) begin
      if (op.expect_fault.valid && !op.fault_free)
        sfl_tb_log::error($sformatf("core %0d: %s completes on %s without the expected fault %s (tval %h)", hart,
                                    op.describe(), port, op.expect_fault.cause.name(), op.expect_tval));
      return 0;
    end
    if (fault.cause == EXC_LOAD_ACCESS && fault_allowed(op) && !op.expect_fault.valid) return 1;
    if (op.fault_free && !op.expect_fault.valid) return 1;
    if (!op.expect_fault.valid) begin
      sfl_tb_log::error($sformatf("core %0d: %s faults on %s with cause %0d, tval %h, but no fault was expected (pa %h)",
                                  hart, op.describe(), port, fault.cause, tval, op.pa));
      return 1;
    end
    if (fault.cause != op.expect_fault.cause || tval != op.expect_tval)
      sfl_tb_log::error($sformatf("core %0d: %s faults on %s with cause %0d, tval %h; expected cause %0d, tval %h", hart,
                                  op.describe(), port, fault.cause, tval, op.expect_fault.cause, op.expect_tval));
    return 1;
  endfunction

  function bit result_for(rob_idx_t rob, string port, output sfl_tb_op op);
    op = null;
    if (!by_rob.exists(int'(rob))) begin
      if (!killed_recently(rob))
        sfl_tb_log::error($sformatf("core %0d: %s names rob %0d.%0d, which is not in flight", hart, port, rob.wrap,
                                    rob.idx));
      return 0;
    end
    op = by_rob[int'(rob)];
    if (!op.addr_issued) begin
      sfl_tb_log::error($sformatf("core %0d: %s for %s before its issue", hart, port, op.describe()));
      return 0;
    end
    if (op.done || op.faulted) begin
      sfl_tb_log::error($sformatf("core %0d: %s for %s a second time", hart, port, op.describe()));
      return 0;
    end
    return 1;
  endfunction

  function void sample_writeback(int p, load_wb_t wb);
    sfl_tb_op op;
    string port = $sformatf("ld_wb[%0d]", p);
    if (!result_for(wb.rob, port, op)) return;
    if (!(op.mtype inside {MOP_LOAD, MOP_PREFETCH})) begin
      sfl_tb_log::error($sformatf("core %0d: %s writes back %s", hart, port, op.describe()));
      return;
    end
    op.done_cycle = sfl_tb_log::cycle;
    op.seen = wb.data;
    loads_done++;
    wb_per_pipe[p]++;
    last_progress_cycle = sfl_tb_log::cycle;
    if (op.mtype == MOP_PREFETCH) begin
      op.done = 1;
      sfl_tb_log::debug($sformatf("core %0d: %s written back on %s", hart, op.describe(), port));
      if (wb.fault.valid || wb.data != 0)
        sfl_tb_log::error($sformatf("core %0d: %s writes back data %h, fault %0d (cause %0d); a prefetch returns zero and never faults",
                                    hart, op.describe(), wb.data, wb.fault.valid, wb.fault.cause));
      return;
    end
    if (check_fault(op, wb.fault, wb.tval, port)) begin
      op.faulted = 1;
      return;
    end
    op.done = 1;
    latency[op.tag][int'(op.done_cycle - op.addr_issue_cycle)]++;
  endfunction

  // A written-back value may be wrong until the load retires, because the LSU corrects it by a replay
  function void check_retiring_load(sfl_tb_op op);
    string why;
    longint unsigned now = sfl_tb_log::cycle;
    if (op.expect_at_retire) begin
      op.expected = extend(refmodel.committed_view(hart, op.pa, op.bytes()), op.size, op.is_unsigned);
      if (refmodel.shared_words) op.own_mask = refmodel.committed_mask(hart, op.pa, op.bytes());
    end
    sfl_tb_log::cycle = op.done_cycle;
    if (!refmodel.check_load(hart, op.pa, op.bytes(), op.expected, op.own_mask, op.seen, why))
      sfl_tb_log::error($sformatf("core %0d: load %s issued in cycle %0d, written back in cycle %0d, retired in cycle %0d without a replay: %s",
                                  hart, op.describe(), op.addr_issue_cycle, op.done_cycle, now, why));
    sfl_tb_log::cycle = now;
  endfunction

  function bit fault_allowed(sfl_tb_op op);
    logic [47:0] last = op.pa + 48'(op.bytes() - 1);
    return fault_allowed_line.exists(op.pa[47:6]) || fault_allowed_line.exists(last[47:6]);
  endfunction

  function void sample_store_done(store_done_t done);
    sfl_tb_op op;
    if (!result_for(done.rob, "st_done", op)) return;
    if (!op.on_store_port()) begin
      sfl_tb_log::error($sformatf("core %0d: store completion for %s", hart, op.describe()));
      return;
    end
    op.done_cycle = sfl_tb_log::cycle;
    stores_done++;
    last_progress_cycle = sfl_tb_log::cycle;
    if (check_fault(op, done.fault, done.tval, "st_done")) op.faulted = 1;
    else op.done = 1;
  endfunction

  // Tell the reference model when no committed atomic of this hart is left without its result
  function void sample_amo_done(amo_done_t done);
    int key = int'(done.rob);
    bit pending = by_rob.exists(key) && by_rob[key].is_atomic() && by_rob[key].sq_committed && !by_rob[key].done &&
                  !by_rob[key].faulted;
    take_amo_done(done);
    if (pending && refmodel.shared_words) refmodel.atomic_reported();
  endfunction

  // AMO old value, LR value or SC result, checked at the head against the committed memory
  function void take_amo_done(amo_done_t done);
    sfl_tb_op op;
    logic [63:0] old_raw;
    logic [63:0] new_raw;
    logic [63:0] expected;
    bit unknown;
    bit shared;
    logic [63:0] read_raw = '0;
    if (!result_for(done.rob, "amo_done", op)) return;
    if (!op.is_atomic()) begin
      sfl_tb_log::error($sformatf("core %0d: AMO result for %s", hart, op.describe()));
      return;
    end
    op.seen = done.data;
    op.done_cycle = sfl_tb_log::cycle;
    amo_results++;
    last_progress_cycle = sfl_tb_log::cycle;
    if (check_fault(op, done.fault, done.tval, "amo_done")) begin
      op.faulted = 1;
      return;
    end
    if (!op.sq_committed) begin
      sfl_tb_log::error($sformatf("core %0d: %s returns %h before its SQ slot was committed", hart, op.describe(),
                                  done.data));
      return;
    end
    op.done = 1;
    unknown = refmodel.line_unknown(hart, op.pa, op.bytes());
    old_raw = refmodel.committed_view(hart, op.pa, op.bytes());
    expected = extend(old_raw, op.size, 1'b0);
    shared = refmodel.shared_words && !unknown;

    // In a multi-hart run the value read may also come from another hart, and it names the write it read
    if (shared && op.mtype != MOP_SC) begin
      string why;
      read_raw = op.bytes() == 8 ? done.data : {32'h0, done.data[31:0]};
      if ((refmodel.byte_values || op.bytes() == 8) &&
          !refmodel.check_load(hart, op.pa, op.bytes(), old_raw, refmodel.committed_mask(hart, op.pa, op.bytes()),
                               read_raw, why))
        sfl_tb_log::error($sformatf("core %0d: %s reads %h: %s", hart, op.describe(), done.data, why));
      refmodel.atomic_read(hart, op.pa, op.bytes(), read_raw);
      old_raw = read_raw;
      expected = done.data;
    end
    case (op.mtype)
      MOP_LR: begin
        if (!unknown && done.data != expected)
          sfl_tb_log::error($sformatf("core %0d: %s returns %h, expected %h", hart, op.describe(), done.data,
                                      expected));
        reservation_value = read_raw;
        reservation_bytes = op.bytes();
        reservation = RES_VALID;
        reservation_addr = op.pa;
        reservation_cycle = sfl_tb_log::cycle;
        reservation_why = "";

        // A snoop accepted before the result may still take the line after the LR read it
        foreach (snoop_line[id]) begin
          if (snoop_line[id] == op.pa[47:6]) begin
            reservation = RES_EITHER;
            reservation_why = $sformatf(", snoop %0d to the line pending at the LR result", id);
          end
        end
      end
      MOP_AMO: begin
        if (!unknown && done.data != expected)
          sfl_tb_log::error($sformatf("core %0d: %s returns old value %h, expected %h", hart, op.describe(), done.data,
                                      expected));
        if (unknown) old_raw = done.data;
        new_raw = sfl_tb_refmodel::amo_compute(op.amo_op, old_raw, op.data, op.size);

        // An AMO that leaves its word unchanged adds no version to a multi-hart run
        if (!refmodel.shared_words) void'(refmodel.atomic_write(hart, op.order, op.pa, op.bytes(), new_raw));
        else if (shared && (refmodel.byte_values || new_raw != old_raw)) begin
          int unsigned written = refmodel.atomic_write(hart, op.order, op.pa, op.bytes(), new_raw, op.sq_commit_cycle);
          if (refmodel.byte_values || op.bytes() == 8) refmodel.amo_record_value(read_raw, written);
        end
      end
      default: begin
        bit same_line = reservation inside {RES_VALID, RES_EITHER} && reservation_addr[47:6] == op.pa[47:6];
        if (done.data > 1)
          sfl_tb_log::error($sformatf("core %0d: %s returns %h, not 0 or 1", hart, op.describe(), done.data));
        else if (done.data == 0 && !same_line)
          sfl_tb_log::error($sformatf("core %0d: %s succeeds without a reservation (%s%s)", hart, op.describe(),
                                      reservation.name(), reservation_why));
        else if (done.data == 1 && knobs.sc_strict && same_line && reservation == RES_VALID)
          sfl_tb_log::error($sformatf("core %0d: %s fails with a valid reservation from cycle %0d at %h", hart,
                                      op.describe(), reservation_cycle, reservation_addr));
        sc_results[done.data[0]]++;
        if (done.data == 0 && !refmodel.shared_words)
          void'(refmodel.atomic_write(hart, op.order, op.pa, op.bytes(), op.data));
        else if (done.data == 0 && shared) begin
          int unsigned written = refmodel.atomic_write(hart, op.order, op.pa, op.bytes(), op.data, op.sq_commit_cycle);
          if (reservation_addr[47:3] == op.pa[47:3] && (refmodel.byte_values || reservation_bytes == 8 && op.bytes() == 8))
            refmodel.amo_record_value(reservation_value, written);
        end
        reservation = RES_NONE;
      end
    endcase
  endfunction

  // The reservation ends when its line leaves the cache
  function void lose_reservation(logic [41:0] line, string why);
    if (reservation != RES_VALID || reservation_addr[47:6] != line) return;
    reservation = sc_in_progress() ? RES_EITHER : RES_GONE;
    reservation_why = $sformatf(", lost to %s in cycle %0d", why, sfl_tb_log::cycle);
  endfunction

  function bit sc_in_progress();
    return dispatched_count != 0 && stream[0].mtype == MOP_SC && stream[0].sq_committed;
  endfunction

  // A snoop to the reserved line ends the reservation somewhere between its acceptance on the snoop
  // port and its response. An SC may fail from the acceptance on, and only an SC that was committed
  // before it or that can still meet the window hold may succeed. After the response every SC fails.
  function void snoop_accepted(logic [41:0] line, string why);
    if (reservation != RES_VALID || reservation_addr[47:6] != line) return;
    if (sc_in_progress() || sfl_tb_log::cycle < reservation_cycle + RESERVATION_WINDOW) begin
      reservation = RES_EITHER;
      reservation_why = $sformatf(", %s accepted in cycle %0d", why, sfl_tb_log::cycle);
    end else begin
      reservation = RES_GONE;
      reservation_why = $sformatf(", %s accepted in cycle %0d after the window", why, sfl_tb_log::cycle);
    end
  endfunction

  function void snoop_answered(logic [41:0] line);
    if (!(reservation inside {RES_VALID, RES_EITHER}) || reservation_addr[47:6] != line) return;
    reservation = RES_GONE;
    reservation_why = $sformatf("%s, answered in cycle %0d", reservation_why, sfl_tb_log::cycle);
  endfunction

  // Watch the L2 port for the events that end a reservation
  function void observe_l2();
    // A way flush may take the reserved line once the window is over, and the line's WriteBack or
    // Evict can then reach the L2 port after the failed SC's result
    if (vif.cfg_apply_req === 1'b1) apply_pending = 1;
    if (apply_pending && reservation == RES_VALID && sfl_tb_log::cycle >= reservation_cycle + RESERVATION_WINDOW) begin
      reservation = RES_EITHER;
      reservation_why = $sformatf(", way flush possible after the window in cycle %0d", sfl_tb_log::cycle);
    end
    if (vif.cfg_apply_ack === 1'b1) apply_pending = 0;

    // The reserved line is held in E or M, so either snoop takes it
    if (vif.l2_snp_valid === 1'b1 && vif.l2_snp_ready === 1'b1) begin
      snoop_line[int'(vif.l2_snp.id)] = vif.l2_snp.addr;
      snoop_accepted(vif.l2_snp.addr, vif.l2_snp.op == SNP_TO_INVALID ? "SnpToInvalid" : "SnpToShared");
    end
    if (vif.l2_snp_rsp_valid === 1'b1 && vif.l2_snp_rsp_ready === 1'b1 && vif.l2_snp_rsp.last &&
        snoop_line.exists(int'(vif.l2_snp_rsp.id))) begin
      snoop_answered(snoop_line[int'(vif.l2_snp_rsp.id)]);
      snoop_line.delete(int'(vif.l2_snp_rsp.id));
    end
    if (vif.l2_req_valid === 1'b1 && vif.l2_req_ready === 1'b1 && !vif.l2_req.beat &&
        vif.l2_req.op inside {L2_WRITEBACK, L2_EVICT})
      lose_reservation(vif.l2_req.addr, vif.l2_req.op.name());
  endfunction

  function void sample_replay(rob_idx_t rob);
    sfl_tb_op op;
    if (kill_now && covers(kill_now_value, rob)) return;
    if (kill_last && covers(kill_last_value, rob) && !by_rob.exists(int'(rob))) begin
      sfl_tb_log::error($sformatf("core %0d: replay still names rob %0d.%0d in the cycle after its kill", hart,
                                  rob.wrap, rob.idx));
      return;
    end
    if (!by_rob.exists(int'(rob))) begin
      sfl_tb_log::error($sformatf("core %0d: replay names rob %0d.%0d, which is not in flight (retired or never dispatched)",
                                  hart, rob.wrap, rob.idx));
      return;
    end
    op = by_rob[int'(rob)];
    if (op.mtype != MOP_LOAD) begin
      sfl_tb_log::error($sformatf("core %0d: replay names %s", hart, op.describe()));
      return;
    end
    if (!replay_pending || rob_older(rob, replay_pending_rob)) begin
      replay_pending = 1;
      replay_pending_rob = rob;
      replay_seen_cycle = sfl_tb_log::cycle;
    end
  endfunction
endclass

// Shared counters and locks on AMOs and LR/SC, one program per hart
typedef enum int {
  ATOMIC_ADD_D,
  ATOMIC_ADD_W,
  ATOMIC_LRSC_COUNT,
  ATOMIC_LRSC_LOCK,
  ATOMIC_SWAP_LOCK
} sfl_tb_atomic_kind_e;

typedef enum int {
  PROGRAM_PICK,
  PROGRAM_COUNT_LR,
  PROGRAM_COUNT_SC,
  PROGRAM_LOCK_LR,
  PROGRAM_LOCK_SC,
  PROGRAM_LOCK_SWAP,
  PROGRAM_GUARD_LOAD,
  PROGRAM_GUARD_STORE,
  PROGRAM_RELEASE
} sfl_tb_program_step_e;

class sfl_tb_atomic_program extends sfl_tb_stimulus;
  localparam int unsigned RETRY_LIMIT = 400;

  int hart;
  int unsigned rounds;
  int unsigned round;
  logic [47:0] counter[sfl_tb_atomic_kind_e];
  logic [47:0] lock[sfl_tb_atomic_kind_e];
  int unsigned done_count[sfl_tb_atomic_kind_e];
  int unsigned attempts[sfl_tb_atomic_kind_e];
  int unsigned given_up;
  sfl_tb_atomic_kind_e kind;
  sfl_tb_program_step_e step = PROGRAM_PICK;
  sfl_tb_op pending;
  sfl_tb_op result;
  int unsigned retries;
  int unsigned token_count;

  function new(int index, int unsigned round_count);
    hart = index;
    rounds = round_count;
  endfunction

  // Each hart counts in its own 12-bit field of a doubleword and its own 8-bit field of a word
  function logic [63:0] increment(sfl_tb_atomic_kind_e which);
    return which == ATOMIC_ADD_W ? 64'(1) << (8 * hart) : 64'(1) << (12 * hart);
  endfunction

  // Lock values name their writer, so that every write of a lock word is unique
  function logic [63:0] token(bit held);
    token_count++;
    return {held, 15'h7a00 + 15'(hart), 48'(token_count)};
  endfunction

  function sfl_tb_op make(mop_type_e mtype, logic [47:0] addr, mem_size_e size, logic [63:0] data, bit wait_result,
                          int delay = 0);
    sfl_tb_op op = new();
    op.mtype = mtype;
    op.va = {16'h0, addr};
    op.size = size;
    op.data = data;
    op.amo_op = AMO_ADD;
    if (delay != 0) op.dispatch_at = sfl_tb_log::cycle + longint'(delay);
    pending = wait_result ? op : null;
    result = null;
    return op;
  endfunction

  virtual function bit waiting(int hart);
    return pending != null && result == null;
  endfunction

  virtual function void retired(int hart, sfl_tb_op op);
    if (pending != null && op.order == pending.order) result = op;
  endfunction

  // Count a failed attempt; give the round up once the limit is reached
  function bit retry();
    retries++;
    attempts[kind]++;
    if (retries < RETRY_LIMIT) return 1;
    sfl_tb_log::error($sformatf("atomic program: hart %0d gave up %s after %0d attempts", hart, kind.name(), retries));
    given_up++;
    step = PROGRAM_PICK;
    return 0;
  endfunction

  virtual function sfl_tb_op next_op(int hart);
    sfl_tb_op op;
    forever begin
      case (step)
        PROGRAM_PICK: begin
          if (round == rounds) return null;
          round++;
          retries = 0;
          pending = null;
          result = null;
          kind = sfl_tb_atomic_kind_e'($urandom_range(4));
          attempts[kind]++;
          case (kind)
            ATOMIC_ADD_D, ATOMIC_ADD_W: begin
              op = make(MOP_AMO, counter[kind], kind == ATOMIC_ADD_D ? SIZE_D : SIZE_W, increment(kind), 0);
              op.aq = $urandom_range(1);
              op.rl = $urandom_range(1);
              done_count[kind]++;
              return op;
            end
            ATOMIC_LRSC_COUNT: step = PROGRAM_COUNT_LR;
            ATOMIC_LRSC_LOCK: step = PROGRAM_LOCK_LR;
            default: step = PROGRAM_LOCK_SWAP;
          endcase
        end

        // Counter on LR/SC: the SC writes what the LR read plus the own increment
        PROGRAM_COUNT_LR: begin
          step = PROGRAM_COUNT_SC;
          return make(MOP_LR, counter[kind], SIZE_D, '0, 1, retries == 0 ? 0 : $urandom_range(1, 20));
        end
        PROGRAM_COUNT_SC: begin
          if (pending.mtype == MOP_LR) begin
            op = make(MOP_SC, counter[kind], SIZE_D, result.seen + increment(kind), 1);
            op.rl = $urandom_range(1);
            return op;
          end
          if (result.seen == 0) begin
            done_count[kind]++;
            step = PROGRAM_PICK;
          end else if (retry()) step = PROGRAM_COUNT_LR;
        end

        // Lock on LR/SC: take it when free, retry when held or when the SC fails
        PROGRAM_LOCK_LR: begin
          step = PROGRAM_LOCK_SC;
          op = make(MOP_LR, lock[kind], SIZE_D, '0, 1, retries == 0 ? 0 : $urandom_range(1, 30));
          op.aq = 1;
          return op;
        end
        PROGRAM_LOCK_SC: begin
          if (pending.mtype == MOP_LR && !result.seen[63]) begin
            op = make(MOP_SC, lock[kind], SIZE_D, token(1), 1);
            op.aq = 1;
            return op;
          end
          if (pending.mtype == MOP_SC && result.seen == 0) step = PROGRAM_GUARD_LOAD;
          else if (retry()) step = PROGRAM_LOCK_LR;
        end

        // Lock on AMOSWAP: a swap that finds the lock held leaves it held
        PROGRAM_LOCK_SWAP: begin
          if (pending == null || pending.mtype != MOP_AMO || result == null) begin
            op = make(MOP_AMO, lock[kind], SIZE_D, token(1), 1, retries == 0 ? 0 : $urandom_range(1, 30));
            op.amo_op = AMO_SWAP;
            op.aq = 1;
            return op;
          end
          if (!result.seen[63]) step = PROGRAM_GUARD_LOAD;
          else if (retry()) pending = null;
        end

        // Critical section: read the guarded counter, write it back incremented, release the lock
        PROGRAM_GUARD_LOAD: begin
          step = PROGRAM_GUARD_STORE;
          return make(MOP_LOAD, counter[kind], SIZE_D, '0, 1);
        end
        PROGRAM_GUARD_STORE: begin
          step = PROGRAM_RELEASE;
          return make(MOP_STORE, counter[kind], SIZE_D, result.seen + increment(kind), 0);
        end
        default: begin
          op = make(MOP_STORE, lock[kind], SIZE_D, token(0), 0);
          op.rl = 1;
          done_count[kind]++;
          step = PROGRAM_PICK;
          return op;
        end
      endcase
    end
  endfunction
endclass
