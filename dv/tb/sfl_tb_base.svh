// Testbench log, random numbers and sparse memory

// Run-wide state shared by every model
class sfl_tb_log;
  static longint unsigned cycle;
  static int unsigned errors;
  static string first_error;
  static int unsigned error_limit = 20;
  static bit verbose;

  static function void error(string message);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", cycle, message);
    errors++;
    if (errors <= error_limit) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  static function void info(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  static function void debug(string message);
    if (verbose) $display("[%0d] %s", cycle, message);
  endfunction
endclass

// Virtual interfaces of the LSU instances and of the loopback ports
class sfl_tb_ports;
  virtual sfl_lsu_if harts[$];
  virtual sfl_lsu_if loops[$];
endclass

class sfl_tb_random;
  // Return 1 with a probability of percent in 100
  static function bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  static function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + $urandom_range(high - low);
  endfunction

  static function logic [63:0] word();
    return {$urandom(), $urandom()};
  endfunction
endclass

// Sparse byte-addressed memory with a fixed pattern where nothing was written
class sfl_tb_memory;
  logic [511:0] lines[logic [41:0]];
  logic [63:0] pattern_key;

  function new(logic [63:0] key = 64'h5a17_c0de_f00d_0001);
    pattern_key = key;
  endfunction

  // Give every unwritten word a value derived from its address
  function logic [63:0] pattern_word(logic [47:0] word_addr);
    logic [63:0] value;
    value = {16'h0, word_addr} ^ pattern_key;
    value = value * 64'h9e37_79b9_7f4a_7c15;
    value = value ^ (value >> 29);
    return value;
  endfunction

  function logic [511:0] read_line(logic [41:0] line);
    logic [511:0] data;
    if (lines.exists(line)) return lines[line];
    for (int w = 0; w < 8; w++) data[w*64 +: 64] = pattern_word({line, w[2:0], 3'b000});
    return data;
  endfunction

  function void write_line(logic [41:0] line, logic [511:0] data);
    lines[line] = data;
  endfunction

  function logic [7:0] read_byte(logic [47:0] addr);
    logic [511:0] data;
    data = read_line(addr[47:6]);
    return data[addr[5:0]*8 +: 8];
  endfunction

  function void write_byte(logic [47:0] addr, logic [7:0] value);
    logic [511:0] data;
    data = read_line(addr[47:6]);
    data[addr[5:0]*8 +: 8] = value;
    lines[addr[47:6]] = data;
  endfunction

  function logic [63:0] read_bytes(logic [47:0] addr, int unsigned count);
    logic [63:0] value = '0;
    for (int b = 0; b < count; b++) value[b*8 +: 8] = read_byte(addr + 48'(b));
    return value;
  endfunction

  function void write_bytes(logic [47:0] addr, int unsigned count, logic [63:0] value);
    for (int b = 0; b < count; b++) write_byte(addr + 48'(b), value[b*8 +: 8]);
  endfunction
endclass

// Memory of the behavioral LSU, shared with the final compare
class sfl_tb_ideal_image;
  static sfl_tb_memory memory;
endclass
