// Memory-model axioms over a multi-hart run

typedef enum int {
  AX_LOAD,
  AX_STORE,
  AX_AMO,
  AX_LR,
  AX_SC,
  AX_FENCE
} sfl_tb_ax_kind_e;

typedef enum int {
  EDGE_PPO,
  EDGE_RFE,
  EDGE_CO,
  EDGE_FR
} sfl_tb_ax_edge_e;

// One retired memory operation or fence
class sfl_tb_ax_event;
  int              id;
  int              hart;
  int              position;
  sfl_tb_ax_kind_e kind;
  logic [47:0]     addr;
  int unsigned     size;
  logic [63:0]     read_raw;
  logic [63:0]     write_raw;
  bit              reads;
  bit              writes;
  bit              aq;
  bit              rl;
  fence_set_t      pred;
  fence_set_t      succ;
  int              source[8];
  int              pair;

  function bit touches(logic [47:0] byte_addr);
    return (reads || writes) && byte_addr >= addr && byte_addr < addr + 48'(size);
  endfunction

  function string describe();
    string text = $sformatf("hart %0d #%0d %s", hart, position, kind.name());
    if (kind == AX_FENCE) return {text, " ", set_text(pred), ".", set_text(succ)};
    if (aq) text = {text, ".aq"};
    if (rl) text = {text, ".rl"};
    text = {text, $sformatf(" %h/%0d", addr, size)};
    if (reads) text = {text, $sformatf(" read %h", read_raw)};
    if (writes) text = {text, $sformatf(" wrote %h", write_raw)};
    return text;
  endfunction

  static function string set_text(fence_set_t set);
    string text = "";
    if (set.i) text = {text, "i"};
    if (set.o) text = {text, "o"};
    if (set.r) text = {text, "r"};
    if (set.w) text = {text, "w"};
    return text;
  endfunction
endclass

// Writers and derived coherence edges of one byte
class sfl_tb_ax_byte;
  logic [47:0] addr;
  logic [7:0]  initial_value;
  int          writes[$];
  int          seen[$];
  int          co_from[$];
  int          co_to[$];
  int          next_of[int][$];
endclass

class sfl_tb_ax_thread;
  int ids[$];
endclass

// Directed graph with tagged edges, compacted before a search
class sfl_tb_ax_graph;
  int nodes;
  int edge_from[$];
  int edge_to[$];
  int edge_kind[$];
  int first[];
  int target[];
  int kind[];

  function new(int count);
    nodes = count;
  endfunction

  function void add(int from, int to, int tag);
    if (from == to) return;
    edge_from.push_back(from);
    edge_to.push_back(to);
    edge_kind.push_back(tag);
  endfunction

  function void build();
    int fill[];
    first = new[nodes + 1];
    target = new[edge_from.size()];
    kind = new[edge_from.size()];
    fill = new[nodes + 1];
    foreach (first[n]) first[n] = 0;
    foreach (edge_from[e]) first[edge_from[e] + 1]++;
    for (int n = 1; n <= nodes; n++) first[n] += first[n-1];
    for (int n = 0; n <= nodes; n++) fill[n] = first[n];
    foreach (edge_from[e]) begin
      target[fill[edge_from[e]]] = edge_to[e];
      kind[fill[edge_from[e]]] = edge_kind[e];
      fill[edge_from[e]]++;
    end
  endfunction

  // Depth-first search; on a cycle, return its nodes and the tag of the edge leaving each
  function bit find_cycle(output int cycle[$], output int tags[$]);
    int colour[];
    int stack[$];
    int cursor[$];
    int via[$];
    int depth_of[];
    cycle.delete();
    tags.delete();
    colour = new[nodes];
    depth_of = new[nodes];
    foreach (colour[n]) colour[n] = 0;
    for (int root = 0; root < nodes; root++) begin
      if (colour[root] != 0) continue;
      stack.push_back(root);
      cursor.push_back(first[root]);
      via.push_back(-1);
      colour[root] = 1;
      depth_of[root] = 0;
      while (stack.size() != 0) begin
        int node = stack[$];
        int position = cursor[$];
        if (position < first[node+1]) begin
          int child = target[position];
          cursor[$] = position + 1;
          if (colour[child] == 1) begin
            for (int d = depth_of[child]; d < stack.size(); d++) begin
              cycle.push_back(stack[d]);
              tags.push_back(d + 1 < stack.size() ? via[d+1] : kind[position]);
            end
            return 1;
          end
          if (colour[child] == 0) begin
            colour[child] = 1;
            depth_of[child] = stack.size();
            stack.push_back(child);
            cursor.push_back(first[child]);
            via.push_back(kind[position]);
          end
        end else begin
          colour[node] = 2;
          void'(stack.pop_back());
          void'(cursor.pop_back());
          void'(via.pop_back());
        end
      end
    end
    return 0;
  endfunction

  function bit reaches(int from, int to);
    int stack[$];
    bit seen[int];
    stack.push_back(from);
    while (stack.size() != 0) begin
      int node = stack.pop_back();
      if (node == to) return 1;
      if (seen.exists(node)) continue;
      seen[node] = 1;
      for (int e = first[node]; e < first[node+1]; e++) stack.push_back(target[e]);
    end
    return 0;
  endfunction
endclass

class sfl_tb_axioms;
  int num_harts;
  sfl_tb_memory initial_image;
  sfl_tb_ax_event events[$];
  sfl_tb_ax_thread threads[];
  sfl_tb_ax_byte bytes[logic [47:0]];
  int writer_of[logic [55:0]];
  logic [7:0] last_observed[logic [47:0]];
  logic [47:0] observed_addr[$];
  logic [7:0] observed_value[$];
  int open_lr[];

  string violations[$];
  string violation_kinds[$];
  int unsigned report_limit = 8;
  int unsigned edges_checked;

  function new(int harts, sfl_tb_memory image);
    num_harts = harts;
    initial_image = image;
    threads = new[harts];
    open_lr = new[harts];
    foreach (threads[h]) begin
      threads[h] = new();
      open_lr[h] = 0;
    end
    events.push_back(null);
  endfunction

  static function string edge_name(int tag);
    case (tag)
      EDGE_PPO: return "ppo";
      EDGE_RFE: return "rfe";
      EDGE_CO: return "co";
      default: return "fr";
    endcase
  endfunction

  function void violation(string kind, string message);
    violations.push_back(message);
    violation_kinds.push_back(kind);
  endfunction

  function int count(string kind);
    int total = 0;
    foreach (violation_kinds[v]) if (violation_kinds[v] == kind) total++;
    return total;
  endfunction

  function sfl_tb_ax_byte byte_at(logic [47:0] addr);
    if (!bytes.exists(addr)) begin
      sfl_tb_ax_byte entry = new();
      entry.addr = addr;
      entry.initial_value = initial_image.read_byte(addr);
      bytes[addr] = entry;
    end
    return bytes[addr];
  endfunction

  // -------------------------------------------------------------------------
  // Recording
  // -------------------------------------------------------------------------

  // Append one operation to a hart's program order; a failed SC is not an event
  function int record(int hart, sfl_tb_ax_kind_e kind, logic [47:0] addr, int unsigned size,
                      logic [63:0] read_raw, logic [63:0] write_raw, bit aq = 0, bit rl = 0,
                      fence_set_t pred = '0, fence_set_t succ = '0);
    sfl_tb_ax_event item = new();
    item.id = events.size();
    item.hart = hart;
    item.position = threads[hart].ids.size();
    item.kind = kind;
    item.addr = addr;
    item.size = size;
    item.read_raw = read_raw;
    item.write_raw = write_raw;
    item.reads = kind inside {AX_LOAD, AX_AMO, AX_LR};
    item.writes = kind inside {AX_STORE, AX_AMO, AX_SC};
    item.aq = aq;
    item.rl = rl;
    item.pred = pred;
    item.succ = succ;
    item.pair = 0;
    foreach (item.source[b]) item.source[b] = -1;
    if (kind == AX_LR) open_lr[hart] = item.id;
    if (kind == AX_SC) begin
      item.pair = open_lr[hart];
      open_lr[hart] = 0;
    end
    events.push_back(item);
    threads[hart].ids.push_back(item.id);
    if (item.writes) for (int b = 0; b < size; b++) void'(byte_at(addr + 48'(b)));
    return item.id;
  endfunction

  // FENCE.TSO orders loads before loads and stores, and stores before stores
  function void record_fence_tso(int hart);
    void'(record(hart, AX_FENCE, '0, 0, '0, '0, 0, 0, '{i: 1'b0, o: 1'b0, r: 1'b1, w: 1'b0},
                 '{i: 1'b0, o: 1'b0, r: 1'b1, w: 1'b1}));
    void'(record(hart, AX_FENCE, '0, 0, '0, '0, 0, 0, '{i: 1'b0, o: 1'b0, r: 1'b0, w: 1'b1},
                 '{i: 1'b0, o: 1'b0, r: 1'b0, w: 1'b1}));
  endfunction

  // Note a byte value that left an L1, which fixes part of the coherence order
  function void observe(logic [47:0] addr, logic [7:0] value);
    if (last_observed.exists(addr) && last_observed[addr] == value) return;
    last_observed[addr] = value;
    observed_addr.push_back(addr);
    observed_value.push_back(value);
  endfunction

  // -------------------------------------------------------------------------
  // Checks
  // -------------------------------------------------------------------------

  // Check the run; return the number of violations
  function int check(mem_model_e model);
    violations.delete();
    violation_kinds.delete();
    edges_checked = 0;
    index_writers();
    resolve_reads();
    derive_coherence();
    check_order(model);
    check_atomicity();
    return violations.size();
  endfunction

  function void index_writers();
    writer_of.delete();
    foreach (bytes[a]) bytes[a].writes.delete();
    for (int id = 1; id < events.size(); id++) begin
      sfl_tb_ax_event item = events[id];
      if (!item.writes) continue;
      for (int b = 0; b < item.size; b++) begin
        logic [47:0] addr = item.addr + 48'(b);
        logic [7:0] value = item.write_raw[b*8 +: 8];
        sfl_tb_ax_byte entry = byte_at(addr);
        if (writer_of.exists({addr, value}))
          violation("setup", $sformatf("byte %h value %h is written by both %s and %s, so reads cannot be told apart",
                                       addr, value, events[writer_of[{addr, value}]].describe(), item.describe()));
        else if (value == entry.initial_value)
          violation("setup", $sformatf("byte %h value %h of %s equals the initial value", addr, value,
                                       item.describe()));
        writer_of[{addr, value}] = id;
        entry.writes.push_back(id);
      end
    end
  endfunction

  function void resolve_reads();
    for (int id = 1; id < events.size(); id++) begin
      sfl_tb_ax_event item = events[id];
      if (!item.reads) continue;
      for (int b = 0; b < item.size; b++) begin
        logic [47:0] addr = item.addr + 48'(b);
        logic [7:0] value = item.read_raw[b*8 +: 8];
        if (writer_of.exists({addr, value})) begin
          sfl_tb_ax_event writer = events[writer_of[{addr, value}]];
          item.source[b] = writer.id;
          if (writer.hart == item.hart && writer.position > item.position)
            violation("value", $sformatf("%s reads byte %h from its own younger %s", item.describe(), addr,
                                         writer.describe()));
          if (writer.id == item.id)
            violation("value", $sformatf("%s reads byte %h from its own write", item.describe(), addr));
        end else if (value == initial_image.read_byte(addr)) begin
          item.source[b] = 0;
        end else begin
          violation("value", $sformatf("%s reads %h at byte %h, which no store wrote", item.describe(), value,
                                       addr));
        end
      end
    end
  endfunction

  function void add_co(sfl_tb_ax_byte entry, int from, int to);
    if (from == to) return;
    entry.co_from.push_back(from);
    entry.co_to.push_back(to);
  endfunction

  // Per byte: each hart's accesses in program order and the L2's view give the coherence order
  function void derive_coherence();
    foreach (bytes[a]) begin
      bytes[a].co_from.delete();
      bytes[a].co_to.delete();
      bytes[a].seen.delete();
      bytes[a].next_of.delete();
    end
    foreach (threads[h]) begin
      int last[logic [47:0]];
      foreach (threads[h].ids[k]) begin
        sfl_tb_ax_event item = events[threads[h].ids[k]];
        for (int b = 0; b < item.size; b++) begin
          logic [47:0] addr = item.addr + 48'(b);
          if (item.reads && item.source[b] >= 0) begin
            if (last.exists(addr)) add_co(byte_at(addr), last[addr], item.source[b]);
            last[addr] = item.source[b];
          end
          if (item.writes) begin
            if (last.exists(addr)) add_co(byte_at(addr), last[addr], item.id);
            last[addr] = item.id;
          end
        end
      end
    end

    // Versions seen leaving the L1s, in the order the L2 saw them
    foreach (observed_addr[k]) begin
      logic [47:0] addr = observed_addr[k];
      int writer = -1;
      sfl_tb_ax_byte entry;
      if (writer_of.exists({addr, observed_value[k]})) writer = writer_of[{addr, observed_value[k]}];
      else if (observed_value[k] == initial_image.read_byte(addr)) writer = 0;
      if (writer < 0) continue;
      entry = byte_at(addr);
      if (entry.seen.size() != 0 && entry.seen[$] == writer) continue;
      if (entry.seen.size() != 0) add_co(entry, entry.seen[$], writer);
      entry.seen.push_back(writer);
    end

    // The initial value comes first
    foreach (bytes[a]) begin
      sfl_tb_ax_byte entry = bytes[a];
      int cycle[$];
      int tags[$];
      sfl_tb_ax_graph graph;
      int local_of[int];
      int ids[$];
      foreach (entry.writes[k]) add_co(entry, 0, entry.writes[k]);
      ids.push_back(0);
      local_of[0] = 0;
      foreach (entry.writes[k]) begin
        local_of[entry.writes[k]] = ids.size();
        ids.push_back(entry.writes[k]);
      end
      graph = new(ids.size());
      foreach (entry.co_from[e]) begin
        if (!local_of.exists(entry.co_from[e]) || !local_of.exists(entry.co_to[e])) continue;
        graph.add(local_of[entry.co_from[e]], local_of[entry.co_to[e]], EDGE_CO);
      end
      graph.build();
      edges_checked += graph.edge_from.size();
      foreach (entry.co_from[e]) begin
        int successors[$];
        if (entry.next_of.exists(entry.co_from[e])) successors = entry.next_of[entry.co_from[e]];
        successors.push_back(entry.co_to[e]);
        entry.next_of[entry.co_from[e]] = successors;
      end
      if (graph.find_cycle(cycle, tags)) begin
        string text = "";
        foreach (cycle[k]) text = {text, " ", ids[cycle[k]] == 0 ? "initial" : events[ids[cycle[k]]].describe(), ";"};
        violation("coherence", $sformatf("byte %h has no single coherence order, cycle of writes:%s", entry.addr,
                                         text));
      end
    end
  endfunction

  // Preserved program order of the active model, plus rfe, co and fr, must be acyclic
  function void check_order(mem_model_e model);
    sfl_tb_ax_graph graph = new(events.size());
    int cycle[$];
    int tags[$];
    foreach (threads[h]) add_ppo(graph, threads[h].ids, model);
    for (int id = 1; id < events.size(); id++) begin
      sfl_tb_ax_event item = events[id];
      if (!item.reads) continue;
      for (int b = 0; b < item.size; b++) begin
        int source = item.source[b];
        sfl_tb_ax_byte entry;
        if (source < 0) continue;
        if (source > 0 && events[source].hart != item.hart) graph.add(source, id, EDGE_RFE);
        entry = byte_at(item.addr + 48'(b));
        if (entry.next_of.exists(source)) foreach (entry.next_of[source][k])
          if (entry.next_of[source][k] != id) graph.add(id, entry.next_of[source][k], EDGE_FR);
      end
    end
    foreach (bytes[a]) foreach (bytes[a].co_from[e])
      if (bytes[a].co_from[e] != 0) graph.add(bytes[a].co_from[e], bytes[a].co_to[e], EDGE_CO);
    graph.build();
    edges_checked += graph.edge_from.size();
    if (graph.find_cycle(cycle, tags)) begin
      string text = "";
      foreach (cycle[k]) begin
        if (k == report_limit) begin
          text = {text, " ..."};
          break;
        end
        text = {text, " ", events[cycle[k]].describe(), " -", edge_name(tags[k]), "->"};
      end
      violation("order", $sformatf("%s forbids the run, cycle:%s back to the start", model.name(), text));
    end
  endfunction

  static function bit in_set(sfl_tb_ax_event item, fence_set_t set);
    return (item.reads && set.r) || (item.writes && set.w);
  endfunction

  function void add_ppo(sfl_tb_ax_graph graph, int ids[$], mem_model_e model);
    sfl_tb_ax_thread runs[logic [47:0]];

    // TSO: everything except a store before a later load; AMOs and w-to-r fences order all
    if (model == MODEL_TSO) begin
      int next_read = -1;
      int next_write = -1;
      for (int k = ids.size() - 1; k >= 0; k--) begin
        sfl_tb_ax_event item = events[ids[k]];
        bit barrier = item.kind == AX_AMO || (item.kind == AX_FENCE && item.pred.w && item.succ.r);
        bit read_class = barrier || (item.kind != AX_FENCE && item.reads);
        bit write_class = barrier || (item.kind != AX_FENCE && item.writes);
        if (read_class) begin
          if (next_read >= 0) graph.add(ids[k], next_read, EDGE_PPO);
          if (next_write >= 0) graph.add(ids[k], next_write, EDGE_PPO);
        end else if (write_class && next_write >= 0) begin
          graph.add(ids[k], next_write, EDGE_PPO);
        end
        if (read_class) next_read = ids[k];
        if (write_class) next_write = ids[k];
      end
    end

    // Same address: anything before a store to an overlapping byte, and loads of one byte from different writers
    foreach (ids[k]) begin
      sfl_tb_ax_event item = events[ids[k]];
      for (int b = 0; b < item.size; b++) begin
        logic [47:0] addr = item.addr + 48'(b);
        sfl_tb_ax_thread run;
        if (!runs.exists(addr)) runs[addr] = new();
        run = runs[addr];
        if (item.writes) begin
          foreach (run.ids[r]) graph.add(run.ids[r], item.id, EDGE_PPO);
          run.ids.delete();
        end else if (item.reads) begin
          foreach (run.ids[r]) begin
            sfl_tb_ax_event prior = events[run.ids[r]];
            int offset = int'(addr - prior.addr);
            if (prior.writes) continue;
            if (prior.source[offset] != item.source[b]) graph.add(prior.id, item.id, EDGE_PPO);
          end
        end
        run.ids.push_back(item.id);
      end

      // A load that reads from the own hart's AMO or SC
      if (item.reads) for (int b = 0; b < item.size; b++) begin
        int source = item.source[b];
        if (source > 0 && events[source].hart == item.hart && events[source].kind inside {AX_AMO, AX_SC})
          graph.add(source, item.id, EDGE_PPO);
      end
    end

    // Fences, acquire, release and LR/SC pairs
    foreach (ids[k]) begin
      sfl_tb_ax_event item = events[ids[k]];
      if (item.kind == AX_FENCE) begin
        for (int j = 0; j < k; j++) if (in_set(events[ids[j]], item.pred)) graph.add(ids[j], item.id, EDGE_PPO);
        for (int j = k + 1; j < ids.size(); j++)
          if (in_set(events[ids[j]], item.succ)) graph.add(item.id, ids[j], EDGE_PPO);
      end
      if (item.aq) for (int j = k + 1; j < ids.size(); j++)
        if (events[ids[j]].kind != AX_FENCE) graph.add(item.id, ids[j], EDGE_PPO);
      if (item.rl) for (int j = 0; j < k; j++)
        if (events[ids[j]].kind != AX_FENCE) graph.add(ids[j], item.id, EDGE_PPO);
      if (item.rl) for (int j = k + 1; j < ids.size(); j++)
        if (events[ids[j]].aq) graph.add(item.id, ids[j], EDGE_PPO);
      if (item.kind == AX_SC && item.pair > 0) graph.add(item.pair, item.id, EDGE_PPO);
    end
  endfunction

  // No write of another hart between the read and the write of an AMO or a successful LR/SC pair,
  // and no two such pairs that read the same write of a byte
  function void check_atomicity();
    int pair_of[logic [79:0]];
    for (int id = 1; id < events.size(); id++) begin
      sfl_tb_ax_event item = events[id];
      sfl_tb_ax_event reader;
      if (item.kind == AX_AMO) reader = item;
      else if (item.kind == AX_SC && item.pair > 0) reader = events[item.pair];
      else continue;
      for (int b = 0; b < item.size; b++) begin
        logic [47:0] addr = item.addr + 48'(b);
        sfl_tb_ax_byte entry = byte_at(addr);
        sfl_tb_ax_graph graph;
        int local_of[int];
        int ids[$];
        int offset = int'(addr - reader.addr);
        int source;
        if (offset < 0 || offset >= int'(reader.size)) continue;
        source = reader.source[offset];
        if (source < 0) continue;
        if (pair_of.exists({addr, 32'(source)}))
          violation("atomicity", $sformatf("%s and %s both read byte %h from the same write",
                                           events[pair_of[{addr, 32'(source)}]].describe(), item.describe(), addr));
        pair_of[{addr, 32'(source)}] = id;
        ids.push_back(0);
        local_of[0] = 0;
        foreach (entry.writes[k]) begin
          local_of[entry.writes[k]] = ids.size();
          ids.push_back(entry.writes[k]);
        end
        graph = new(ids.size());
        foreach (entry.co_from[e])
          if (local_of.exists(entry.co_from[e]) && local_of.exists(entry.co_to[e]))
            graph.add(local_of[entry.co_from[e]], local_of[entry.co_to[e]], EDGE_CO);
        graph.build();
        foreach (entry.writes[k]) begin
          int other = entry.writes[k];
          if (other == id || other == source || events[other].hart == item.hart) continue;
          if (graph.reaches(local_of[source], local_of[other]) && graph.reaches(local_of[other], local_of[id]))
            violation("atomicity", $sformatf("%s falls between the read and the write of %s at byte %h",
                                             events[other].describe(), item.describe(), addr));
        end
      end
    end
  endfunction

  // Report every violation as a test error
  function int check_and_report(mem_model_e model, string label);
    int found = check(model);
    int unsigned events_count = events.size() - 1;
    foreach (violations[v]) begin
      if (v == int'(report_limit)) break;
      sfl_tb_log::error($sformatf("axioms: %s: %s violation: %s", label, violation_kinds[v], violations[v]));
    end
    sfl_tb_log::info($sformatf("axioms: %s checked under %s: %0d events, %0d bytes, %0d edges, %0d violations", label,
                               model.name(), events_count, bytes.size(), edges_checked, found));
    return found;
  endfunction
endclass
