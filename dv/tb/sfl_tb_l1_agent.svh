// Behavioral L1 that checks the L2 model through a loopback port

class sfl_tb_l1_agent;
  int hart;
  virtual sfl_lsu_if vif;
  static logic [511:0] golden[logic [41:0]];
  static int unsigned write_count;
  logic [41:0] lines[$];
  mesi_e state[logic [41:0]];
  logic [511:0] data[logic [41:0]];
  bit releasing[logic [41:0]];
  l2_txn_t release_id[logic [41:0]];
  bit request_open;
  logic [41:0] request_line;
  l2_req_op_e request_op;
  l2_req_t req_beats[$];
  l2_snp_rsp_t snp_beats[$];
  logic [41:0] snp_lines[$];
  logic [255:0] first_beat;
  bit rsp_ready;
  bit rsp_waiting;
  l2_rsp_t rsp_held;
  bit second_beat_due;
  int unsigned rsp_held_cycles;
  int unsigned next_release;
  int unsigned issued[l2_req_op_e];
  int unsigned snoops_answered;

  function new(int index, virtual sfl_lsu_if port, logic [41:0] line_list[$]);
    hart = index;
    vif = port;
    lines = line_list;
    foreach (lines[i]) state[lines[i]] = MESI_I;
  endfunction

  function void send(l2_req_op_e op, logic [41:0] line, l2_txn_t id, logic [511:0] payload);
    l2_req_t beat = '0;
    beat.op = op;
    beat.addr = line;
    beat.txn = id;
    if (op == L2_WRITEBACK) begin
      beat.data = payload[255:0];
      req_beats.push_back(beat);
      beat.beat = 1'b1;
      beat.data = payload[511:256];
    end
    beat.last = 1'b1;
    req_beats.push_back(beat);
    issued[op]++;
  endfunction

  // Start one random action when the agent is free
  function void act();
    logic [41:0] line;
    int free_id = -1;
    if (request_open || req_beats.size() != 0 || !sfl_tb_random::chance(30)) return;
    line = lines[$urandom_range(lines.size() - 1)];
    if (releasing.exists(line)) return;
    // A release waits until the line's snoop answer has gone out
    foreach (snp_beats[i]) if (snp_lines[i] == line) return;
    for (int id = 0; id < 16; id++) begin
      bit used = 0;
      foreach (release_id[l]) if (release_id[l] == l2_txn_t'(WB_TRACK_BASE + id)) used = 1;
      if (!used) begin
        free_id = WB_TRACK_BASE + id;
        break;
      end
    end
    case (state[line])
      MESI_I: begin
        request_open = 1;
        request_line = line;
        request_op = sfl_tb_random::chance(50) ? L2_READ_SHARED : L2_READ_UNIQUE;
        send(request_op, line, l2_txn_t'(0), '0);
      end
      MESI_S: begin
        if (sfl_tb_random::chance(60)) begin
          request_open = 1;
          request_line = line;
          request_op = L2_UPGRADE;
          send(L2_UPGRADE, line, l2_txn_t'(0), '0);
        end else if (free_id >= 0) begin
          send_release(line, L2_EVICT, l2_txn_t'(free_id));
        end
      end
      default: begin
        if (sfl_tb_random::chance(70)) begin
          write_count++;
          data[line][63:0] = {32'(hart), 32'(write_count)};
          golden[line] = data[line];
          state[line] = MESI_M;
        end else if (free_id >= 0) begin
          send_release(line, state[line] == MESI_M ? L2_WRITEBACK : L2_EVICT, l2_txn_t'(free_id));
        end
      end
    endcase
  endfunction

  function void send_release(logic [41:0] line, l2_req_op_e op, l2_txn_t id);
    releasing[line] = 1;
    release_id[line] = id;
    send(op, line, id, data[line]);
    state[line] = MESI_I;
  endfunction

  function void drive();
    act();
    vif.l2_req_valid = req_beats.size() != 0;
    vif.l2_req = req_beats.size() != 0 ? req_beats[0] : l2_req_t'('0);
    // Hold off responses at random, never right after a first beat
    rsp_ready = second_beat_due || sfl_tb_random::chance(75);
    vif.l2_rsp_ready = rsp_ready;
    vif.l2_snp_ready = sfl_tb_random::chance(80);
    vif.l2_snp_rsp_valid = snp_beats.size() != 0;
    vif.l2_snp_rsp = snp_beats.size() != 0 ? snp_beats[0] : l2_snp_rsp_t'('0);
    vif.bus_err_valid = 1'b0;
  endfunction

  function void sample(sfl_tb_memory memory);
    if (vif.l2_req_valid && vif.l2_req_ready) void'(req_beats.pop_front());
    if (vif.l2_snp_rsp_valid && vif.l2_snp_rsp_ready) begin
      void'(snp_beats.pop_front());
      void'(snp_lines.pop_front());
    end

    // Check that a held beat stays, and that a second beat follows its first at once
    if (rsp_waiting && (vif.l2_rsp_valid !== 1'b1 || vif.l2_rsp !== rsp_held))
      sfl_tb_log::error($sformatf("agent %0d: held response beat dropped or changed", hart));
    if (second_beat_due && (vif.l2_rsp_valid !== 1'b1 || !vif.l2_rsp.beat))
      sfl_tb_log::error($sformatf("agent %0d: second response beat not presented after the first", hart));
    rsp_waiting = vif.l2_rsp_valid && !rsp_ready;
    rsp_held = vif.l2_rsp;
    if (rsp_waiting) rsp_held_cycles++;
    second_beat_due = vif.l2_rsp_valid && rsp_ready && !vif.l2_rsp.last;

    // Response beats
    if (vif.l2_rsp_valid && rsp_ready) begin
      l2_rsp_t rsp = vif.l2_rsp;
      if (rsp.op == L2_RSP_WB_ACK) begin
        foreach (release_id[l]) begin
          if (release_id[l] == rsp.txn) begin
            release_id.delete(l);
            releasing.delete(l);
            break;
          end
        end
      end else if (rsp.op == L2_RSP_DATA && !rsp.last) begin
        first_beat = rsp.data;
      end else begin
        if (!request_open) sfl_tb_log::error($sformatf("agent %0d: response with no request open", hart));
        request_open = 0;
        if (!rsp.error) begin
          if (rsp.op == L2_RSP_DATA) begin
            data[request_line] = {rsp.data, first_beat};
            if (!golden.exists(request_line)) golden[request_line] = memory.read_line(request_line);
            if (data[request_line] != golden[request_line])
              sfl_tb_log::error($sformatf("agent %0d: fill of line %h returns stale data", hart, request_line));
          end else if (state[request_line] != MESI_S) begin
            sfl_tb_log::error($sformatf("agent %0d: grant without data for line %h held in %s", hart, request_line,
                                        state[request_line].name()));
          end
          state[request_line] = rsp.grant;
        end
      end
    end

    // Snoops are answered from the current state
    if (vif.l2_snp_valid && vif.l2_snp_ready) begin
      l2_snp_t snoop = vif.l2_snp;
      l2_snp_rsp_t beat = '0;
      mesi_e current = state.exists(snoop.addr) ? state[snoop.addr] : MESI_I;
      bit with_data = 0;
      beat.id = snoop.id;
      snoops_answered++;
      if (releasing.exists(snoop.addr)) begin
        beat.state = MESI_I;
      end else if (snoop.op == SNP_TO_SHARED) begin
        with_data = current == MESI_M;
        beat.state = current == MESI_I ? MESI_I : MESI_S;
        if (current != MESI_I) state[snoop.addr] = MESI_S;
      end else begin
        with_data = current == MESI_M;
        beat.state = MESI_I;
        if (state.exists(snoop.addr)) state[snoop.addr] = MESI_I;
      end
      beat.has_data = with_data;
      if (with_data) begin
        beat.data = data[snoop.addr][255:0];
        snp_beats.push_back(beat);
        snp_lines.push_back(snoop.addr);
        beat.beat = 1'b1;
        beat.data = data[snoop.addr][511:256];
      end
      beat.last = 1'b1;
      snp_beats.push_back(beat);
      snp_lines.push_back(snoop.addr);
    end
  endfunction
endclass
