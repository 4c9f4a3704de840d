// Program generators

// Random memory traffic over a pool of lines
class sfl_tb_random_stimulus extends sfl_tb_stimulus;
  int unsigned ops_total = 2000;
  int unsigned load_pct = 55;
  int unsigned fence_pct = 0;
  int unsigned misaligned_pct = 5;
  int unsigned line_cross_pct = 3;
  int unsigned page_cross_pct = 1;
  int unsigned alias_pct = 25;
  bit          shared_words = 0;
  bit          sequential = 0;
  bit          aligned_doublewords = 0;
  logic [41:0] load_lines[$];
  logic [41:0] store_lines[$];
  int unsigned generated;
  logic [63:0] cursor;
  logic [63:0] recent_stores[$];
  int unsigned recent_sizes[$];
  int unsigned counter;

  function void use_lines(logic [41:0] lines[$]);
    load_lines = lines;
    store_lines = lines;
  endfunction

  function logic [63:0] pick_address(bit is_load, int unsigned bytes);
    logic [41:0] line;
    logic [5:0] offset;
    logic [41:0] pool[$];
    pool = is_load ? load_lines : store_lines;
    if (sequential) begin
      logic [63:0] addr = cursor;
      cursor += 8;
      if (cursor >= 64'(pool.size()) * 64) cursor = 0;
      return {pool[cursor[47:6] % pool.size()], 6'h0} + 64'(addr[5:0]);
    end
    line = pool[$urandom_range(pool.size() - 1)];
    if (aligned_doublewords || shared_words) return {16'h0, line, 3'($urandom()), 3'b000};
    if (sfl_tb_random::chance(page_cross_pct))
      return {16'h0, line[41:6], 6'h3f, 6'h0} + 64'(64 - $urandom_range(1, bytes - 1 > 0 ? bytes - 1 : 1));
    if (sfl_tb_random::chance(line_cross_pct))
      return {16'h0, line, 6'h0} + 64'(64 - $urandom_range(1, bytes - 1 > 0 ? bytes - 1 : 1));
    offset = 6'($urandom());
    if (!sfl_tb_random::chance(misaligned_pct)) offset = offset & ~6'(bytes - 1);
    else if (offset > 6'(64 - bytes)) offset = 6'(64 - bytes);
    return {16'h0, line, offset};
  endfunction

  virtual function sfl_tb_op next_op(int hart);
    sfl_tb_op op;
    if (generated >= ops_total) return null;
    generated++;
    op = new();
    if (fence_pct != 0 && sfl_tb_random::chance(fence_pct)) begin
      op.mtype = MOP_FENCE;
      op.size = SIZE_D;
      op.va = '0;
      return op;
    end
    op.mtype = sfl_tb_random::chance(load_pct) ? MOP_LOAD : MOP_STORE;
    op.size = (shared_words || aligned_doublewords) ? SIZE_D : mem_size_e'($urandom_range(3));
    op.is_unsigned = $urandom_range(1);
    if (op.mtype == MOP_LOAD && recent_stores.size() != 0 && sfl_tb_random::chance(alias_pct)) begin
      int pick = $urandom_range(recent_stores.size() - 1);
      logic [63:0] store_addr = recent_stores[pick];
      int unsigned store_bytes = recent_sizes[pick];
      if (shared_words) op.va = store_addr;
      else begin
        case ($urandom_range(2))
          // Same bytes, inside the store, or reaching past it
          0: begin
            op.size = mem_size_e'($clog2(store_bytes));
            op.va = store_addr;
          end
          1: op.va = store_addr + 64'($urandom_range(store_bytes - 1));
          default: op.va = store_addr - 64'($urandom_range(3));
        endcase
      end
    end else begin
      op.va = pick_address(op.mtype == MOP_LOAD, op.bytes());
    end
    if (op.mtype == MOP_STORE) begin
      if (shared_words) op.data = {8'(hart + 1), 24'h0, 32'(++counter)};
      else op.data = sfl_tb_random::word();
      recent_stores.push_back(op.va);
      recent_sizes.push_back(op.bytes());
      if (recent_stores.size() > 8) begin
        void'(recent_stores.pop_front());
        void'(recent_sizes.pop_front());
      end
    end
    return op;
  endfunction
endclass

// Fixed list of ops, built by a directed test
class sfl_tb_list_stimulus extends sfl_tb_stimulus;
  sfl_tb_op ops[$];

  virtual function sfl_tb_op next_op(int hart);
    if (ops.size() == 0) return null;
    return ops.pop_front();
  endfunction

  function sfl_tb_op add(mop_type_e mtype, logic [63:0] va, mem_size_e size, logic [63:0] data = '0,
                         int addr_delay = -1, int data_delay = -1, sfl_tb_tag_e tag = TAG_NONE);
    sfl_tb_op op = new();
    op.mtype = mtype;
    op.va = va;
    op.size = size;
    op.data = data;
    op.is_unsigned = $urandom_range(1);
    op.addr_delay = addr_delay;
    op.data_delay = data_delay;
    op.tag = tag;
    ops.push_back(op);
    return op;
  endfunction

  function sfl_tb_op load(logic [63:0] va, mem_size_e size, int delay = -1, sfl_tb_tag_e tag = TAG_NONE);
    return add(MOP_LOAD, va, size, '0, delay, -1, tag);
  endfunction

  function sfl_tb_op store(logic [63:0] va, mem_size_e size, int addr_delay = -1, int data_delay = -1);
    return add(MOP_STORE, va, size, sfl_tb_random::word(), addr_delay, data_delay);
  endfunction
endclass

// Two loads and one store in every group of three, loads and stores on separate lines
class sfl_tb_throughput_stimulus extends sfl_tb_stimulus;
  logic [41:0] load_lines[$];
  logic [41:0] store_lines[$];
  bit          sequential;
  bit          stop;
  int unsigned generated;
  int unsigned load_cursor;
  int unsigned store_cursor;

  function logic [63:0] next_address(ref logic [41:0] lines[$], ref int unsigned cursor);
    int unsigned words = lines.size() * 8;
    if (sequential) cursor = (cursor + 1) % words;
    else cursor = $urandom_range(words - 1);
    return {16'h0, lines[cursor / 8], 3'(cursor % 8), 3'b000};
  endfunction

  virtual function sfl_tb_op next_op(int hart);
    sfl_tb_op op;
    if (stop) return null;
    op = new();
    op.size = SIZE_D;
    if (generated % 3 == 2) begin
      op.mtype = MOP_STORE;
      op.va = next_address(store_lines, store_cursor);
      op.data = sfl_tb_random::word();
    end else begin
      op.mtype = MOP_LOAD;
      op.va = next_address(load_lines, load_cursor);
    end
    generated++;
    return op;
  endfunction
endclass
