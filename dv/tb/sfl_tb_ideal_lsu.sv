// Behavioral LSU for testbench self-checks

// Reservations of every behavioral LSU, so that a write by one hart ends the others' reservations
class sfl_tb_ideal_reservations;
  static bit valid[string];
  static logic [41:0] line[string];

  static function void set(string owner, logic [41:0] reserved_line);
    valid[owner] = 1;
    line[owner] = reserved_line;
  endfunction

  static function void written(string writer, logic [41:0] written_line);
    foreach (valid[owner]) if (owner != writer && line[owner] == written_line) valid[owner] = 0;
  endfunction

  static function bit holds(string owner, logic [41:0] reserved_line);
    return valid.exists(owner) && valid[owner] && line[owner] == reserved_line;
  endfunction
endclass

module sfl_tb_ideal_lsu
  import sfl_pkg::*;
  import sfl_tb_pkg::*;
#(
  parameter int unsigned LQ_DEPTH = 64,
  parameter int unsigned SQ_DEPTH = 48
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic          [DISPATCH_W-1:0] dispatch_valid_i,
  input  dispatch_uop_t [DISPATCH_W-1:0] dispatch_uop_i,
  output logic          [1:0]            dispatch_ready_o,
  input  logic          [LOAD_PIPES-1:0] ld_issue_valid_i,
  output logic          [LOAD_PIPES-1:0] ld_issue_ready_o,
  input  load_issue_t   [LOAD_PIPES-1:0] ld_issue_i,
  input  logic                           st_issue_valid_i,
  output logic                           st_issue_ready_o,
  input  store_issue_t                   st_issue_i,
  input  logic                           std_valid_i,
  output logic                           std_ready_o,
  input  store_data_t                    std_i,
  input  logic          [1:0]            st_commit_count_i,
  input  lq_ptr_t                        ld_retire_ptr_i,
  input  logic                           kill_valid_i,
  input  kill_t                          kill_i,
  output logic          [LOAD_PIPES-1:0] ld_wb_valid_o,
  output load_wb_t      [LOAD_PIPES-1:0] ld_wb_o,
  output logic                           st_done_valid_o,
  output store_done_t                    st_done_o,
  output logic                           amo_done_valid_o,
  output amo_done_t                      amo_done_o,
  output logic                           replay_valid_o,
  output rob_idx_t                       replay_rob_o,
  input  logic                           sfence_valid_i,
  output logic                           sfence_ready_o,
  output logic                           l2_snp_ready_o,
  input  logic                           l2_snp_valid_i,
  input  l2_snp_t                        l2_snp_i,
  output logic                           l2_snp_rsp_valid_o,
  input  logic                           l2_snp_rsp_ready_i,
  output l2_snp_rsp_t                    l2_snp_rsp_o,
  output logic                           l2_rsp_ready_o,
  input  logic                           cfg_req_valid_i,
  output logic                           cfg_req_ready_o,
  input  cfg_req_t                       cfg_req_i,
  output logic                           cfg_rsp_valid_o,
  output logic          [CFG_DATA_W-1:0] cfg_rsp_rdata_o,
  input  logic                           cfg_apply_req_i,
  output logic                           cfg_apply_ack_o,
  output apply_status_e                  cfg_apply_status_o
);

  typedef struct {
    bit          valid;
    rob_idx_t    rob;
    mop_type_e   mtype;
    mem_size_e   size;
    bit          is_unsigned;
    sq_ptr_t     sq_ptr;
    bit          issued;
    bit          performed;
    bit          waiting;
    logic [63:0] addr;
    logic [47:0] pa;
    logic [47:0] pa_high;
    int          pipe;
    bit          fwd_disable;
  } load_entry_t;

  typedef struct {
    bit          valid;
    rob_idx_t    rob;
    mop_type_e   mtype;
    mem_size_e   size;
    amo_op_e     amo_op;
    cbo_op_e     cbo_op;
    lq_ptr_t     lq_ptr;
    bit          has_addr;
    bit          has_data;
    bit          committed;
    bit          faulted;
    logic [63:0] addr;
    logic [47:0] pa;
    logic [47:0] pa_high;
    logic [63:0] data;
  } store_entry_t;

  typedef struct {
    longint unsigned due;
    int              pipe;
    load_wb_t        wb;
    int              lq_idx;
  } pending_wb_t;

  load_entry_t  lq[LQ_DEPTH];
  store_entry_t sq[SQ_DEPTH];
  sq_ptr_t      sq_head;
  lq_ptr_t      lq_head;
  pending_wb_t  wbs[$];
  store_done_t  dones[$];
  longint unsigned done_due[$];
  longint unsigned cycle;
  bit           kill_last;
  bit           first_cycle;
  bit           replay_held;
  rob_idx_t     replay_rob;
  int unsigned  lq_used;
  int unsigned  sq_used;
  l2_snp_rsp_t  snoop_answers[$];
  amo_done_t    amo_results[$];
  longint unsigned amo_due[$];
  bit           reserved;
  logic [47:0]  reserved_pa;
  string        instance_name;

  initial instance_name = $sformatf("%m");

  // Configuration: shadow and active sets, apply in progress
  localparam int unsigned IDEAL_MSHRS = MSHR_COUNT_MAX;
  localparam int unsigned IDEAL_WAYS = WAYS_MAX;
  lsu_cfg_t     cfg_shadow;
  lsu_cfg_t     cfg_active;
  lsu_cfg_t     cfg_target;
  bit           cfg_busy;
  bit           cfg_rejected;
  bit           cfg_req_seen;

  function automatic bit covers(kill_t kill, rob_idx_t rob);
    return rob_older(kill.rob, rob) || (kill.inclusive && kill.rob == rob);
  endfunction

  // Number of SQ entries from the head up to a position
  function automatic int unsigned sq_offset(sq_ptr_t ptr);
    int unsigned head = sq_head.idx;
    int unsigned idx = ptr.idx;
    if (sq_ptr_older(ptr, sq_head)) return 0;
    if (ptr.wrap == sq_head.wrap) return idx - head;
    return idx + SQ_DEPTH - head;
  endfunction

  function automatic int unsigned slot_offset(int s);
    return (s >= int'(sq_head.idx)) ? s - sq_head.idx : s + SQ_DEPTH - sq_head.idx;
  endfunction

  // Physical address of byte b of an access whose parts start at pa and pa_high
  function automatic logic [47:0] byte_pa(logic [63:0] va, logic [47:0] pa, logic [47:0] pa_high, int b);
    int first_bytes = 8 - int'(va[2:0]);
    if (b < first_bytes) return pa + 48'(b);
    return pa_high + 48'(b - first_bytes);
  endfunction

  function automatic int unsigned store_bytes(int s);
    return sq[s].mtype == MOP_CBO ? 64 : 1 << sq[s].size;
  endfunction

  // Does store s write physical byte a, and which of its bytes is it
  function automatic int store_byte(int s, logic [47:0] a);
    for (int b = 0; b < int'(store_bytes(s)); b++) begin
      logic [47:0] at = sq[s].mtype == MOP_CBO ? {sq[s].pa[47:6], 6'h0} + 48'(b) :
                        byte_pa(sq[s].addr, sq[s].pa, sq[s].pa_high, b);
      if (at == a) return b;
    end
    return -1;
  endfunction

  // Value of a load from older stores and memory; wait when a covering store has no data
  function automatic bit read_load(int l, output logic [63:0] value);
    logic [63:0] raw = '0;
    int unsigned bytes = 1 << lq[l].size;
    int unsigned older = sq_offset(lq[l].sq_ptr);
    for (int b = 0; b < bytes; b++) begin
      logic [47:0] addr = byte_pa(lq[l].addr, lq[l].pa, lq[l].pa_high, b);
      bit found = 0;
      raw[b*8 +: 8] = sfl_tb_ideal_image::memory.read_byte(addr);
      for (int k = int'(older) - 1; k >= 0 && !found; k--) begin
        int s = (int'(sq_head.idx) + k) % SQ_DEPTH;
        int at;
        if (!sq[s].valid || !sq[s].has_addr || sq[s].faulted) continue;
        if (!(sq[s].mtype == MOP_STORE || (sq[s].mtype == MOP_CBO && sq[s].cbo_op == CBO_ZERO))) continue;
        at = store_byte(s, addr);
        if (at >= 0) begin
          found = 1;
          if (sq[s].mtype == MOP_CBO) raw[b*8 +: 8] = 8'h00;
          else if (!sq[s].has_data || lq[l].fwd_disable) return 0;
          else raw[b*8 +: 8] = sq[s].data[at*8 +: 8];
        end
      end
    end
    value = sfl_tb_core::extend(raw, lq[l].size, lq[l].is_unsigned);
    return 1;
  endfunction

  // Loads perform in program order, which keeps same-address order across harts
  function automatic bit older_unperformed(int l);
    int unsigned index = lq_head.idx;
    while (index != l) begin
      if (lq[index].valid && !lq[index].performed) return 1;
      index = (index + 1) % LQ_DEPTH;
    end
    return 0;
  endfunction

  // Every fence holds younger loads until it commits, and older stores are in memory by then
  function automatic bit older_fence(int l);
    int unsigned older = sq_offset(lq[l].sq_ptr);
    for (int k = 0; k < int'(older); k++) begin
      int s = (int'(sq_head.idx) + k) % SQ_DEPTH;
      if (sq[s].valid && sq[s].mtype inside {MOP_FENCE, MOP_FENCE_TSO}) return 1;
    end
    return 0;
  endfunction

  function automatic void perform(int l);
    logic [63:0] value;
    logic [63:0] tval;
    pending_wb_t item;
    int cause;
    item.due = cycle + 4;
    item.pipe = lq[l].pipe;
    item.lq_idx = l;
    item.wb = '0;
    item.wb.rob = lq[l].rob;
    cause = sfl_tb_ideal_xlate::translate(lq[l].addr, 1 << lq[l].size, lq[l].mtype, CBO_CLEAN, lq[l].pa,
                                          lq[l].pa_high, tval);
    if (lq[l].mtype == MOP_PREFETCH || cause != 0) begin
      lq[l].waiting = 0;
      lq[l].performed = 1;
      if (lq[l].mtype != MOP_PREFETCH) begin
        item.wb.fault = '{valid: 1'b1, cause: exc_cause_e'(cause)};
        item.wb.tval = tval;
      end
      wbs.push_back(item);
      return;
    end
    if (older_unperformed(l) || older_fence(l) || !read_load(l, value)) begin
      lq[l].waiting = 1;
      return;
    end
    lq[l].waiting = 0;
    lq[l].performed = 1;
    item.wb.data = value;
    wbs.push_back(item);
  endfunction

  // Report the oldest performed younger load that overlaps a resolved store
  function automatic void store_cam(int s);
    for (int l = 0; l < LQ_DEPTH; l++) begin
      bit overlap = 0;
      if (!lq[l].valid || !lq[l].performed || lq[l].mtype != MOP_LOAD) continue;
      if (sq_offset(lq[l].sq_ptr) <= slot_offset(s)) continue;
      for (int b = 0; b < (1 << lq[l].size); b++)
        if (store_byte(s, byte_pa(lq[l].addr, lq[l].pa, lq[l].pa_high, b)) >= 0) overlap = 1;
      if (!overlap) continue;
      if (!replay_held || rob_older(lq[l].rob, replay_rob)) begin
        replay_held = 1;
        replay_rob = lq[l].rob;
      end
    end
  endfunction

  // Translate an AMO, LR or SC; a fault is reported at once, the operation waits for its commit
  function automatic void issue_atomic(int l);
    int s = lq[l].sq_ptr.idx;
    logic [63:0] tval;
    int cause;
    int unsigned bytes = 1 << lq[l].size;
    sq[s].addr = lq[l].addr;
    cause = sfl_tb_ideal_xlate::translate(lq[l].addr, bytes, lq[l].mtype, CBO_CLEAN, sq[s].pa, sq[s].pa_high, tval);
    if ((lq[l].addr & 64'(bytes - 1)) != 0) begin
      cause = lq[l].mtype == MOP_LR ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
      tval = lq[l].addr;
    end
    sq[s].has_addr = 1;
    if (cause != 0) begin
      sq[s].faulted = 1;
      amo_results.push_back('{rob: lq[l].rob, data: '0, fault: '{valid: 1'b1, cause: exc_cause_e'(cause)}, tval: tval});
      amo_due.push_back(cycle + 4);
    end
  endfunction

  // Perform an AMO, LR or SC at the head of the SQ once it is committed
  function automatic void perform_atomic(int s);
    int unsigned bytes = 1 << sq[s].size;
    logic [63:0] old = sfl_tb_ideal_image::memory.read_bytes(sq[s].pa, bytes);
    amo_done_t done = '0;
    done.rob = sq[s].rob;
    case (sq[s].mtype)
      MOP_LR: begin
        done.data = sfl_tb_core::extend(old, sq[s].size, 1'b0);
        reserved = 1;
        reserved_pa = sq[s].pa;
        sfl_tb_ideal_reservations::set(instance_name, sq[s].pa[47:6]);
      end
      MOP_SC: begin
        bit held = reserved && reserved_pa[47:6] == sq[s].pa[47:6] &&
                   sfl_tb_ideal_reservations::holds(instance_name, sq[s].pa[47:6]);
        done.data = held ? 64'h0 : 64'h1;
        if (held) begin
          sfl_tb_ideal_image::memory.write_bytes(sq[s].pa, bytes, sq[s].data);
          sfl_tb_ideal_reservations::written(instance_name, sq[s].pa[47:6]);
        end
        reserved = 0;
      end
      default: begin
        done.data = sfl_tb_core::extend(old, sq[s].size, 1'b0);
        sfl_tb_ideal_image::memory.write_bytes(sq[s].pa, bytes,
                                               sfl_tb_refmodel::amo_compute(sq[s].amo_op, old, sq[s].data, sq[s].size));
        sfl_tb_ideal_reservations::written(instance_name, sq[s].pa[47:6]);
      end
    endcase
    lq[sq[s].lq_ptr.idx].performed = 1;
    amo_results.push_back(done);
    amo_due.push_back(cycle + 3);
  endfunction

  // Keep every local automatic by running the cycle in a function
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_state();
    else clock_step();
  end

  function automatic void reset_state();
    begin
      foreach (lq[l]) lq[l].valid = 0;
      foreach (sq[s]) sq[s].valid = 0;
      sq_head = '0;
      lq_head = '0;
      if (sfl_tb_ideal_image::memory == null) sfl_tb_ideal_image::memory = new();
      wbs.delete();
      dones.delete();
      done_due.delete();
      snoop_answers.delete();
      amo_results.delete();
      amo_due.delete();
      reserved = 0;
      amo_done_valid_o = 1'b0;
      amo_done_o = '0;
      kill_last = 0;
      first_cycle = 1;
      ld_wb_valid_o = '0;
      ld_wb_o = '0;
      st_done_valid_o = 1'b0;
      st_done_o = '0;
      replay_held = 0;
      lq_used = 0;
      sq_used = 0;
      cycle = 0;
      cfg_active = '{model: MODEL_RVWMO, fwd_disable: 1'b0, mdp_disable: 1'b0, lq_limit: LQ_LIMIT_W'(LQ_DEPTH),
                     sq_limit: SQ_LIMIT_W'(SQ_DEPTH), mshr_limit: MSHR_LIMIT_W'(IDEAL_MSHRS),
                     way_enable: 8'((1 << IDEAL_WAYS) - 1)};
      cfg_shadow = cfg_active;
      cfg_busy = 0;
      cfg_rejected = 0;
      cfg_req_seen = 0;
      cfg_apply_ack_o = 1'b0;
      cfg_apply_status_o = APPLY_OK;
      cfg_rsp_valid_o = 1'b0;
      cfg_rsp_rdata_o = '0;
    end
  endfunction

  // Register port and apply: a change waits for the queues it narrows, a model change for both to empty
  function automatic logic [CFG_DATA_W-1:0] cfg_read(logic [CFG_ADDR_W-1:0] addr);
    lsu_cfg_t value = addr >= REG_ACTIVE_OFFSET ? cfg_active : cfg_shadow;
    case (addr >= REG_ACTIVE_OFFSET && addr < REG_STATUS ? addr - REG_ACTIVE_OFFSET : addr)
      REG_MODEL: return CFG_DATA_W'(value.model);
      REG_CTRL: return CFG_DATA_W'({value.mdp_disable, value.fwd_disable});
      REG_LQ_LIMIT: return CFG_DATA_W'(value.lq_limit);
      REG_SQ_LIMIT: return CFG_DATA_W'(value.sq_limit);
      REG_MSHR_LIMIT: return CFG_DATA_W'(value.mshr_limit);
      REG_WAY_ENABLE: return CFG_DATA_W'(value.way_enable);
      REG_STATUS: return CFG_DATA_W'({cfg_rejected, cfg_busy});
      REG_BUILD: return CFG_DATA_W'({8'(IDEAL_WAYS), 8'(IDEAL_MSHRS), 8'(SQ_DEPTH), 8'(LQ_DEPTH)});
      default: return '0;
    endcase
  endfunction

  function automatic void cfg_step();
    lsu_cfg_t next = cfg_shadow;
    bit done;
    cfg_apply_ack_o = 1'b0;
    cfg_rsp_valid_o = 1'b0;
    if (cfg_req_valid_i && cfg_req_ready_o) begin
      if (!cfg_req_i.write) begin
        cfg_rsp_valid_o = 1'b1;
        cfg_rsp_rdata_o = cfg_read(cfg_req_i.addr);
      end else begin
        case (cfg_req_i.addr)
          REG_MODEL: cfg_shadow.model = mem_model_e'(cfg_req_i.wdata[0]);
          REG_CTRL: {cfg_shadow.mdp_disable, cfg_shadow.fwd_disable} = cfg_req_i.wdata[1:0];
          REG_LQ_LIMIT: cfg_shadow.lq_limit = cfg_req_i.wdata[LQ_LIMIT_W-1:0];
          REG_SQ_LIMIT: cfg_shadow.sq_limit = cfg_req_i.wdata[SQ_LIMIT_W-1:0];
          REG_MSHR_LIMIT: cfg_shadow.mshr_limit = cfg_req_i.wdata[MSHR_LIMIT_W-1:0];
          REG_WAY_ENABLE: cfg_shadow.way_enable = cfg_req_i.wdata[7:0] & 8'((1 << IDEAL_WAYS) - 1);
          default: ;
        endcase
      end
    end
    if (!cfg_apply_req_i) cfg_req_seen = 0;
    if (cfg_apply_req_i && !cfg_busy && !cfg_req_seen) begin
      cfg_req_seen = 1;
      if (next.way_enable == 0 || next.lq_limit == 0 || next.lq_limit > LQ_DEPTH || next.sq_limit == 0 ||
          next.sq_limit > SQ_DEPTH || next.mshr_limit == 0 || next.mshr_limit > IDEAL_MSHRS) begin
        cfg_rejected = 1;
        cfg_apply_ack_o = 1'b1;
        cfg_apply_status_o = APPLY_REJECTED;
        return;
      end
      cfg_busy = 1;
      cfg_target = next;
    end
    if (!cfg_busy) return;
    done = 1;
    if (cfg_target.model != cfg_active.model && (lq_used != 0 || sq_used != 0)) done = 0;
    if (lq_used > cfg_target.lq_limit || sq_used > cfg_target.sq_limit) done = 0;
    if (!done) return;
    cfg_active = cfg_target;
    cfg_busy = 0;
    cfg_rejected = 0;
    cfg_apply_ack_o = 1'b1;
    cfg_apply_status_o = APPLY_OK;
  endfunction

  function automatic void clock_step();
    begin
      int unsigned accepted;
      cycle++;

      // Commit and retire
      for (int c = 0; c < int'(st_commit_count_i); c++) begin
        int s = sq_head.idx;
        if (!sq[s].valid) $display("ideal LSU: commit with an empty SQ head");
        else begin
          if (sq[s].mtype == MOP_STORE) begin
            if (!sq[s].has_addr || !sq[s].has_data) $display("ideal LSU: commit of an incomplete store");
            for (int b = 0; b < (1 << sq[s].size); b++) begin
              logic [47:0] at = byte_pa(sq[s].addr, sq[s].pa, sq[s].pa_high, b);
              sfl_tb_ideal_image::memory.write_byte(at, sq[s].data[b*8 +: 8]);
              sfl_tb_ideal_reservations::written(instance_name, at[47:6]);
            end
          end else if (sq[s].mtype == MOP_CBO && sq[s].cbo_op == CBO_ZERO) begin
            for (int b = 0; b < 64; b++) sfl_tb_ideal_image::memory.write_byte({sq[s].pa[47:6], 6'(b)}, 8'h00);
            sfl_tb_ideal_reservations::written(instance_name, sq[s].pa[47:6]);
          end else if (sq[s].mtype inside {MOP_AMO, MOP_LR, MOP_SC} && !sq[s].faulted) begin
            perform_atomic(s);
          end
          if (sq[s].mtype == MOP_CBO && sq[s].cbo_op != CBO_ZERO &&
              sq[s].pa[47:6] == reserved_pa[47:6])
            reserved = 0;
          sq[s].valid = 0;
          sq_used--;
        end
        sq_head = sfl_tb_core::sq_next(sq_head, SQ_DEPTH);
      end
      while (lq_head != ld_retire_ptr_i && lq_used != 0) begin
        if (lq[lq_head.idx].valid) begin
          lq[lq_head.idx].valid = 0;
          lq_used--;
        end
        lq_head = sfl_tb_core::lq_next(lq_head, LQ_DEPTH);
      end
      lq_head = ld_retire_ptr_i;

      // Kill
      if (kill_valid_i) begin
        foreach (lq[l]) if (lq[l].valid && covers(kill_i, lq[l].rob)) begin
          lq[l].valid = 0;
          lq_used--;
        end
        foreach (sq[s]) if (sq[s].valid && !sq[s].committed && covers(kill_i, sq[s].rob)) begin
          sq[s].valid = 0;
          sq_used--;
        end
        begin
          pending_wb_t keep[$];
          store_done_t done_keep[$];
          longint unsigned due_keep[$];
          foreach (wbs[i]) if (!covers(kill_i, wbs[i].wb.rob)) keep.push_back(wbs[i]);
          wbs = keep;
          foreach (dones[i]) begin
            if (!covers(kill_i, dones[i].rob)) begin
              done_keep.push_back(dones[i]);
              due_keep.push_back(done_due[i]);
            end
          end
          dones = done_keep;
          done_due = due_keep;
          begin
            amo_done_t amo_keep[$];
            longint unsigned amo_due_keep[$];
            foreach (amo_results[i]) begin
              if (!covers(kill_i, amo_results[i].rob)) begin
                amo_keep.push_back(amo_results[i]);
                amo_due_keep.push_back(amo_due[i]);
              end
            end
            amo_results = amo_keep;
            amo_due = amo_due_keep;
          end
        end
        if (replay_held && covers(kill_i, replay_rob)) replay_held = 0;
      end

      // Dispatch
      accepted = int'(dispatch_ready_o);
      for (int d = 0; d < DISPATCH_W; d++) begin
        dispatch_uop_t uop = dispatch_uop_i[d];
        if (d >= int'(accepted) || !dispatch_valid_i[d]) break;
        if (mop_uses_lq(uop.mtype)) begin
          lq[uop.lq_ptr.idx] = '{valid: 1, rob: uop.rob, mtype: uop.mtype, size: uop.size,
                                 is_unsigned: uop.is_unsigned, sq_ptr: uop.sq_ptr, issued: 0, performed: 0,
                                 waiting: 0, addr: '0, pa: '0, pa_high: '0, pipe: 0,
                                 fwd_disable: cfg_active.fwd_disable};
          lq_used++;
        end
        if (mop_uses_sq(uop.mtype)) begin
          sq[uop.sq_ptr.idx] = '{valid: 1, rob: uop.rob, mtype: uop.mtype, size: uop.size, amo_op: uop.amo_op,
                                 cbo_op: uop.cbo_op, lq_ptr: uop.lq_ptr, has_addr: 0, has_data: 0, committed: 0,
                                 faulted: 0, addr: '0, pa: '0, pa_high: '0, data: '0};
          sq_used++;
        end
      end

      // Store data and address
      if (std_valid_i && std_ready_o && sq[std_i.sq_idx].valid) begin
        sq[std_i.sq_idx].data = std_i.data;
        sq[std_i.sq_idx].has_data = 1;
      end
      if (st_issue_valid_i && st_issue_ready_o && sq[st_issue_i.sq_idx].valid) begin
        int s = st_issue_i.sq_idx;
        logic [63:0] tval;
        int cause;
        sq[s].addr = st_issue_i.base + {{52{st_issue_i.imm[11]}}, st_issue_i.imm};
        if (sq[s].mtype == MOP_CBO) sq[s].addr = {sq[s].addr[63:6], 6'h0};
        cause = sfl_tb_ideal_xlate::translate(sq[s].addr, store_bytes(s), sq[s].mtype, sq[s].cbo_op, sq[s].pa,
                                              sq[s].pa_high, tval);
        if (sq[s].mtype == MOP_CBO) tval = st_issue_i.base + {{52{st_issue_i.imm[11]}}, st_issue_i.imm};
        sq[s].has_addr = 1;
        sq[s].faulted = cause != 0;
        if (cause == 0) store_cam(s);
        dones.push_back('{rob: sq[s].rob, fault: '{valid: cause != 0, cause: exc_cause_e'(cause)},
                          tval: cause != 0 ? tval : '0});
        done_due.push_back(cycle + 4);
      end

      // Waiting loads retry, then new issues
      for (int k = 0; k < LQ_DEPTH; k++) begin
        int l = (int'(lq_head.idx) + k) % LQ_DEPTH;
        if (lq[l].valid && lq[l].waiting) perform(l);
      end
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (ld_issue_valid_i[p] && ld_issue_ready_o[p] && lq[ld_issue_i[p].lq_idx].valid) begin
          int l = ld_issue_i[p].lq_idx;
          lq[l].addr = ld_issue_i[p].base + {{52{ld_issue_i[p].imm[11]}}, ld_issue_i[p].imm};
          lq[l].issued = 1;
          lq[l].pipe = p;
          if (lq[l].mtype inside {MOP_AMO, MOP_LR, MOP_SC}) issue_atomic(l);
          else perform(l);
        end
      end

      // Snoops are answered invalid without data
      if (l2_snp_rsp_valid_o && l2_snp_rsp_ready_i) void'(snoop_answers.pop_front());
      if (l2_snp_valid_i && l2_snp_ready_o && l2_snp_i.addr == reserved_pa[47:6]) reserved = 0;
      if (l2_snp_valid_i && l2_snp_ready_o)
        snoop_answers.push_back('{id: l2_snp_i.id, state: MESI_I, has_data: 1'b0, beat: 1'b0, last: 1'b1, data: '0});

      // Outputs for the next cycle
      ld_wb_valid_o = '0;
      ld_wb_o = '0;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        for (int i = 0; i < wbs.size(); i++) begin
          if (wbs[i].due <= cycle + 1 && wbs[i].pipe == p) begin
            ld_wb_valid_o[p] = 1'b1;
            ld_wb_o[p] = wbs[i].wb;
            wbs.delete(i);
            break;
          end
        end
      end
      amo_done_valid_o = amo_due.size() != 0 && amo_due[0] <= cycle + 1;
      amo_done_o = amo_done_valid_o ? amo_results[0] : '0;
      if (amo_done_valid_o) begin
        void'(amo_results.pop_front());
        void'(amo_due.pop_front());
      end
      st_done_valid_o = done_due.size() != 0 && done_due[0] <= cycle + 1;
      st_done_o = st_done_valid_o ? dones[0] : '0;
      if (st_done_valid_o) begin
        void'(dones.pop_front());
        void'(done_due.pop_front());
      end
      kill_last = kill_valid_i;
      first_cycle = 0;
      cfg_step();
    end
  endfunction

  // Dispatch count from registered state
  always_comb begin
    int unsigned room;
    room = 3;
    if (cfg_active.lq_limit < lq_used + room) room = cfg_active.lq_limit > lq_used ? cfg_active.lq_limit - lq_used : 0;
    if (cfg_active.sq_limit < sq_used + room) room = cfg_active.sq_limit > sq_used ? cfg_active.sq_limit - sq_used : 0;
    if (!rst_ni || first_cycle || kill_valid_i || kill_last || cfg_busy) room = 0;
    dispatch_ready_o = 2'(room);
  end

  assign ld_issue_ready_o = (rst_ni && !first_cycle) ? 2'b11 : 2'b00;
  assign st_issue_ready_o = rst_ni && !first_cycle;
  assign std_ready_o = rst_ni && !first_cycle;
  assign replay_valid_o = rst_ni && replay_held;
  assign sfence_ready_o = rst_ni && !first_cycle;
  assign replay_rob_o = replay_rob;
  assign l2_snp_ready_o = rst_ni && !first_cycle;
  assign l2_rsp_ready_o = rst_ni && !first_cycle;
  assign cfg_req_ready_o = rst_ni && !first_cycle;
  assign l2_snp_rsp_valid_o = rst_ni && snoop_answers.size() != 0;
  assign l2_snp_rsp_o = snoop_answers.size() != 0 ? snoop_answers[0] : '0;

endmodule
