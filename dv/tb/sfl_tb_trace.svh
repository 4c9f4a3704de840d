// Program trace reader

typedef struct {
  int unsigned seq;
  logic [63:0] pc;
  mop_type_e   mtype;
  int unsigned bytes;
  mem_size_e   size;
  bit          is_unsigned;
  logic [63:0] va;
  logic [63:0] value;
  logic [63:0] data;
  amo_op_e     amo_op;
  bit          aq;
  bit          rl;
  fence_set_t  fence_pred;
  fence_set_t  fence_succ;
} sfl_tb_trace_rec_t;

class sfl_tb_trace;
  string                    path;
  string                    name;
  sfl_tb_trace_rec_t        records       [$];
  logic              [63:0] init_mem[logic     [63:0]];
  int unsigned              atomic_count;
  string                    error;

  local int                 line_number;

  function new();
    clear();
  endfunction

  function void clear();
    path = "";
    name = "";
    records.delete();
    init_mem.delete();
    atomic_count = 0;
    error = "";
    line_number = 0;
  endfunction

  function int unsigned count();
    return records.size();
  endfunction

  function bit has_atomics();
    return atomic_count != 0;
  endfunction

  // Read a whole trace; on failure the first problem is left in error
  function bit load(string file_path);
    int    handle;
    string line;
    string word;
    bit    ended;
    int    end_count;

    clear();
    path   = file_path;
    name   = base_name(file_path);
    handle = $fopen(file_path, "r");
    if (handle == 0) begin
      error = $sformatf("%s: cannot open the trace", file_path);
      return 0;
    end

    ended = 0;
    end_count = 0;
    while ($fgets(
        line, handle
    ) != 0) begin
      line_number++;

      // Skip comments and blank lines
      if ($sscanf(line, "%s", word) != 1 || word.substr(0, 0) == "#") continue;

      if (ended) return fail(handle, "text after the end line");

      if (word == "init") begin
        if (!parse_init(line)) return fail(handle, error);
      end else if (word == "end") begin
        if ($sscanf(line, "end %d", end_count) != 1) return fail(handle, "malformed end line");
        ended = 1;
      end else begin
        if (!parse_op(line)) return fail(handle, error);
      end
    end
    $fclose(handle);

    // Check that the whole file arrived
    if (!ended) begin
      error = $sformatf("%s: no end line, the trace is truncated", file_path);
      return 0;
    end
    if (end_count != records.size()) begin
      error =
          $sformatf("%s: end line says %0d ops, read %0d", file_path, end_count, records.size());
      return 0;
    end
    return 1;
  endfunction

  // Text of one record for messages
  function string describe(sfl_tb_trace_rec_t rec);
    return $sformatf(
        "%s #%0d pc %h %s %0d%s va %h value %h data %h",
        name,
        rec.seq,
        rec.pc,
        rec.mtype.name(),
        rec.bytes,
        rec.is_unsigned ? "u" : "",
        rec.va,
        rec.value,
        rec.data
    );
  endfunction

  local function bit fail(int handle, string message);
    $fclose(handle);
    error = $sformatf("%s:%0d: %s", path, line_number, message);
    return 0;
  endfunction

  local function bit parse_init(string line);
    logic [63:0] address;
    logic [63:0] value;

    if ($sscanf(line, "init %h %h", address, value) != 2) begin
      error = "malformed init line";
      return 0;
    end
    if (address[2:0] != 3'd0 || init_mem.exists(address)) begin
      error = $sformatf("init address %h is misaligned or repeated", address);
      return 0;
    end
    init_mem[address] = value;
    return 1;
  endfunction

  local function bit parse_op(string line);
    sfl_tb_trace_rec_t rec;
    int                seq;
    int                bytes;
    string             kind;
    string             ext;
    string             op;
    string             order;

    if ($sscanf(
            line,
            "%d %h %s %d %s %h %h %h %s %s",
            seq,
            rec.pc,
            kind,
            bytes,
            ext,
            rec.va,
            rec.value,
            rec.data,
            op,
            order
        ) != 10) begin
      error = "malformed op line, ten fields expected";
      return 0;
    end
    if (seq != records.size()) begin
      error = $sformatf("sequence number %0d where %0d was expected", seq, records.size());
      return 0;
    end
    rec.seq = seq;
    rec.bytes = bytes;
    rec.amo_op = AMO_SWAP;
    rec.fence_pred = '0;
    rec.fence_succ = '0;

    // Decode the kind
    case (kind)
      "load": rec.mtype = MOP_LOAD;
      "store": rec.mtype = MOP_STORE;
      "amo": rec.mtype = MOP_AMO;
      "lr": rec.mtype = MOP_LR;
      "sc": rec.mtype = MOP_SC;
      "fence": rec.mtype = (op == "tso") ? MOP_FENCE_TSO : MOP_FENCE;
      default: begin
        error = $sformatf("unknown kind '%s'", kind);
        return 0;
      end
    endcase

    // Decode the size
    case (bytes)
      0: rec.size = SIZE_B;
      1: rec.size = SIZE_B;
      2: rec.size = SIZE_H;
      4: rec.size = SIZE_W;
      8: rec.size = SIZE_D;
      default: begin
        error = $sformatf("size %0d is not 1, 2, 4 or 8", bytes);
        return 0;
      end
    endcase
    if ((bytes == 0) != (kind == "fence")) begin
      error = $sformatf("size %0d does not fit a %s", bytes, kind);
      return 0;
    end
    if (kind inside {"amo", "lr", "sc"} && (!(bytes inside {4, 8}) || (rec.va & 64'(bytes - 1)) != 0)) begin
      error = $sformatf("%s of %0d bytes at %h is not a naturally aligned word or doubleword", kind,
                        bytes, rec.va);
      return 0;
    end

    // Decode the extension: loads name it, a doubleword load is signed
    if (kind inside {"load", "lr", "amo"}) begin
      if (!(ext inside {"s", "u"}) || (ext == "u" && (kind != "load" || bytes == 8))) begin
        error = $sformatf("extension '%s' does not fit a %0d-byte %s", ext, bytes, kind);
        return 0;
      end
      rec.is_unsigned = (ext == "u");
    end else begin
      if (ext != "-") begin
        error = $sformatf("extension '%s' given for a %s", ext, kind);
        return 0;
      end
      rec.is_unsigned = 1'b0;
    end

    // Decode the operation field
    if (kind == "amo") begin
      if (!amo_from_name(op, rec.amo_op)) begin
        error = $sformatf("unknown AMO operation '%s'", op);
        return 0;
      end
    end else if (kind == "fence") begin
      if (!fence_from_name(op, rec.fence_pred, rec.fence_succ)) begin
        error = $sformatf("unknown fence sets '%s'", op);
        return 0;
      end
    end else if (op != "-") begin
      error = $sformatf("operation '%s' given for a %s", op, kind);
      return 0;
    end

    // Decode the ordering bits
    case (order)
      "-": {rec.aq, rec.rl} = 2'b00;
      "rl": {rec.aq, rec.rl} = 2'b01;
      "aq": {rec.aq, rec.rl} = 2'b10;
      "aqrl": {rec.aq, rec.rl} = 2'b11;
      default: begin
        error = $sformatf("unknown ordering '%s'", order);
        return 0;
      end
    endcase
    if ((rec.aq || rec.rl) && !(kind inside {"amo", "lr", "sc"})) begin
      error = $sformatf("ordering bits given for a %s", kind);
      return 0;
    end

    if (kind inside {"amo", "lr", "sc"}) atomic_count++;
    records.push_back(rec);
    return 1;
  endfunction

  local static function bit amo_from_name(string op, output amo_op_e amo_op);
    amo_op = AMO_SWAP;
    case (op)
      "swap": amo_op = AMO_SWAP;
      "add": amo_op = AMO_ADD;
      "xor": amo_op = AMO_XOR;
      "and": amo_op = AMO_AND;
      "or": amo_op = AMO_OR;
      "min": amo_op = AMO_MIN;
      "max": amo_op = AMO_MAX;
      "minu": amo_op = AMO_MINU;
      "maxu": amo_op = AMO_MAXU;
      default: return 0;
    endcase
    return 1;
  endfunction

  // Fence sets are written pred.succ with the letters iorw, or tso
  local static function bit fence_from_name(string op, output fence_set_t pred,
                                            output fence_set_t succ);
    int dot;

    pred = '0;
    succ = '0;
    if (op == "tso") begin
      pred = '{i: 1'b0, o: 1'b0, r: 1'b1, w: 1'b1};
      succ = pred;
      return 1;
    end

    dot = -1;
    for (int i = 0; i < op.len(); i++) begin
      if (op[i] == "." && dot < 0) dot = i;
    end
    if (dot <= 0 || dot == op.len() - 1) return 0;
    return set_from_letters(
        op.substr(0, dot - 1), pred
    ) && set_from_letters(
        op.substr(dot + 1, op.len() - 1), succ
    );
  endfunction

  local static function bit set_from_letters(string letters, output fence_set_t set);
    set = '0;
    if (letters == "0") return 1;
    for (int i = 0; i < letters.len(); i++) begin
      case (letters[i])
        "i": set.i = 1'b1;
        "o": set.o = 1'b1;
        "r": set.r = 1'b1;
        "w": set.w = 1'b1;
        default: return 0;
      endcase
    end
    return 1;
  endfunction

  local static function string base_name(string file_path);
    int start;
    int stop;

    start = 0;
    stop  = file_path.len();
    for (int i = 0; i < file_path.len(); i++) begin
      if (file_path[i] == "/") start = i + 1;
    end
    for (int i = file_path.len() - 1; i >= start; i--) begin
      if (file_path[i] == ".") begin
        stop = i;
        break;
      end
    end
    return file_path.substr(start, stop - 1);
  endfunction
endclass
