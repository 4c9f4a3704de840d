// Trace reader test
module tb_trace;
  import sfl_pkg::*;
  import tb_trace_pkg::*;

  localparam string CaseDir = "dv/tests/cases";
  localparam string ReaderDir = "dv/tests/cases/trace_reader";
  localparam int unsigned GoodCount = 17;
  localparam int unsigned GoodInitWords = 2;
  localparam int unsigned GoodAtomics = 6;

  int errors = 0;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $display("ERROR: %s", message);
    end
  endfunction

  // Value of a load as the register receives it
  function automatic logic [63:0] extend(logic [63:0] raw, int unsigned bytes, bit is_unsigned);
    logic [63:0] value;
    int unsigned bits;

    bits  = 8 * bytes;
    value = (bits == 64) ? raw : raw & ((64'd1 << bits) - 1);
    if (!is_unsigned && bits < 64 && value[bits-1]) value |= ~((64'd1 << bits) - 1);
    return value;
  endfunction

  function automatic logic [63:0] amo_apply(amo_op_e op, logic [63:0] old_raw, logic [63:0] operand,
                                            int unsigned bytes);
    logic   [63:0] old_value;
    logic   [63:0] new_value;
    longint        signed_old;
    longint        signed_operand;

    old_value = extend(old_raw, bytes, 1'b0);
    new_value = extend(operand, bytes, 1'b0);
    signed_old = old_value;
    signed_operand = new_value;
    if (bytes == 4) begin
      old_value = {32'd0, old_value[31:0]};
      new_value = {32'd0, new_value[31:0]};
    end
    case (op)
      AMO_SWAP: return new_value;
      AMO_ADD:  return old_value + new_value;
      AMO_XOR:  return old_value ^ new_value;
      AMO_AND:  return old_value & new_value;
      AMO_OR:   return old_value | new_value;
      AMO_MIN:  return (signed_old <= signed_operand) ? old_value : new_value;
      AMO_MAX:  return (signed_old >= signed_operand) ? old_value : new_value;
      AMO_MINU: return (old_value <= new_value) ? old_value : new_value;
      AMO_MAXU: return (old_value >= new_value) ? old_value : new_value;
      default:  return 'x;
    endcase
  endfunction

  // Replay a trace in program order over its initial image and check every returned value
  function automatic int replay(sfl_tb_trace trace);
    logic [7:0] memory[logic [63:0]];
    int failures = 0;

    foreach (trace.init_mem[address]) begin
      for (int b = 0; b < 8; b++) memory[address+64'(b)] = trace.init_mem[address][8*b+:8];
    end

    foreach (trace.records[i]) begin
      sfl_tb_trace_rec_t rec = trace.records[i];
      logic [63:0] raw = '0;
      bit known = 1'b1;

      // Read the old bytes of every op that returns memory
      if (rec.mtype inside {MOP_LOAD, MOP_LR, MOP_AMO}) begin
        for (int b = 0; b < int'(rec.bytes); b++) begin
          if (memory.exists(rec.va + 64'(b))) raw[8*b+:8] = memory[rec.va+64'(b)];
          else known = 1'b0;
        end
        if (!known) begin
          failures++;
          $display("ERROR: reads a byte that no init line or older store gave: %s", trace.describe(
                   rec));
        end else if (extend(raw, rec.bytes, rec.is_unsigned) !== rec.value) begin
          failures++;
          $display("ERROR: memory gives %h: %s", extend(raw, rec.bytes, rec.is_unsigned),
                   trace.describe(rec));
        end
      end

      // Write the new bytes
      case (rec.mtype)
        MOP_STORE: begin
          if (extend(rec.data, rec.bytes, 1'b1) !== extend(rec.value, rec.bytes, 1'b1)) begin
            failures++;
            $display("ERROR: stored bytes differ from the data: %s", trace.describe(rec));
          end
          for (int b = 0; b < int'(rec.bytes); b++) memory[rec.va+64'(b)] = rec.data[8*b+:8];
        end
        MOP_AMO: begin
          logic [63:0] result = amo_apply(rec.amo_op, raw, rec.data, rec.bytes);
          for (int b = 0; b < int'(rec.bytes); b++) memory[rec.va+64'(b)] = result[8*b+:8];
        end
        MOP_SC: begin
          if (rec.value == 64'd0) begin
            for (int b = 0; b < int'(rec.bytes); b++) memory[rec.va+64'(b)] = rec.data[8*b+:8];
          end else if (rec.value != 64'd1) begin
            failures++;
            $display("ERROR: SC result is neither 0 nor 1: %s", trace.describe(rec));
          end
        end
        default: ;
      endcase
    end
    return failures;
  endfunction

  // Check the decoded fields of the hand-written trace
  task automatic check_good();
    sfl_tb_trace trace = new();
    bit loaded;

    $display("trace: reading %s/good.trace", ReaderDir);
    loaded = trace.load({ReaderDir, "/good.trace"});
    check(loaded, $sformatf("good.trace rejected: %s", trace.error));
    if (!loaded) return;

    check(trace.name == "good", $sformatf("name '%s'", trace.name));
    check(trace.count() == GoodCount, $sformatf(
          "%0d records, %0d expected", trace.count(), GoodCount));
    check(trace.init_mem.size() == GoodInitWords, $sformatf("%0d init words", trace.init_mem.size()
          ));
    check(trace.atomic_count == GoodAtomics, $sformatf("%0d atomics", trace.atomic_count));
    if (trace.count() != GoodCount) return;

    check(trace.init_mem[64'h1000] == 64'h8877_6655_4433_2211, "init word at 1000");
    check(
        trace.records[1].mtype == MOP_LOAD && trace.records[1].size == SIZE_B && trace.records[1].is_unsigned &&
          trace.records[1].va == 64'h1007 && trace.records[1].value == 64'h88,
        "record 1, lbu");
    check(
        trace.records[2].size == SIZE_H && !trace.records[2].is_unsigned &&
          trace.records[2].value == 64'hffff_ffff_ffff_8877,
        "record 2, lh");
    check(
        trace.records[3].mtype == MOP_STORE && trace.records[3].size == SIZE_W && trace.records[3].bytes == 4 &&
          trace.records[3].pc == 64'h1000c && trace.records[3].data == 64'h1234_5678_dead_beef,
        "record 3, sw");
    check(
        trace.records[6].mtype == MOP_FENCE && trace.records[6].fence_pred == 4'b0011 &&
          trace.records[6].fence_succ == 4'b0001 && trace.records[6].bytes == 0,
        "record 6, fence rw,w");
    check(trace.records[7].mtype == MOP_FENCE_TSO, "record 7, fence.tso");
    check(
        trace.records[8].mtype == MOP_AMO && trace.records[8].amo_op == AMO_ADD && trace.records[8].aq &&
          !trace.records[8].rl && trace.records[8].size == SIZE_W,
        "record 8, amoadd.w.aq");
    check(trace.records[9].amo_op == AMO_MIN && !trace.records[9].aq && trace.records[9].rl,
          "record 9, amomin.w.rl");
    check(
        trace.records[10].amo_op == AMO_MAXU && trace.records[10].aq && trace.records[10].rl &&
          trace.records[10].size == SIZE_D,
        "record 10, amomaxu.d.aqrl");
    check(trace.records[11].mtype == MOP_LR && trace.records[11].aq, "record 11, lr.d.aq");
    check(
        trace.records[12].mtype == MOP_SC && trace.records[12].rl && trace.records[12].value == 0 &&
          trace.records[12].data == 64'h8000_0000_0000_0000,
        "record 12, sc.d.rl");
    check(trace.records[15].fence_pred == 4'b1111 && trace.records[15].fence_succ == 4'b1111,
          "record 15, fence iorw,iorw");
    check(trace.records[16].seq == 16 && trace.records[16].value == 64'h8000, "record 16, lhu");
    check(replay(trace) == 0, "good.trace does not replay");
  endtask

  // Every malformed trace must be rejected with a reason
  task automatic check_bad(string file_name);
    sfl_tb_trace trace = new();
    bit loaded;

    loaded = trace.load({ReaderDir, "/", file_name});
    check(!loaded && trace.error != "", $sformatf("%s was accepted", file_name));
    if (!loaded) $display("trace: %s rejected as expected: %s", file_name, trace.error);
  endtask

  // Read and replay every program trace named in the list
  task automatic check_programs();
    string list_path = {CaseDir, "/programs.list"};
    string line;
    string program_name;
    int handle;
    int programs = 0;

    handle = $fopen(list_path, "r");
    check(handle != 0, $sformatf("cannot open %s", list_path));
    if (handle == 0) return;

    while ($fgets(
        line, handle
    ) != 0) begin
      sfl_tb_trace trace = new();
      int failures;

      if ($sscanf(line, "%s", program_name) != 1 || program_name.substr(0, 0) == "#") continue;
      programs++;
      if (!trace.load({CaseDir, "/", program_name, ".trace"})) begin
        check(0, $sformatf("%s rejected: %s", program_name, trace.error));
        continue;
      end
      check(trace.count() > 0, $sformatf("%s has no ops", program_name));
      failures = replay(trace);
      check(failures == 0, $sformatf(
            "%s: %0d values disagree with the in-order replay", program_name, failures));
      $display("trace: %s: %0d ops, %0d atomics, %0d init words, %0d replay errors", program_name,
               trace.count(), trace.atomic_count, trace.init_mem.size(), failures);
    end
    $fclose(handle);
    check(programs > 0, $sformatf("%s names no program", list_path));
  endtask

  initial begin
    check_good();
    check_bad("bad_kind.trace");
    check_bad("no_end.trace");
    check_bad("seq_gap.trace");
    check_bad("end_count.trace");
    check_bad("unsigned_ld.trace");
    check_bad("misaligned_amo.trace");
    check_bad("short_line.trace");
    check_bad("missing.trace");
    check_programs();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
