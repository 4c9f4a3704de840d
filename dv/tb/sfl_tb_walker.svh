// Page-table walker model over sparse memory

class sfl_tb_walker;
  virtual sfl_lsu_if vif;
  sfl_tb_memory memory;
  logic [43:0] root_ppn;
  int unsigned latency = 20;
  int unsigned ready_stall_pct = 10;
  bit fill_driven;
  walk_fill_t fill_queue[$];
  longint unsigned fill_due[$];
  int unsigned walks;
  logic [43:0] next_table_ppn;

  function new(virtual sfl_lsu_if port, sfl_tb_memory image, logic [43:0] root);
    vif = port;
    memory = image;
    root_ppn = root;
    next_table_ppn = root + 1;
    clear_table(root);
  endfunction

  function logic [63:0] read_pte(logic [43:0] table_ppn, logic [8:0] index);
    return memory.read_bytes({table_ppn[35:0], 12'h0} + 48'(index) * 8, 8);
  endfunction

  function void write_pte(logic [43:0] table_ppn, logic [8:0] index, logic [63:0] pte);
    memory.write_bytes({table_ppn[35:0], 12'h0} + 48'(index) * 8, 8, pte);
  endfunction

  static function logic [8:0] vpn_part(logic [63:0] va, int level);
    return va[12 + 9 * level +: 9];
  endfunction

  // Map one page of the given level, building tables from the root down
  function void map(logic [63:0] va, logic [43:0] ppn, int level, pte_flags_t flags, satp_mode_e mode);
    logic [43:0] table_ppn = root_ppn;
    int top = mode == SATP_SV48 ? 3 : 2;
    for (int l = top; l > level; l--) begin
      logic [63:0] pte = read_pte(table_ppn, vpn_part(va, l));
      if (!pte[0] || pte[3:1] != 0) begin
        pte = {10'h0, next_table_ppn, 10'b00_0000_0001};
        write_pte(table_ppn, vpn_part(va, l), pte);
        clear_table(next_table_ppn);
        next_table_ppn++;
      end
      table_ppn = pte[53:10];
    end
    write_pte(table_ppn, vpn_part(va, level), {10'h0, ppn, 2'b00, flags});
  endfunction

  function void clear_table(logic [43:0] table_ppn);
    for (int i = 0; i < 512; i++) write_pte(table_ppn, 9'(i), '0);
  endfunction

  // Walk as the privileged specification describes, with A/D updates in memory
  function walk_fill_t walk(walk_req_t req);
    walk_fill_t fill = '0;
    logic [63:0] va = {req.vpn, 12'h0};
    logic [43:0] table_ppn = root_ppn;
    int top = req.mode == SATP_SV48 ? 3 : 2;
    fill.id = req.id;
    for (int l = top; l >= 0; l--) begin
      logic [63:0] pte = read_pte(table_ppn, vpn_part(va, l));
      pte_flags_t flags = pte[7:0];
      if (!flags.v || (!flags.r && flags.w)) begin
        fill.page_fault = 1;
        return fill;
      end
      if (flags.r || flags.x) begin
        // A superpage must have its low PPN bits clear
        for (int k = 0; k < l; k++) begin
          if (pte[10 + 9 * k +: 9] != 0) begin
            fill.page_fault = 1;
            return fill;
          end
        end
        if (req.set_accessed) flags.a = 1;
        if (req.set_dirty) flags.d = 1;
        if (flags != pte[7:0]) write_pte(table_ppn, vpn_part(va, l), {pte[63:8], flags});
        fill.ppn = pte[53:10];
        fill.flags = flags;
        fill.level = page_level_e'(l);
        return fill;
      end
      table_ppn = pte[53:10];
    end
    fill.page_fault = 1;
    return fill;
  endfunction

  function void drive();
    vif.walk_req_ready = !sfl_tb_random::chance(ready_stall_pct);
    fill_driven = fill_queue.size() != 0 && fill_due[0] <= sfl_tb_log::cycle;
    vif.walk_fill_valid = fill_driven;
    vif.walk_fill = fill_driven ? fill_queue[0] : walk_fill_t'($urandom());
  endfunction

  function void sample();
    if (!vif.rst_n) begin
      fill_queue.delete();
      fill_due.delete();
      return;
    end
    if (fill_driven && vif.walk_fill_ready === 1'b1) begin
      void'(fill_queue.pop_front());
      void'(fill_due.pop_front());
    end
    if (vif.walk_req_valid === 1'b1 && vif.walk_req_ready) begin
      walks++;
      fill_queue.push_back(walk(vif.walk_req));
      fill_due.push_back(sfl_tb_log::cycle + latency);
    end
  endfunction
endclass
