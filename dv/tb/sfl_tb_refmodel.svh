// Transaction-level reference model

typedef struct {
  logic [7:0]      value;
  int unsigned     store_id;
  longint unsigned order;
  bit              committed;
} sfl_tb_byte_version_t;

typedef struct {
  int unsigned     store_id;
  int              hart;
  longint unsigned order;
  logic [47:0]     addr;
  int unsigned     size;
  logic [63:0]     data;
  bit              committed;
  longint unsigned commit_cycle;
} sfl_tb_store_t;

// One event in a hart's per-word coherence trace. A read keeps its value, because the atomic write
// it may have read is entered only when that atomic's result arrives.
typedef struct {
  bit          is_write;
  int unsigned store_id;
  logic [63:0] value;
} sfl_tb_coh_event_t;

// A read and a write that must be adjacent in the coherence order
typedef struct {
  bit          by_value;
  logic [63:0] read_value;
  int unsigned read_id;
  int unsigned write_id;
} sfl_tb_atomic_pair_t;

// A multi-hart load whose value was not known when it was checked
typedef struct {
  int              hart;
  logic [47:0]     addr;
  int unsigned     size;
  logic [63:0]     expected_raw;
  logic [7:0]      own_mask;
  logic [63:0]     seen_raw;
  longint unsigned cycle;
} sfl_tb_deferred_load_t;

class sfl_tb_hart_ref;
  int hart;
  sfl_tb_byte_version_t spec[logic [47:0]][$];
  sfl_tb_store_t stores[$];
  logic [7:0] history[logic [47:0]][$];
  longint unsigned history_cycle[logic [47:0]][$];
  int unsigned last_store[logic [47:0]];
  longint unsigned last_commit[logic [47:0]];
  int unsigned observed[logic [47:0]];
  bit unknown_line[logic [41:0]];
  sfl_tb_coh_event_t trace[logic [44:0]][$];

  function new(int index);
    hart = index;
  endfunction
endclass

class sfl_tb_refmodel;
  int num_harts;
  sfl_tb_memory base;
  sfl_tb_hart_ref harts[];
  bit shared_words;
  int unsigned next_store_id = 1;

  // Word-level version index for multi-hart runs
  int unsigned value_owner[logic [63:0]];
  sfl_tb_store_t store_by_id[int unsigned];
  sfl_tb_atomic_pair_t amo_pairs[$];
  sfl_tb_deferred_load_t deferred[$];
  bit resolving;
  int unsigned atomics_pending;

  // Axiom check of multi-hart runs; byte_values allows loads and stores of any size
  sfl_tb_axioms axioms;
  mem_model_e axiom_model = MODEL_RVWMO;
  bit byte_values;
  int unsigned byte_writer[logic [55:0]];

  int unsigned loads_checked;
  int unsigned coherence_violations;
  int unsigned stores_committed;
  int unsigned l2_bytes_checked;

  function new(int harts_count, sfl_tb_memory initial_image);
    num_harts = harts_count;
    base = initial_image;
    harts = new[harts_count];
    foreach (harts[h]) harts[h] = new(h);
  endfunction

  // Queues inside associative arrays are updated by copy, which Verilator handles
  static function void append_version(sfl_tb_hart_ref ref_hart, logic [47:0] addr, sfl_tb_byte_version_t version);
    sfl_tb_byte_version_t versions[$];
    if (ref_hart.spec.exists(addr)) versions = ref_hart.spec[addr];
    versions.push_back(version);
    ref_hart.spec[addr] = versions;
  endfunction

  static function void append_event(sfl_tb_hart_ref ref_hart, logic [44:0] word, sfl_tb_coh_event_t event_entry);
    sfl_tb_coh_event_t events[$];
    if (ref_hart.trace.exists(word)) events = ref_hart.trace[word];
    events.push_back(event_entry);
    ref_hart.trace[word] = events;
  endfunction

  function int unsigned new_store_id();
    return next_store_id++;
  endfunction

  // Record a store in program order at dispatch
  function void store_dispatch(int hart, int unsigned id, longint unsigned order,
                               logic [47:0] addr, int unsigned size, logic [63:0] data);
    sfl_tb_store_t record;
    sfl_tb_hart_ref ref_hart = harts[hart];
    if (ref_hart.stores.size() != 0 && ref_hart.stores[$].order >= order)
      sfl_tb_log::error($sformatf("refmodel: hart %0d store %0d dispatched out of program order", hart, id));
    record.store_id = id;
    record.hart = hart;
    record.order = order;
    record.addr = addr;
    record.size = size;
    record.data = data;
    record.committed = 0;
    record.commit_cycle = 0;
    ref_hart.stores.push_back(record);
    store_by_id[id] = record;
    for (int b = 0; b < size; b++) begin
      sfl_tb_byte_version_t version;
      // A line store (CBO.ZERO) repeats the doubleword
      version.value = data[(b % 8)*8 +: 8];
      version.store_id = id;
      version.order = order;
      version.committed = 0;
      append_version(ref_hart, addr + 48'(b), version);
    end
    if (shared_words && byte_values) begin
      for (int b = 0; b < size; b++) byte_writer[{addr + 48'(b), data[b*8 +: 8]}] = id;
    end else if (shared_words) begin
      if (value_owner.exists(data))
        sfl_tb_log::error($sformatf("refmodel: store value %h is not unique", data));
      value_owner[data] = id;
    end
  endfunction

  // Drop every store of a hart at or after a program-order point
  function void kill(int hart, longint unsigned order_from);
    sfl_tb_hart_ref ref_hart = harts[hart];
    while (ref_hart.stores.size() != 0 && ref_hart.stores[$].order >= order_from) begin
      sfl_tb_store_t record = ref_hart.stores.pop_back();
      if (record.committed)
        sfl_tb_log::error($sformatf("refmodel: hart %0d kill reaches committed store %0d", hart, record.store_id));
      for (int b = record.size - 1; b >= 0; b--) begin
        logic [47:0] addr = record.addr + 48'(b);
        if (ref_hart.spec[addr].size() == 0 || ref_hart.spec[addr][$].store_id != record.store_id)
          sfl_tb_log::error($sformatf("refmodel: byte %h out of order at kill", addr));
        else begin
          sfl_tb_byte_version_t versions[$] = ref_hart.spec[addr];
          void'(versions.pop_back());
          ref_hart.spec[addr] = versions;
        end
      end
      if (shared_words && byte_values) begin
        for (int b = 0; b < record.size; b++) byte_writer.delete({record.addr + 48'(b), record.data[b*8 +: 8]});
      end else if (shared_words) value_owner.delete(record.data);
      store_by_id.delete(record.store_id);
    end
  endfunction

  // Commit the oldest uncommitted store of a hart
  function void store_commit(int hart, int unsigned id);
    sfl_tb_hart_ref ref_hart = harts[hart];
    int position = -1;
    logic [47:0] commit_addr;
    foreach (ref_hart.stores[i]) begin
      if (!ref_hart.stores[i].committed) begin
        position = i;
        break;
      end
    end
    if (position < 0 || ref_hart.stores[position].store_id != id) begin
      sfl_tb_log::error($sformatf("refmodel: hart %0d commits store %0d out of order", hart, id));
      return;
    end
    commit_addr = ref_hart.stores[position].addr;
    ref_hart.stores[position].committed = 1;
    ref_hart.stores[position].commit_cycle = sfl_tb_log::cycle;
    store_by_id[id] = ref_hart.stores[position];
    stores_committed++;
    for (int b = 0; b < ref_hart.stores[position].size; b++) begin
      logic [47:0] addr = ref_hart.stores[position].addr + 48'(b);
      int slot = -1;
      foreach (ref_hart.spec[addr][k]) begin
        if (ref_hart.spec[addr][k].store_id == id) slot = k;
      end
      if (slot < 0) begin
        sfl_tb_log::error($sformatf("refmodel: byte %h of store %0d lost", addr, id));
        continue;
      end
      begin
        sfl_tb_byte_version_t versions[$] = ref_hart.spec[addr];
        logic [7:0] values[$];
        longint unsigned cycles[$];
        if (ref_hart.history.exists(addr)) begin
          values = ref_hart.history[addr];
          cycles = ref_hart.history_cycle[addr];
        end else begin
          values.push_back(base.read_byte(addr));
          cycles.push_back(0);
        end
        versions[slot].committed = 1;
        values.push_back(versions[slot].value);
        cycles.push_back(sfl_tb_log::cycle);
        ref_hart.history[addr] = values;
        ref_hart.history_cycle[addr] = cycles;
        ref_hart.last_store[addr] = id;
        ref_hart.last_commit[addr] = sfl_tb_log::cycle;
        // Keep only the newest committed version below the speculative ones
        while (slot > 0) begin
          void'(versions.pop_front());
          slot--;
        end
        ref_hart.spec[addr] = versions;
      end
    end
    // Drop committed records from the front of the store list
    while (ref_hart.stores.size() > 1 && ref_hart.stores[0].committed && ref_hart.stores[1].committed)
      void'(ref_hart.stores.pop_front());
    if (shared_words && !byte_values)
      append_event(harts[hart], commit_addr[47:3], '{is_write: 1, store_id: id, value: '0});
  endfunction

  // Program-order value of a load at dispatch: own youngest older store, else memory
  function void load_expect(int hart, logic [47:0] addr, int unsigned size, output logic [63:0] value,
                            output logic [7:0] own_mask);
    sfl_tb_hart_ref ref_hart = harts[hart];
    value = '0;
    own_mask = '0;
    for (int b = 0; b < size; b++) begin
      logic [47:0] byte_addr = addr + 48'(b);
      if (ref_hart.spec.exists(byte_addr) && ref_hart.spec[byte_addr].size() != 0) begin
        value[b*8 +: 8] = ref_hart.spec[byte_addr][$].value;
        own_mask[b] = 1'b1;
      end else begin
        value[b*8 +: 8] = base.read_byte(byte_addr);
      end
    end
  endfunction

  function bit line_unknown(int hart, logic [47:0] addr, int unsigned size);
    return harts[hart].unknown_line.exists(addr[47:6]) ||
           harts[hart].unknown_line.exists(addr[47:6] + 42'((addr[5:0] + size - 1) >> 6));
  endfunction

  // Newest committed bytes of a hart, which at the ROB head are the program-order value
  function logic [63:0] committed_view(int hart, logic [47:0] addr, int unsigned size);
    sfl_tb_hart_ref ref_hart = harts[hart];
    logic [63:0] value = '0;
    for (int b = 0; b < size; b++) begin
      logic [47:0] byte_addr = addr + 48'(b);
      if (ref_hart.spec.exists(byte_addr) && ref_hart.spec[byte_addr].size() != 0 &&
          ref_hart.spec[byte_addr][0].committed)
        value[b*8 +: 8] = ref_hart.spec[byte_addr][0].value;
      else value[b*8 +: 8] = base.read_byte(byte_addr);
    end
    return value;
  endfunction

  // Write of an AMO or a successful SC, performed at the head below every younger store
  function int unsigned atomic_write(int hart, longint unsigned order, logic [47:0] addr, int unsigned size,
                                     logic [63:0] data, longint unsigned commit_cycle = 0);
    sfl_tb_hart_ref ref_hart = harts[hart];
    sfl_tb_store_t record;
    int position = ref_hart.stores.size();
    record.store_id = new_store_id();
    record.hart = hart;
    record.order = order;
    record.addr = addr;
    record.size = size;
    record.data = data;
    record.committed = 1;
    record.commit_cycle = commit_cycle != 0 ? commit_cycle : sfl_tb_log::cycle;
    foreach (ref_hart.stores[i]) begin
      if (!ref_hart.stores[i].committed) begin
        position = i;
        break;
      end
    end
    if (position < ref_hart.stores.size() && ref_hart.stores[position].order < order)
      sfl_tb_log::error($sformatf("refmodel: hart %0d atomic write at order %0d passes uncommitted store %0d", hart,
                                  order, ref_hart.stores[position].store_id));
    ref_hart.stores.insert(position, record);
    store_by_id[record.store_id] = record;
    stores_committed++;
    for (int b = 0; b < size; b++) begin
      logic [47:0] byte_addr = addr + 48'(b);
      sfl_tb_byte_version_t versions[$];
      sfl_tb_byte_version_t version;
      logic [7:0] values[$];
      longint unsigned cycles[$];
      if (ref_hart.spec.exists(byte_addr)) versions = ref_hart.spec[byte_addr];
      while (versions.size() != 0 && versions[0].committed) void'(versions.pop_front());
      version.value = data[b*8 +: 8];
      version.store_id = record.store_id;
      version.order = order;
      version.committed = 1;
      versions.push_front(version);
      ref_hart.spec[byte_addr] = versions;
      if (ref_hart.history.exists(byte_addr)) begin
        values = ref_hart.history[byte_addr];
        cycles = ref_hart.history_cycle[byte_addr];
      end else begin
        values.push_back(base.read_byte(byte_addr));
        cycles.push_back(0);
      end
      values.push_back(data[b*8 +: 8]);
      cycles.push_back(record.commit_cycle);
      ref_hart.history[byte_addr] = values;
      ref_hart.history_cycle[byte_addr] = cycles;
      ref_hart.last_store[byte_addr] = record.store_id;
      ref_hart.last_commit[byte_addr] = sfl_tb_log::cycle;
    end
    if (shared_words) index_shared_write(record);
    return record.store_id;
  endfunction

  // Make an atomic write of a multi-hart run known to the load checks and to the coherence trace
  function void index_shared_write(sfl_tb_store_t record);
    if (byte_values) begin
      for (int b = 0; b < record.size; b++) byte_writer[{record.addr + 48'(b), record.data[b*8 +: 8]}] = record.store_id;
      return;
    end
    if (record.size != 8 || record.addr[2:0] != 0) return;
    if (value_owner.exists(record.data))
      sfl_tb_log::error($sformatf("refmodel: atomic write value %h of hart %0d is not unique", record.data,
                                  record.hart));
    value_owner[record.data] = record.store_id;
    append_event(harts[record.hart], record.addr[47:3], '{is_write: 1, store_id: record.store_id, value: '0});
  endfunction

  // Newest committed bytes of the hart itself, as a byte mask
  function logic [7:0] committed_mask(int hart, logic [47:0] addr, int unsigned size);
    sfl_tb_hart_ref ref_hart = harts[hart];
    logic [7:0] mask = '0;
    for (int b = 0; b < size; b++) begin
      logic [47:0] byte_addr = addr + 48'(b);
      mask[b] = ref_hart.spec.exists(byte_addr) && ref_hart.spec[byte_addr].size() != 0 &&
                ref_hart.spec[byte_addr][0].committed;
    end
    return mask;
  endfunction

  // Read of an LR or AMO in a multi-hart run, entered into the hart's coherence trace
  function void atomic_read(int hart, logic [47:0] addr, int unsigned size, logic [63:0] raw);
    if (!shared_words || byte_values || size != 8 || addr[2:0] != 0) return;
    append_event(harts[hart], addr[47:3], '{is_write: 0, store_id: 0, value: raw});
  endfunction

  // Store whose doubleword value a multi-hart read returned, 0 for the initial value
  function int unsigned source_of(logic [63:0] value);
    return value_owner.exists(value) ? value_owner[value] : 0;
  endfunction

  function int unsigned event_id(sfl_tb_coh_event_t event_entry);
    return event_entry.is_write ? event_entry.store_id : source_of(event_entry.value);
  endfunction

  // Check again the reads of values that an atomic without a result yet may have written
  function void resolve_deferred();
    longint unsigned now = sfl_tb_log::cycle;
    resolving = 1;
    foreach (deferred[d]) begin
      string why;
      sfl_tb_log::cycle = deferred[d].cycle;
      if (!check_shared_load(deferred[d].hart, deferred[d].addr, deferred[d].size, deferred[d].expected_raw,
                             deferred[d].own_mask, deferred[d].seen_raw, why))
        sfl_tb_log::error($sformatf("refmodel: hart %0d read of %h written back in cycle %0d: %s", deferred[d].hart,
                                    deferred[d].addr, deferred[d].cycle, why));
    end
    if (deferred.size() != 0)
      sfl_tb_log::debug($sformatf("refmodel: %0d reads of atomic values checked again", deferred.size()));
    deferred.delete();
    resolving = 0;
    sfl_tb_log::cycle = now;
  endfunction

  // A committed atomic may write a value that other harts read before its result names it
  function void atomic_committed();
    atomics_pending++;
  endfunction

  function void atomic_reported();
    if (atomics_pending != 0) atomics_pending--;
    if (atomics_pending == 0 && deferred.size() != 0) resolve_deferred();
  endfunction

  function void defer(int hart, logic [47:0] addr, int unsigned size, logic [63:0] expected_raw, logic [7:0] own_mask,
                      logic [63:0] seen_raw);
    deferred.push_back('{hart: hart, addr: addr, size: size, expected_raw: expected_raw, own_mask: own_mask,
                         seen_raw: seen_raw, cycle: sfl_tb_log::cycle});
  endfunction

  // New memory value of an RV64A AMO; word operations use the low 32 bits
  static function logic [63:0] amo_compute(amo_op_e amo_op, logic [63:0] old, logic [63:0] operand, mem_size_e size);
    logic [63:0] a = old;
    logic [63:0] b = operand;
    logic [63:0] result;
    if (size == SIZE_W) begin
      a = {{32{old[31]}}, old[31:0]};
      b = {{32{operand[31]}}, operand[31:0]};
    end
    case (amo_op)
      AMO_SWAP: result = b;
      AMO_ADD:  result = a + b;
      AMO_XOR:  result = a ^ b;
      AMO_AND:  result = a & b;
      AMO_OR:   result = a | b;
      AMO_MIN:  result = $signed(a) < $signed(b) ? a : b;
      AMO_MAX:  result = $signed(a) > $signed(b) ? a : b;
      AMO_MINU: result = size == SIZE_W ? (a[31:0] < b[31:0] ? a : b) : (a < b ? a : b);
      AMO_MAXU: result = size == SIZE_W ? (a[31:0] > b[31:0] ? a : b) : (a > b ? a : b);
      default:  result = 'x;
    endcase
    if (size == SIZE_W) result = {32'h0, result[31:0]};
    return result;
  endfunction

  // Check one load writeback against its program-order value
  function bit check_load(int hart, logic [47:0] addr, int unsigned size, logic [63:0] expected_raw,
                          logic [7:0] own_mask, logic [63:0] seen_raw, output string why);
    why = "";
    loads_checked++;
    if (line_unknown(hart, addr, size)) return 1;
    if (!shared_words) begin
      if (expected_raw != seen_raw) begin
        why = $sformatf("expected %h, seen %h", expected_raw, seen_raw);
        return 0;
      end
      return 1;
    end
    return check_shared_load(hart, addr, size, expected_raw, own_mask, seen_raw, why);
  endfunction

  // Multi-hart word loads: own youngest older store, or another hart's committed store
  function bit check_shared_load(int hart, logic [47:0] addr, int unsigned size, logic [63:0] expected_raw,
                                 logic [7:0] own_mask, logic [63:0] seen_raw, output string why);
    sfl_tb_store_t writer;
    why = "";
    if (byte_values) return check_shared_bytes(hart, addr, size, expected_raw, own_mask, seen_raw, why);
    if (size != 8 || addr[2:0] != 0) begin
      why = "multi-hart checks take aligned doubleword loads only";
      return 0;
    end
    if (seen_raw == expected_raw) return 1;
    if (!value_owner.exists(seen_raw)) begin
      if (seen_raw == base.read_bytes(addr, 8)) begin
        if (own_mask != 0) why = $sformatf("initial value %h read after own store %h", seen_raw, expected_raw);
        return own_mask == 0;
      end
      if (!resolving && atomics_pending != 0) begin
        defer(hart, addr, size, expected_raw, own_mask, seen_raw);
        return 1;
      end
      why = $sformatf("value %h was never stored by any hart (own view %h)", seen_raw, expected_raw);
      return 0;
    end
    writer = store_by_id[value_owner[seen_raw]];
    if (writer.hart == hart) begin
      why = $sformatf("own store value %h read, but the youngest older own store wrote %h", seen_raw,
                      expected_raw);
      return 0;
    end
    if (!writer.committed || writer.commit_cycle > sfl_tb_log::cycle) begin
      why = $sformatf("value %h of hart %0d store %0d seen prior that store committed", seen_raw,
                      writer.hart, writer.store_id);
      return 0;
    end
    if (writer.addr != addr) begin
      why = $sformatf("value %h belongs to address %h", seen_raw, writer.addr);
      return 0;
    end
    return 1;
  endfunction

  // Multi-hart loads of any size: each byte from the own youngest older store or a committed store of another hart
  function bit check_shared_bytes(int hart, logic [47:0] addr, int unsigned size, logic [63:0] expected_raw,
                                  logic [7:0] own_mask, logic [63:0] seen_raw, output string why);
    why = "";
    for (int b = 0; b < size; b++) begin
      logic [47:0] byte_addr = addr + 48'(b);
      logic [7:0] value = seen_raw[b*8 +: 8];
      sfl_tb_store_t writer;
      if (value == expected_raw[b*8 +: 8]) continue;
      if (!byte_writer.exists({byte_addr, value})) begin
        if (value == base.read_byte(byte_addr) && !own_mask[b]) continue;
        if (!resolving && atomics_pending != 0) begin
          defer(hart, addr, size, expected_raw, own_mask, seen_raw);
          return 1;
        end
        why = $sformatf("byte %h holds %h, which no store of a hart wrote after the own view %h", byte_addr, value,
                        expected_raw[b*8 +: 8]);
        return 0;
      end
      writer = store_by_id[byte_writer[{byte_addr, value}]];
      if (writer.hart == hart) begin
        why = $sformatf("byte %h holds %h of own store %0d, but the youngest older own store wrote %h", byte_addr,
                        value, writer.store_id, expected_raw[b*8 +: 8]);
        return 0;
      end
      if (!writer.committed || writer.commit_cycle > sfl_tb_log::cycle) begin
        why = $sformatf("byte %h holds %h of hart %0d store %0d prior to its commit", byte_addr, value, writer.hart,
                        writer.store_id);
        return 0;
      end
    end
    return 1;
  endfunction

  // Pass every retired op to the axiom check
  function void retire_event(int hart, mop_type_e mtype, logic [47:0] addr, int unsigned size, logic [63:0] seen,
                             logic [63:0] data, amo_op_e amo_op, bit aq, bit rl, fence_set_t pred,
                             fence_set_t succ);
    if (axioms == null) return;
    case (mtype)
      MOP_LOAD: void'(axioms.record(hart, AX_LOAD, addr, size, seen, '0));
      MOP_STORE: void'(axioms.record(hart, AX_STORE, addr, size, '0, data));
      MOP_FENCE: void'(axioms.record(hart, AX_FENCE, '0, 0, '0, '0, 0, 0, pred, succ));
      MOP_FENCE_TSO: axioms.record_fence_tso(hart);
      MOP_AMO:
      void'(axioms.record(hart, AX_AMO, addr, size, seen, amo_compute(amo_op, seen, data, size == 4 ? SIZE_W : SIZE_D),
                          aq, rl));
      MOP_LR: void'(axioms.record(hart, AX_LR, addr, size, seen, '0, aq, rl));
      MOP_SC: if (seen == 0) void'(axioms.record(hart, AX_SC, addr, size, '0, data, aq, rl));
      default: ;
    endcase
  endfunction

  // Record a retired load in the hart's coherence trace
  function void load_retire(int hart, logic [47:0] addr, logic [63:0] seen_raw);
    if (!shared_words || byte_values) return;
    append_event(harts[hart], addr[47:3], '{is_write: 0, store_id: 0, value: seen_raw});
  endfunction

  function void amo_record(int unsigned read_id, int unsigned write_id);
    amo_pairs.push_back('{by_value: 1'b0, read_value: '0, read_id: read_id, write_id: write_id});
  endfunction

  // Pair an atomic write with the value its LR or AMO read, resolved at the check
  function void amo_record_value(logic [63:0] read_value, int unsigned write_id);
    amo_pairs.push_back('{by_value: 1'b1, read_value: read_value, read_id: 0, write_id: write_id});
  endfunction

  // Check data that left a hart for the L2 (writeback or snoop data)
  function void observe_l2_data(int hart, logic [41:0] line, logic [511:0] data, string source);
    sfl_tb_hart_ref ref_hart = harts[hart];
    if (ref_hart.unknown_line.exists(line)) return;
    for (int b = 0; b < 64; b++) begin
      logic [47:0] addr = {line, 6'(b)};
      logic [7:0] value = data[b*8 +: 8];
      l2_bytes_checked++;
      if (shared_words) begin
        check_shared_byte(hart, addr, value, source);
        continue;
      end
      if (!ref_hart.history.exists(addr)) begin
        if (value != base.read_byte(addr))
          sfl_tb_log::error($sformatf("refmodel: %s from hart %0d, byte %h holds %h but no store to it committed (memory %h)",
                                      source, hart, addr, value, base.read_byte(addr)));
        continue;
      end
      begin
        int unsigned from = ref_hart.observed.exists(addr) ? ref_hart.observed[addr] : 0;
        int found = -1;
        for (int k = from; k < ref_hart.history[addr].size(); k++) begin
          if (ref_hart.history[addr][k] == value) begin
            found = k;
            break;
          end
        end
        if (found < 0)
          sfl_tb_log::error($sformatf("refmodel: %s from hart %0d, byte %h holds %h, which no committed store from version %0d on wrote (newest %h)",
                                      source, hart, addr, value, from, ref_hart.history[addr][$]));
        else
          ref_hart.observed[addr] = found;
      end
    end
  endfunction

  // Multi-hart bytes: any committed store's byte, or the initial value
  function void check_shared_byte(int hart, logic [47:0] addr, logic [7:0] value, string source);
    if (axioms != null) axioms.observe(addr, value);
    if (value == base.read_byte(addr)) return;
    foreach (harts[h]) begin
      if (harts[h].history.exists(addr)) begin
        foreach (harts[h].history[addr][k])
          if (harts[h].history[addr][k] == value) return;
      end
    end
    sfl_tb_log::error($sformatf("refmodel: %s from hart %0d, byte %h holds %h, which no committed store wrote",
                                source, hart, addr, value));
  endfunction

  // Final value of every byte the hart committed
  function void final_compare(int hart, sfl_tb_memory memory, output int unsigned compared,
                              output int unsigned mismatches);
    sfl_tb_hart_ref ref_hart = harts[hart];
    compared = 0;
    mismatches = 0;
    foreach (ref_hart.history[addr]) begin
      if (ref_hart.unknown_line.exists(addr[47:6])) continue;
      compared++;
      if (memory.read_byte(addr) != ref_hart.history[addr][$]) begin
        int unsigned versions = ref_hart.history[addr].size();
        mismatches++;
        sfl_tb_log::error($sformatf("refmodel: final memory byte %h is %h, last committed store wrote %h (store %0d committed in cycle %0d; %0d versions, the one before %h)",
                                    addr, memory.read_byte(addr), ref_hart.history[addr][$], ref_hart.last_store[addr],
                                    ref_hart.last_commit[addr], versions,
                                    versions > 1 ? ref_hart.history[addr][versions - 2] : 8'h0));
      end
    end
  endfunction

  // Restart a hart from the memory image after its reset
  function void resync(int hart, sfl_tb_memory memory);
    harts[hart] = new(hart);
    foreach (memory.lines[line]) base.write_line(line, memory.lines[line]);
  endfunction

  function void mark_unknown(int hart, logic [41:0] line);
    harts[hart].unknown_line[line] = 1;
  endfunction

  // Check one coherence order per word across every hart's trace
  function void coherence_check();
    logic [44:0] words[$];
    int unsigned checked = 0;
    int bad = 0;
    int unsigned pair_read[$];
    int unsigned pair_write[$];
    resolve_deferred();
    if (axioms != null) void'(axioms.check_and_report(axiom_model, "run"));
    foreach (amo_pairs[p]) begin
      pair_read.push_back(amo_pairs[p].by_value ? source_of(amo_pairs[p].read_value) : amo_pairs[p].read_id);
      pair_write.push_back(amo_pairs[p].write_id);
    end
    foreach (harts[h]) foreach (harts[h].trace[w]) words.push_back(w);
    words = words.unique();
    foreach (words[i]) begin
      int unsigned successors[int unsigned][$];
      checked++;
      foreach (harts[h]) begin
        if (!harts[h].trace.exists(words[i])) continue;
        for (int k = 1; k < harts[h].trace[words[i]].size(); k++) begin
          int unsigned prior = event_id(harts[h].trace[words[i]][k-1]);
          int unsigned after = event_id(harts[h].trace[words[i]][k]);
          if (prior != after) begin
            int unsigned next_nodes[$];
            if (successors.exists(prior)) next_nodes = successors[prior];
            next_nodes.push_back(after);
            successors[prior] = next_nodes;
          end
          else if (harts[h].trace[words[i]][k].is_write) begin
            sfl_tb_log::error($sformatf("refmodel: hart %0d word %h store %0d ordered after itself", h,
                                        {words[i], 3'b0}, after));
            bad++;
          end
        end
      end
      foreach (pair_write[p]) begin
        if (store_by_id.exists(pair_write[p]) && store_by_id[pair_write[p]].addr[47:3] == words[i]) begin
          int unsigned next_nodes[$];
          if (successors.exists(pair_read[p])) next_nodes = successors[pair_read[p]];
          next_nodes.push_back(pair_write[p]);
          successors[pair_read[p]] = next_nodes;
        end
      end
      // The initial value comes first in every coherence order
      begin
        int unsigned nodes[$];
        int unsigned first_nodes[$];
        foreach (successors[node]) begin
          nodes.push_back(node);
          foreach (successors[node][k]) nodes.push_back(successors[node][k]);
        end
        nodes = nodes.unique();
        if (successors.exists(0)) first_nodes = successors[0];
        foreach (nodes[k]) if (nodes[k] != 0) first_nodes.push_back(nodes[k]);
        successors[0] = first_nodes;
      end
      if (has_cycle(successors)) begin
        sfl_tb_log::error($sformatf("refmodel: word %h has no single coherence order", {words[i], 3'b0}));
        bad++;
      end
      foreach (pair_write[p]) begin
        if (!store_by_id.exists(pair_write[p]) || store_by_id[pair_write[p]].addr[47:3] != words[i]) continue;
        foreach (successors[node]) begin
          if (node == pair_read[p] || node == pair_write[p]) continue;
          if (reaches(successors, pair_read[p], node) && reaches(successors, node, pair_write[p])) begin
            sfl_tb_log::error($sformatf("refmodel: store %0d falls inside AMO %0d to %0d on word %h", node,
                                        pair_read[p], pair_write[p], {words[i], 3'b0}));
            bad++;
          end
        end

        // Only one atomic write can follow the write it read
        for (int q = p + 1; q < pair_write.size(); q++) begin
          if (pair_read[q] != pair_read[p] || !store_by_id.exists(pair_write[q]) ||
              store_by_id[pair_write[q]].addr[47:3] != words[i])
            continue;
          sfl_tb_log::error($sformatf("refmodel: AMO writes %0d and %0d both read store %0d on word %h", pair_write[p],
                                      pair_write[q], pair_read[p], {words[i], 3'b0}));
          bad++;
        end
      end
    end
    coherence_violations = bad;
    sfl_tb_log::info($sformatf("refmodel: coherence order checked on %0d words, %0d violations", checked, bad));
  endfunction

  function bit reaches(int unsigned successors[int unsigned][$], int unsigned from, int unsigned to);
    int unsigned stack[$];
    bit seen[int unsigned];
    stack.push_back(from);
    while (stack.size() != 0) begin
      int unsigned node = stack.pop_back();
      if (node == to) return 1;
      if (seen.exists(node)) continue;
      seen[node] = 1;
      if (successors.exists(node)) foreach (successors[node][k]) stack.push_back(successors[node][k]);
    end
    return 0;
  endfunction

  // Find a cycle with a colouring depth-first search
  function bit has_cycle(int unsigned successors[int unsigned][$]);
    int colour[int unsigned];
    foreach (successors[root]) begin
      int unsigned stack[$];
      int unsigned position[$];
      if (colour.exists(root)) continue;
      stack.push_back(root);
      position.push_back(0);
      colour[root] = 1;
      while (stack.size() != 0) begin
        int unsigned node = stack[$];
        int unsigned next = position[$];
        if (successors.exists(node) && next < successors[node].size()) begin
          int unsigned child = successors[node][next];
          position[$] = next + 1;
          if (colour.exists(child) && colour[child] == 1) return 1;
          if (!colour.exists(child)) begin
            colour[child] = 1;
            stack.push_back(child);
            position.push_back(0);
          end
        end else begin
          colour[node] = 2;
          void'(stack.pop_back());
          void'(position.pop_back());
        end
      end
    end
    return 0;
  endfunction
endclass
