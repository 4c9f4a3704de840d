// Store buffer reference model
package tb_sb_pkg;
  import sfl_pkg::*;

  localparam int unsigned WordIdxW = $clog2(LINE_WORDS);

  typedef struct {
    int unsigned serial;
    line_addr_t  line;
    byte_mask_t  mask[LINE_WORDS];
    xdata_t      data[LINE_WORDS];
    byte_mask_t  prev_mask[LINE_WORDS];
    xdata_t      prev_data[LINE_WORDS];
    longint      alloc_cycle;
    longint      last_write_cycle;
    longint      first_drain_cycle;
    longint      first_accept_cycle;
    bit          drained[LINE_WORDS];
    longint      last_accept_cycle;
    bit          complete;
    bit          dropped;
    longint      drop_cycle;
    int          idx;
    int          mshr;
    int unsigned writes[$];
  } sb_entry_t;

  typedef struct {
    int unsigned serial;
    line_addr_t  line;
    int unsigned word;
    byte_mask_t  mask;
    xdata_t      data;
  } write_record_t;

  // One forwarding search and the results any allowed view gives
  typedef struct {
    longint      cycle;
    int unsigned pipe;
    paddr_t      pa;
    byte_mask_t  mask;
  } search_t;

  typedef struct {
    fwd_status_e status;
    int          entry_pos;
    int unsigned overlapping[$];
  } view_result_t;

  function automatic byte_mask_t merge_mask(byte_mask_t a, byte_mask_t b);
    return a | b;
  endfunction

  function automatic xdata_t merge_data(xdata_t old_data, xdata_t new_data, byte_mask_t mask);
    xdata_t result = old_data;
    for (int b = 0; b < WORD_BYTES; b++) if (mask[b]) result[8*b+:8] = new_data[8*b+:8];
    return result;
  endfunction

  class StoreBufferModel;
    int unsigned seed;
    longint      cycle;
    int unsigned errors;
    int unsigned checks;
    int unsigned error_limit = 400;
    bit          verbose;
    string       first_error;

    sb_entry_t   entries[$];
    write_record_t writes[$];
    int unsigned next_serial;
    longint      last_alloc_cycle = -10;
    byte unsigned partial_words[int unsigned];

    // Line ownership as the SB has learned it from its own coherence responses
    bit          line_owned[line_addr_t];
    mesi_e       last_state[line_addr_t];
    way_t        last_way[line_addr_t];

    // Memory built from accepted drain words, and the completed writes in program order
    xdata_t      drained_memory[paddr_t];
    int unsigned completed_serials[$];

    // Statistics
    int unsigned stat_writes;
    int unsigned stat_combined;
    int unsigned stat_entries;
    int unsigned stat_drain_words;
    int unsigned stat_releases;
    int unsigned stat_drops;
    int unsigned stat_fwd_hit;
    int unsigned stat_fwd_wait;
    int unsigned stat_fwd_none;
    int unsigned stat_full_cycles;

    function new();
      next_serial = 1;
    endfunction

    function void error(string operation, string expected, string seen);
      errors++;
      if (errors == 1) first_error = $sformatf("seed %0d cycle %0d %s", seed, cycle, operation);
      if (errors <= error_limit)
        $display("ERROR seed=%0d cycle=%0d op=%s expected=%s seen=%s", seed, cycle, operation,
                 expected, seen);
    endfunction

    function void expect_true(bit condition, string operation, string expected, string seen);
      checks++;
      if (!condition) error(operation, expected, seen);
    endfunction

    // A reset drops every entry; the drained memory stays, as the cache keeps it
    function void reset();
      foreach (entries[i]) begin
        byte unsigned words = 0;
        for (int w = 0; w < LINE_WORDS; w++) if (entries[i].drained[w]) words[w] = 1'b1;
        if (entries[i].dropped) continue;
        if (entries[i].complete) completed_serials.push_back(entries[i].serial);
        else if (words != 0) partial_words[entries[i].serial] = words;
      end
      entries.delete();
      line_owned.delete();
      last_state.delete();
      last_way.delete();
    endfunction

    function int unsigned live_count();
      return entries.size();
    endfunction

    // Entries that still hold a slot: a fully drained entry frees it after its last word
    function int unsigned occupied_count();
      int unsigned n = 0;
      foreach (entries[i]) if (!(entries[i].complete && entries[i].last_accept_cycle < cycle) && !entries[i].dropped) n++;
      return n;
    endfunction

    function int head_pos();
      foreach (entries[i]) if (!entries[i].dropped && !entries[i].complete) return i;
      return -1;
    endfunction

    function int youngest_pos();
      for (int i = entries.size() - 1; i >= 0; i--) if (!entries[i].dropped) return i;
      return -1;
    endfunction

    function bit owned(line_addr_t line);
      return line_owned.exists(line) && line_owned[line];
    endfunction

    function bit idx_taken(int idx, int except_pos);
      foreach (entries[i]) if (i != except_pos && entries[i].idx == idx) return 1;
      return 0;
    endfunction

    // Would a write to this line open a new entry
    // A dropped youngest entry still counts as the youngest, so nothing combines past it
    function bit needs_new_entry(line_addr_t line);
      int y = entries.size() - 1;
      if (y < 0 || entries[y].dropped) return 1;
      return !(entries[y].line == line && entries[y].first_drain_cycle < 0 && !entries[y].complete);
    endfunction

    // ---------------------------------------------------------------------------
    // A write accepted from the SQ
    // ---------------------------------------------------------------------------
    function void write(sb_write_t w);
      line_addr_t line = w.pa[PA_W-1:LINE_OFF_W];
      int unsigned word = w.pa[LINE_OFF_W-1:WORD_OFF_W];
      int y = youngest_pos();
      write_record_t r;
      y = entries.size() - 1;
      stat_writes++;
      r.serial = 0;
      r.line = line;
      r.word = word;
      r.mask = w.mask;
      r.data = w.data;
      if (!needs_new_entry(line)) begin
        for (int i = 0; i < LINE_WORDS; i++) begin
          entries[y].prev_mask[i] = entries[y].mask[i];
          entries[y].prev_data[i] = entries[y].data[i];
        end
        entries[y].mask[word] = merge_mask(entries[y].mask[word], w.mask);
        entries[y].data[word] = merge_data(entries[y].data[word], w.data, w.mask);
        entries[y].last_write_cycle = cycle;
        entries[y].writes.push_back(writes.size());
        r.serial = entries[y].serial;
        stat_combined++;
      end else begin
        sb_entry_t e;
        e.serial = next_serial++;
        e.line = line;
        for (int i = 0; i < LINE_WORDS; i++) begin
          e.mask[i] = '0;
          e.data[i] = '0;
          e.prev_mask[i] = '0;
          e.prev_data[i] = '0;
          e.drained[i] = 0;
        end
        e.mask[word] = w.mask;
        e.data[word] = merge_data('0, w.data, w.mask);
        e.alloc_cycle = cycle;
        e.last_write_cycle = cycle;
        e.first_drain_cycle = -1;
        e.first_accept_cycle = -1;
        e.last_accept_cycle = -1;
        e.complete = 0;
        e.dropped = 0;
        e.drop_cycle = -1;
        e.idx = -1;
        e.mshr = -1;
        e.writes.push_back(writes.size());
        r.serial = e.serial;
        entries.push_back(e);
        last_alloc_cycle = cycle;
        stat_entries++;
      end
      writes.push_back(r);
    endfunction

    // ---------------------------------------------------------------------------
    // Coherence and miss traffic
    // ---------------------------------------------------------------------------
    function void own_response(line_addr_t line, mesi_e state, way_t way);
      last_state[line] = state;
      last_way[line] = way;
      line_owned[line] = state inside {MESI_M, MESI_E};
    endfunction

    function void lost(line_addr_t line);
      line_owned[line] = 0;
      last_state[line] = MESI_I;
    endfunction

    function void check_own_request(coh_req_t req);
      bit found = 0;
      foreach (entries[i]) if (!entries[i].dropped && entries[i].line == req.line) found = 1;
      expect_true(req.op == COH_OWN_CHECK, "own_req_o.op", "COH_OWN_CHECK", req.op.name());
      expect_true(found, "own_req_o.line", "the line of a live entry", $sformatf("%h", req.line));
    endfunction

    function void check_miss_request(miss_req_t req);
      bit found = 0;
      foreach (entries[i]) if (!entries[i].dropped && entries[i].line == req.line) found = 1;
      expect_true(req.kind == MISS_OWN, "own_miss_req_o.kind", "MISS_OWN", req.kind.name());
      expect_true(found, "own_miss_req_o.line", "the line of a live entry", $sformatf("%h", req.line));
      expect_true(last_state.exists(req.line) && last_state[req.line] inside {MESI_I, MESI_S},
                  "own_miss_req_o", "a line whose last ownership check gave S or I",
                  $sformatf("line %h last state %s", req.line,
                            last_state.exists(req.line) ? last_state[req.line].name() : "none"));
      if (last_state.exists(req.line)) begin
        expect_true(req.have_shared == (last_state[req.line] == MESI_S), "own_miss_req_o.have_shared",
                    $sformatf("%0d", last_state[req.line] == MESI_S), $sformatf("%0d", req.have_shared));
        if (req.have_shared)
          expect_true(req.way == last_way[req.line], "own_miss_req_o.way",
                      $sformatf("%0d", last_way[req.line]), $sformatf("%0d", req.way));
      end
    endfunction

    function void miss_accepted(line_addr_t line, int mshr);
      foreach (entries[i])
        if (!entries[i].dropped && entries[i].line == line && entries[i].mshr < 0) begin
          entries[i].mshr = mshr;
          if (verbose) $display("[%0d] model: entry %0d line %h waits on mshr %0d", cycle, entries[i].serial, line, mshr);
        end
    endfunction

    function void fill_done(int mshr, bit fill_error);
      foreach (entries[i]) begin
        if (entries[i].dropped || entries[i].mshr != mshr) continue;
        entries[i].mshr = -1;
        if (fill_error && !entries[i].complete && entries[i].first_drain_cycle < 0) begin
          entries[i].dropped = 1;
          entries[i].drop_cycle = cycle;
          if (verbose) $display("[%0d] model: drop entry %0d line %h idx %0d", cycle, entries[i].serial, entries[i].line, entries[i].idx);
          stat_drops++;
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Drain words
    // ---------------------------------------------------------------------------
    function void check_drain(drain_write_t d, line_event_t busy, bit accepted);
      int h = head_pos();
      int unsigned word = d.word;
      if (h < 0) begin
        error("drain_valid_o", "no drain while no entry holds data",
              $sformatf("line %h word %0d", d.line, d.word));
        return;
      end
      expect_true(d.line == entries[h].line, "drain_o.line", $sformatf("%h (oldest entry %0d)",
                                                                       entries[h].line,
                                                                       entries[h].serial),
                  $sformatf("%h", d.line));
      if (d.line != entries[h].line) return;
      expect_true(owned(d.line), "drain while not owned", $sformatf("line %h owned", d.line),
                  "ownership not held");
      if (last_way.exists(d.line))
        expect_true(d.way == last_way[d.line], "drain_o.way", $sformatf("%0d", last_way[d.line]),
                    $sformatf("%0d", d.way));
      expect_true(busy.valid && busy.line == d.line, "busy_line_o while draining",
                  $sformatf("line %h", d.line), busy.valid ? $sformatf("line %h", busy.line) : "none");
      expect_true(entries[h].mask[word] != '0, "drain_o.word", "a word with written bytes",
                  $sformatf("word %0d with no bytes", word));
      expect_true(!entries[h].drained[word], "drain_o.word", "each word once",
                  $sformatf("word %0d again", word));
      expect_true(d.mask == entries[h].mask[word], "drain_o.mask",
                  $sformatf("%b", entries[h].mask[word]), $sformatf("%b", d.mask));
      for (int b = 0; b < WORD_BYTES; b++)
        if (entries[h].mask[word][b] && d.data[8*b+:8] != entries[h].data[word][8*b+:8]) begin
          error("drain_o.data", $sformatf("%h", entries[h].data[word]), $sformatf("%h (mask %b)",
                                                                                  d.data, d.mask));
          break;
        end
      if (entries[h].first_drain_cycle < 0) entries[h].first_drain_cycle = cycle;
      if (!accepted) return;

      // Accepted: build memory from the word
      begin
        paddr_t addr = {d.line, WordIdxW'(word), 3'b000};
        xdata_t old_value = drained_memory.exists(addr) ? drained_memory[addr] : '0;
        drained_memory[addr] = merge_data(old_value, d.data, d.mask);
      end
      stat_drain_words++;
      entries[h].drained[word] = 1;
      if (entries[h].first_accept_cycle < 0) entries[h].first_accept_cycle = cycle;
      begin
        bit all = 1;
        for (int i = 0; i < LINE_WORDS; i++) if (entries[h].mask[i] != '0 && !entries[h].drained[i]) all = 0;
        if (all) begin
          entries[h].complete = 1;
          entries[h].last_accept_cycle = cycle;
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Release events
    // ---------------------------------------------------------------------------
    function void check_release(sb_event_t evt);
      int due = -1;
      int drop_pos = -1;
      foreach (entries[i]) begin
        if (entries[i].complete && entries[i].last_accept_cycle == cycle - 1) due = i;
        if (entries[i].dropped && drop_pos < 0) drop_pos = i;
      end
      if (due >= 0) begin
        expect_true(evt.valid, "release_evt_o", $sformatf("release of entry %0d (last word accepted in %0d)",
                                                          entries[due].serial,
                                                          entries[due].last_accept_cycle),
                    "no event");
        if (evt.valid) release_entry(due, evt.sb_idx);
        return;
      end
      if (evt.valid) begin
        if (drop_pos >= 0) begin
          release_entry(drop_pos, evt.sb_idx);
          return;
        end
        error("release_evt_o", "no release", $sformatf("sb_idx %0d", evt.sb_idx));
      end
      foreach (entries[i])
        if (entries[i].dropped && entries[i].drop_cycle == cycle - 2000) begin
          error("release_evt_o for a dropped entry", $sformatf("within 2000 cycles of fill_error in %0d",
                                                               entries[i].drop_cycle), "none");
          break;
        end
    endfunction

    function void release_entry(int pos, sb_idx_t idx);
      if (entries[pos].idx >= 0)
        expect_true(entries[pos].idx == idx, "release_evt_o.sb_idx",
                    $sformatf("%0d (named by forwarding)", entries[pos].idx), $sformatf("%0d", idx));
      else
        expect_true(!idx_taken(idx, pos), "release_evt_o.sb_idx", "an index no other live entry uses",
                    $sformatf("%0d", idx));
      stat_releases++;
      if (verbose) $display("[%0d] model: release entry %0d line %h idx %0d (event %0d) dropped %0d", cycle, entries[pos].serial, entries[pos].line, entries[pos].idx, idx, entries[pos].dropped);
      if (!entries[pos].dropped) completed_serials.push_back(entries[pos].serial);
      entries.delete(pos);
    endfunction

    // ---------------------------------------------------------------------------
    // Forwarding: result of one view of the buffer
    // ---------------------------------------------------------------------------
    function view_result_t search_view(search_t s, bit with_last_write, bit with_dropped);
      view_result_t v;
      line_addr_t line = s.pa[PA_W-1:LINE_OFF_W];
      int unsigned word = s.pa[LINE_OFF_W-1:WORD_OFF_W];
      v.status = FWD_NONE;
      v.entry_pos = -1;
      for (int i = entries.size() - 1; i >= 0; i--) begin
        byte_mask_t m;
        if (entries[i].line != line) continue;
        if (entries[i].complete && entries[i].last_accept_cycle < s.cycle) continue;
        if (entries[i].dropped && !with_dropped && entries[i].drop_cycle < s.cycle) continue;
        if (entries[i].last_write_cycle == s.cycle && !with_last_write) begin
          if (entries[i].alloc_cycle == s.cycle) continue;
          m = entries[i].prev_mask[word];
        end else m = entries[i].mask[word];
        if ((m & s.mask) == '0) continue;
        v.overlapping.push_back(i);
        if (v.entry_pos < 0) begin
          v.entry_pos = i;
          v.status = ((m & s.mask) == s.mask) ? FWD_HIT : FWD_WAIT_DRAIN;
        end
      end
      return v;
    endfunction

    function xdata_t view_data(search_t s, int pos, bit with_last_write);
      int unsigned word = s.pa[LINE_OFF_W-1:WORD_OFF_W];
      if (entries[pos].last_write_cycle == s.cycle && !with_last_write) return entries[pos].prev_data[word];
      return entries[pos].data[word];
    endfunction

    // Compare a registered result with every allowed view of the search cycle
    function void check_forward(search_t s, fwd_result_t got);
      bit matched = 0;
      string expected = "";
      for (int view = 0; view < 4 && !matched; view++) begin
        view_result_t v = search_view(s, view[0], view[1]);
        bit ok = got.status == v.status;
        if (!ok && v.status == FWD_HIT && got.status == FWD_WAIT_DRAIN && entries[v.entry_pos].dropped) begin
          v.status = FWD_WAIT_DRAIN;
          ok = 1;
        end
        expected = {expected, (view == 0) ? "" : " or ", v.status.name()};
        if (ok && v.status == FWD_HIT) begin
          xdata_t want = view_data(s, v.entry_pos, view[0]);
          for (int b = 0; b < WORD_BYTES; b++)
            if (s.mask[b] && got.data[8*b+:8] != want[8*b+:8]) ok = 0;
          if (!ok) expected = {expected, $sformatf(" data %h", want)};
          if (ok && entries[v.entry_pos].idx >= 0 && entries[v.entry_pos].idx != got.sb_idx) begin
            ok = 0;
            expected = {expected, $sformatf(" sb_idx %0d", entries[v.entry_pos].idx)};
          end
          if (ok && entries[v.entry_pos].idx < 0) begin
            if (idx_taken(got.sb_idx, v.entry_pos)) begin
              ok = 0;
              expected = {expected, " an sb_idx no other entry uses"};
            end else entries[v.entry_pos].idx = got.sb_idx;
          end
        end
        if (ok && v.status == FWD_WAIT_DRAIN) begin
          bit idx_ok = 0;
          foreach (v.overlapping[j]) begin
            int pos = v.overlapping[j];
            if (entries[pos].idx == got.sb_idx || (entries[pos].idx < 0 && !idx_taken(got.sb_idx, pos)))
              idx_ok = 1;
          end
          if (!idx_ok) begin
            ok = 0;
            expected = {expected, " sb_idx of an overlapping entry"};
          end
        end
        matched = ok;
      end
      checks++;
      case (got.status)
        FWD_HIT: stat_fwd_hit++;
        FWD_WAIT_DRAIN: stat_fwd_wait++;
        default: stat_fwd_none++;
      endcase
      if (!matched)
        error($sformatf("fwd_o pipe %0d for load at %h mask %b searched in %0d", s.pipe, s.pa, s.mask,
                        s.cycle), expected,
              $sformatf("%s sb_idx %0d data %h", got.status.name(), got.sb_idx, got.data));
    endfunction

    // ---------------------------------------------------------------------------
    // Memory built from drain words against program order
    // ---------------------------------------------------------------------------
    function void check_memory();
      xdata_t expected_memory[paddr_t];
      int unsigned done_set[int unsigned];
      int unsigned mismatches = 0;
      foreach (completed_serials[i]) done_set[completed_serials[i]] = 1;
      foreach (writes[i]) begin
        paddr_t addr;
        if (partial_words.exists(writes[i].serial)) begin
          if (!partial_words[writes[i].serial][writes[i].word]) continue;
        end else if (!done_set.exists(writes[i].serial)) continue;
        addr = {writes[i].line, WordIdxW'(writes[i].word), 3'b000};
        expected_memory[addr] = merge_data(expected_memory.exists(addr) ? expected_memory[addr] : '0,
                                           writes[i].data, writes[i].mask);
      end
      foreach (expected_memory[addr]) begin
        checks++;
        if (!drained_memory.exists(addr) || drained_memory[addr] != expected_memory[addr]) begin
          mismatches++;
          if (mismatches <= 5)
            error($sformatf("memory word %h", addr), $sformatf("%h", expected_memory[addr]),
                  drained_memory.exists(addr) ? $sformatf("%h", drained_memory[addr]) : "never drained");
        end
      end
      foreach (drained_memory[addr]) begin
        checks++;
        if (!expected_memory.exists(addr)) begin
          mismatches++;
          if (mismatches <= 5)
            error($sformatf("memory word %h", addr), "no drained bytes",
                  $sformatf("%h", drained_memory[addr]));
        end
      end
    endfunction
  endclass

endpackage
