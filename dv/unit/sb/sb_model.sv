// Store buffer reference model
package tb_sb_pkg;
  import sfl_pkg::*;
  import tb_unit_pkg::*;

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
    int unsigned epoch;
    bit          is_cbo;
    longint      offered_at;
    cbo_op_e     cbo_op;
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

  class StoreBufferModel extends UnitChecker;
    bit          verbose;

    sb_entry_t   entries[$];
    write_record_t writes[$];
    int unsigned next_serial;
    longint      last_alloc_cycle = -10;
    longint      last_done_cycle = -10;
    int unsigned current_epoch;
    bit          tso;
    longint      release_due[$];
    int          rank_entry[4];
    byte unsigned partial_words[int unsigned];

    // Line ownership as the SB has learned it from its own coherence responses
    bit          line_owned[line_addr_t];
    mesi_e       last_state[line_addr_t];
    mesi_e       state_before_loss[line_addr_t];
    longint      loss_cycle[line_addr_t];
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
      error_limit = 400;
    endfunction

    // Dump the entries with each mismatch when asked to
    function void error(string operation, string expected, string seen);
      if (verbose) dump();
      super.error(operation, expected, seen);
    endfunction

    function void dump();
      foreach (entries[i]) begin
        string words = "";
        for (int w = 0; w < LINE_WORDS; w++)
          words = {words, $sformatf(" %0d:%b%s", w, entries[i].mask[w], entries[i].drained[w] ? "d" : "")};
        $display("[%0d] model entry %0d serial %0d line %h epoch %0d cbo %0d complete %0d dropped %0d%s",
                 cycle, i, entries[i].serial, entries[i].line, entries[i].epoch, entries[i].is_cbo,
                 entries[i].complete, entries[i].dropped, words);
      end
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
      release_due.delete();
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

    // Entry a write to this line combines into, or -1. An entry may take the
    // write until a word of it has been accepted in an earlier cycle. Under
    // TSO only the youngest entry ever allocated qualifies.
    function bit combinable(int pos, line_addr_t line);
      sb_entry_t e = entries[pos];
      if (e.dropped || e.is_cbo || e.line != line || e.epoch != current_epoch) return 0;
      if (e.complete || e.offered_at == cycle) return 0;
      for (int j = pos + 1; j < entries.size(); j++)
        if (!entries[j].is_cbo && entries[j].line == line &&
            !(entries[j].dropped && entries[j].drop_cycle < cycle - 1)) return 0;
      for (int w = 0; w < LINE_WORDS; w++) if (e.drained[w]) return 0;
      return 1;
    endfunction

    function int combine_target(line_addr_t line);
      int y = entries.size() - 1;
      if (tso) begin
        if (y < 0 || entries[y].serial != next_serial - 1) return -1;
        return combinable(y, line) ? y : -1;
      end
      foreach (entries[i]) if (combinable(i, line)) return i;
      return -1;
    endfunction

    function bit needs_new_entry(line_addr_t line);
      return combine_target(line) < 0;
    endfunction

    // ---------------------------------------------------------------------------
    // A write accepted from the SQ
    // ---------------------------------------------------------------------------
    function void write(sb_write_t w);
      line_addr_t line = w.pa[PA_W-1:LINE_OFF_W];
      int unsigned word = w.pa[LINE_OFF_W-1:WORD_OFF_W];
      int y;
      write_record_t r;
      if (w.mtype inside {MOP_FENCE, MOP_FENCE_TSO}) begin
        if (w.epoch_close) current_epoch++;
        return;
      end
      if (w.mtype == MOP_CBO && w.cbo_op != CBO_ZERO) begin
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
        e.epoch = current_epoch;
        e.is_cbo = 1;
        e.cbo_op = w.cbo_op;
        e.offered_at = -1;
        entries.push_back(e);
        last_alloc_cycle = cycle;
        if (w.epoch_close) current_epoch++;
        return;
      end
      y = combine_target(line);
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
        e.epoch = current_epoch;
        e.is_cbo = 0;
        e.offered_at = -1;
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
      state_before_loss[line] = last_state.exists(line) ? last_state[line] : MESI_I;
      loss_cycle[line] = cycle;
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
      bit known;
      mesi_e state;
      foreach (entries[i]) if (!entries[i].dropped && entries[i].line == req.line) found = 1;
      expect_true(req.kind == MISS_OWN, "own_miss_req_o.kind", "MISS_OWN", req.kind.name());
      expect_true(found, "own_miss_req_o.line", "the line of a live entry", $sformatf("%h", req.line));

      // Judge a request held from the previous cycle by the state before a
      // loss in this cycle, because the miss path takes have_shared as a hint
      known = last_state.exists(req.line);
      if (known) state = last_state[req.line];
      if (loss_cycle.exists(req.line) && loss_cycle[req.line] == cycle) begin
        known = 1;
        state = state_before_loss[req.line];
      end
      expect_true(known && state inside {MESI_I, MESI_S},
                  "own_miss_req_o", "a line whose last ownership check gave S or I",
                  $sformatf("line %h last state %s", req.line, known ? state.name() : "none"));
      if (known) begin
        expect_true(req.have_shared == (state == MESI_S), "own_miss_req_o.have_shared",
                    $sformatf("%0d", state == MESI_S), $sformatf("%0d", req.have_shared));
        if (req.have_shared)
          expect_true(req.way == last_way[req.line], "own_miss_req_o.way",
                      $sformatf("%0d", last_way[req.line]), $sformatf("%0d", req.way));
      end
    endfunction

    function void miss_accepted(line_addr_t line, int mshr);
      foreach (entries[i])
        if (!entries[i].dropped && !entries[i].is_cbo && entries[i].line == line && entries[i].mshr < 0) begin
          entries[i].mshr = mshr;
          if (verbose) $display("[%0d] model: entry %0d line %h waits on mshr %0d", cycle, entries[i].serial, line, mshr);
        end
    endfunction

    function void fill_done(int mshr, bit fill_error);
      foreach (entries[i]) begin
        if (entries[i].dropped || entries[i].mshr != mshr) continue;
        entries[i].mshr = -1;
        if (fill_error && !entries[i].complete) begin
          entries[i].dropped = 1;
          entries[i].drop_cycle = cycle;
          release_due.push_back(cycle);
          if (verbose) $display("[%0d] model: drop entry %0d line %h idx %0d", cycle, entries[i].serial, entries[i].line, entries[i].idx);
          stat_drops++;
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Drain words
    // ---------------------------------------------------------------------------
    // The partly written entry, if any, is the busy line
    function void check_busy(line_event_t busy);
      int partial = -1;
      int count = 0;
      foreach (rank_entry[r]) rank_entry[r] = -1;
      foreach (entries[i]) begin
        bit any = 0;
        if (entries[i].dropped || entries[i].complete || entries[i].is_cbo) continue;
        for (int w = 0; w < LINE_WORDS; w++) if (entries[i].drained[w]) any = 1;
        if (any) begin
          partial = i;
          count++;
        end
      end
      expect_true(count <= 1, "partly written entries", "at most one", $sformatf("%0d", count));
      if (partial >= 0)
        expect_true(busy.valid && busy.line == entries[partial].line, "busy_line_o",
                    $sformatf("line %h of the partly written entry", entries[partial].line),
                    busy.valid ? $sformatf("line %h", busy.line) : "none");
    endfunction

    // One offered word; accepted words must respect the order of the model
    function void check_drain(drain_word_t d, int unsigned bank, bit accepted);
      int h = -1;
      int unsigned word = d.word;
      if (rank_entry[d.rank] >= 0) h = rank_entry[d.rank];
      foreach (entries[i]) begin
        bit taken = 0;
        for (int r = 0; r < d.rank; r++) if (rank_entry[r] == i) taken = 1;
        if (h < 0 && !taken && !entries[i].dropped && !entries[i].complete && !entries[i].is_cbo &&
            entries[i].line == d.line) h = i;
      end
      rank_entry[d.rank] = h;
      expect_true(word % BANKS == bank, "drain_o.word bank", $sformatf("a word of bank %0d", bank),
                  $sformatf("word %0d", word));
      if (h < 0) begin
        error("drain_o", "a word of a live entry", $sformatf("line %h word %0d", d.line, d.word));
        return;
      end
      expect_true(owned(d.line), "drain while not owned", $sformatf("line %h owned", d.line),
                  "ownership not held");
      if (last_way.exists(d.line))
        expect_true(d.way == last_way[d.line], "drain_o.way", $sformatf("%0d", last_way[d.line]),
                    $sformatf("%0d", d.way));
      expect_true(entries[h].mask[word] != '0, "drain_o.word", "a word with written bytes",
                  $sformatf("word %0d with no bytes", word));
      expect_true(!entries[h].drained[word], "drain_o.word", "each word once",
                  $sformatf("word %0d of entry %0d again", word, entries[h].serial));
      expect_true(d.mask == entries[h].mask[word], "drain_o.mask",
                  $sformatf("%b", entries[h].mask[word]), $sformatf("%b", d.mask));
      for (int b = 0; b < WORD_BYTES; b++)
        if (entries[h].mask[word][b] && d.data[8*b+:8] != entries[h].data[word][8*b+:8]) begin
          error("drain_o.data", $sformatf("%h", entries[h].data[word]), $sformatf("%h (mask %b)",
                                                                                  d.data, d.mask));
          break;
        end
      if (entries[h].first_drain_cycle < 0) entries[h].first_drain_cycle = cycle;
      entries[h].offered_at = cycle;
      if (!accepted) return;

      // Order: TSO writes entries in program order; RVWMO only after older
      // epochs and older entries of the same line
      for (int i = 0; i < h; i++) begin
        if (entries[i].dropped || entries[i].complete) continue;
        if (tso || entries[i].epoch < entries[h].epoch || entries[i].line == entries[h].line) begin
          error("drain order", $sformatf("entry %0d (line %h epoch %0d) written first",
                                         entries[i].serial, entries[i].line, entries[i].epoch),
                $sformatf("entry %0d (line %h epoch %0d) word %0d", entries[h].serial,
                          entries[h].line, entries[h].epoch, word));
          break;
        end
      end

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

    // A line operation is presented only at the head, after every older store
    function void check_cbo(cbo_req_t c);
      int h = -1;
      foreach (entries[i])
        if (h < 0 && !entries[i].dropped && !(entries[i].complete && entries[i].last_accept_cycle < cycle))
          h = i;
      if (h < 0 || !entries[h].is_cbo) begin
        error("cbo_valid_o", "a line operation that is the oldest entry",
              $sformatf("line %h op %s", c.line, c.op.name()));
        return;
      end
      expect_true(c.line == entries[h].line && c.op == entries[h].cbo_op, "cbo_o",
                  $sformatf("line %h op %s", entries[h].line, entries[h].cbo_op.name()),
                  $sformatf("line %h op %s", c.line, c.op.name()));
    endfunction

    function void cbo_finished(line_addr_t line, cbo_op_e op);
      foreach (entries[i])
        if (entries[i].is_cbo && !entries[i].complete && entries[i].line == line) begin
          entries[i].complete = 1;
          entries[i].last_accept_cycle = cycle;
          return;
        end
    endfunction

    // Slots between the oldest live entry and the newest allocation
    function int unsigned slot_span();
      if (entries.size() == 0) return 0;
      return next_serial - entries[0].serial;
    endfunction

    // Retire entries finished in an earlier cycle; each owes one release event
    function void retire_finished();
      for (int i = entries.size() - 1; i >= 0; i--) begin
        if (entries[i].complete && entries[i].last_accept_cycle < cycle) begin
          release_due.push_back(entries[i].last_accept_cycle);
          completed_serials.push_back(entries[i].serial);
          last_done_cycle = cycle;
          stat_releases++;
          entries.delete(i);
        end else if (entries[i].dropped && entries[i].drop_cycle < cycle - 1) begin
          last_done_cycle = cycle;
          stat_releases++;
          entries.delete(i);
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Release events
    // ---------------------------------------------------------------------------
    // Events come one a cycle, in any order, each after its entry finished
    function void check_release(sb_event_t evt);
      if (evt.valid) begin
        expect_true(release_due.size() != 0, "release_evt_o", "an entry finished before",
                    $sformatf("sb_idx %0d with none owed", evt.sb_idx));
        if (release_due.size() != 0) void'(release_due.pop_front());
      end
      if (release_due.size() != 0 && release_due[0] < cycle - 64) begin
        error("release_evt_o", $sformatf("an event within 64 cycles of the finish in %0d",
                                         release_due[0]), "none");
        void'(release_due.pop_front());
      end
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
          // Learn the slot only when the write of the search cycle does not
          // change the hit entry, because equal bytes can match either view
          if (ok && entries[v.entry_pos].idx < 0) begin
            view_result_t other = search_view(s, !view[0], view[1]);
            if (idx_taken(got.sb_idx, v.entry_pos)) begin
              ok = 0;
              expected = {expected, " an sb_idx no other entry uses"};
            end else if (other.entry_pos == v.entry_pos) entries[v.entry_pos].idx = got.sb_idx;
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
