// Store-set predictor reference model
package tb_mdp_pkg;
  import sfl_pkg::*;
  import tb_unit_pkg::*;

  localparam int unsigned WaitLimit = 3;

  typedef enum int {
    T_IDLE,
    T_READ,
    T_MERGE,
    T_WRITE_STORE
  } train_state_e;

  // Inputs of one cycle, as driven on the ports
  typedef struct {
    bit            disp_valid[DISPATCH_W];
    dispatch_uop_t disp_uop[DISPATCH_W];
    bit            kill_valid;
    kill_t         kill;
    sq_event_t     addr_evt;
    sq_event_t     drain_evt;
    bit            train_valid;
    vaddr_t        train_load_pc;
    vaddr_t        train_store_pc;
    bit            disable_bit;
  } cycle_in_t;

  // Lookup of one slot, as taken in the dispatch cycle
  typedef struct {
    bit       lookup;
    bit       is_load;
    bit       entry_valid;
    ssid_t    ssid;
    lq_idx_t  lq_idx;
    sq_ptr_t  sq_ptr;
    rob_idx_t rob;
  } slot_t;

  typedef struct {
    bit       valid;
    sq_ptr_t  store;
    rob_idx_t rob;
  } lfst_t;

  function automatic int unsigned ssit_index(vaddr_t pc);
    return int'(pc[10:1] ^ pc[20:11]);
  endfunction

  function automatic bit covers(bit valid, kill_t kill, rob_idx_t rob);
    return valid && (rob_older(kill.rob, rob) || (kill.inclusive && rob == kill.rob));
  endfunction

  class PredictorModel extends UnitChecker;
    int unsigned clear_period;

    bit          valid[SSIT_ENTRIES];
    ssid_t       ssid[SSIT_ENTRIES];
    lfst_t       lfst[LFST_ENTRIES];
    slot_t       slot[DISPATCH_W];
    int unsigned clear_count;

    train_state_e state;
    int unsigned  wait_count;
    int unsigned  load_index;
    int unsigned  store_index;
    ssid_t        read_load_ssid;
    ssid_t        read_store_ssid;
    ssid_t        target_q;

    // Statistics
    int unsigned stat_deps;
    int unsigned stat_group_deps;
    int unsigned stat_trainings;
    int unsigned stat_steals;
    int unsigned stat_two_writes;
    int unsigned stat_clears;
    int unsigned stat_lookup_during_write;

    function new(int unsigned period);
      clear_period = period;
      error_limit = 50;
      reset();
    endfunction

    function void reset();
      foreach (valid[i]) valid[i] = 0;
      foreach (lfst[i]) lfst[i] = '{valid: 0, store: '0, rob: '0};
      foreach (slot[k]) slot[k] = '{lookup: 0, is_load: 0, entry_valid: 0, ssid: '0,
                                      lq_idx: '0, sq_ptr: '0, rob: '0};
      clear_count = 0;
      state = T_IDLE;
      wait_count = 0;
    endfunction

    function bit train_read(cycle_in_t in);
      return state == T_READ && (!in.disp_valid[1] || wait_count == WaitLimit);
    endfunction

    function bit dropped(cycle_in_t in, int unsigned s);
      return (in.addr_evt.valid && in.addr_evt.sq_ptr == lfst[s].store) ||
             (in.drain_evt.valid && in.drain_evt.sq_ptr == lfst[s].store) ||
             covers(in.kill_valid, in.kill, lfst[s].rob);
    endfunction

    // Expected dependences of this cycle, from the lookups of the previous one
    function void expected_deps(cycle_in_t in, output mdp_dep_t dep[DISPATCH_W]);
      for (int k = 0; k < DISPATCH_W; k++) begin
        bit hit = slot[k].lookup && slot[k].entry_valid;
        bit dep_valid = lfst[slot[k].ssid].valid && !dropped(in, slot[k].ssid);
        sq_ptr_t store = lfst[slot[k].ssid].store;
        bit from_group = 0;
        for (int j = 0; j < k; j++)
          if (slot[j].lookup && slot[j].entry_valid && !slot[j].is_load && slot[j].ssid == slot[k].ssid) begin
            dep_valid = 1;
            store = slot[j].sq_ptr;
            from_group = 1;
          end
        dep[k] = '0;
        dep[k].valid = dep_valid && hit && slot[k].is_load && !covers(in.kill_valid, in.kill, slot[k].rob);
        dep[k].lq_idx = slot[k].lq_idx;
        dep[k].store = dep[k].valid ? store : '0;
        if (dep[k].valid) begin
          stat_deps++;
          if (from_group) stat_group_deps++;
        end
      end
    endfunction

    function void check(cycle_in_t in, mdp_dep_t got[DISPATCH_W]);
      mdp_dep_t want[DISPATCH_W];
      expected_deps(in, want);
      for (int k = 0; k < DISPATCH_W; k++) begin
        checks++;
        if (got[k].valid != want[k].valid ||
            (want[k].valid && (got[k].lq_idx != want[k].lq_idx || got[k].store != want[k].store)))
          error($sformatf("dep_o slot %0d", k),
                want[k].valid ? $sformatf("lq %0d store %0d", want[k].lq_idx, want[k].store) : "none",
                got[k].valid ? $sformatf("lq %0d store %0d", got[k].lq_idx, got[k].store) : "none");
      end
    endfunction

    function void write_entry(int unsigned index, ssid_t value);
      valid[index] = 1;
      ssid[index] = value;
    endfunction

    // State update at the end of the cycle
    function void update(cycle_in_t in);
      bit          reading = train_read(in);
      bit          clear_now = (clear_count == clear_period - 1);
      bit          cancel = clear_now || in.disable_bit;
      slot_t       next_slot[DISPATCH_W];
      lfst_t       next_lfst[LFST_ENTRIES];
      bit          writing = 0;
      int unsigned write_row = 0;
      train_state_e next_state = state;

      // Lookups of this cycle see the table before this cycle's writes
      for (int k = 0; k < DISPATCH_W; k++) begin
        int unsigned index = ssit_index(in.disp_uop[k].pc);
        next_slot[k].lookup = in.disp_valid[k] && !in.disable_bit &&
            (in.disp_uop[k].mtype inside {MOP_LOAD, MOP_STORE, MOP_CBO}) && !(reading && k >= 1);
        next_slot[k].is_load = in.disp_uop[k].mtype == MOP_LOAD;
        next_slot[k].entry_valid = valid[index];
        next_slot[k].ssid = ssid[index];
        next_slot[k].lq_idx = in.disp_uop[k].lq_ptr.idx;
        next_slot[k].sq_ptr = in.disp_uop[k].sq_ptr;
        next_slot[k].rob = in.disp_uop[k].rob;
      end
      if (reading && in.disp_valid[1]) stat_steals++;

      // Last store of each set
      for (int s = 0; s < LFST_ENTRIES; s++) begin
        next_lfst[s] = lfst[s];
        if (dropped(in, s)) next_lfst[s].valid = 0;
      end
      for (int k = 0; k < DISPATCH_W; k++)
        if (slot[k].lookup && slot[k].entry_valid && !slot[k].is_load &&
            !covers(in.kill_valid, in.kill, slot[k].rob))
          next_lfst[slot[k].ssid] = '{valid: 1, store: slot[k].sq_ptr, rob: slot[k].rob};
      if (in.disable_bit) foreach (next_lfst[s]) next_lfst[s].valid = 0;

      // Training
      case (state)
        T_IDLE: if (in.train_valid) next_state = T_READ;
        T_READ: begin
          if (reading) begin
            next_state = T_MERGE;
            read_load_ssid = ssid[load_index];
            read_store_ssid = ssid[store_index];
          end
        end
        T_MERGE: begin
          bit lv = valid[load_index], sv = valid[store_index];
          ssid_t target;
          bit write_load, write_store, same_row;
          if (!lv && !sv) target = ssid_t'(store_index);
          else if (lv && !sv) target = read_load_ssid;
          else if (!lv && sv) target = read_store_ssid;
          else target = (read_load_ssid < read_store_ssid) ? read_load_ssid : read_store_ssid;
          write_load = !lv || read_load_ssid != target;
          write_store = (load_index != store_index) && (!sv || read_store_ssid != target);
          same_row = (load_index / 8) == (store_index / 8);
          target_q = target;
          if (!cancel) begin
            stat_trainings++;
            if (write_load) begin
              write_entry(load_index, target);
              writing = 1;
              write_row = load_index / 8;
              if (write_store && same_row) write_entry(store_index, target);
            end else if (write_store) begin
              write_entry(store_index, target);
              writing = 1;
              write_row = store_index / 8;
            end
          end
          next_state = (write_load && write_store && !same_row) ? T_WRITE_STORE : T_IDLE;
        end
        T_WRITE_STORE: begin
          if (!cancel) begin
            write_entry(store_index, target_q);
            writing = 1;
            write_row = store_index / 8;
            stat_two_writes++;
          end
          next_state = T_IDLE;
        end
        default: ;
      endcase
      if (writing)
        for (int k = 0; k < DISPATCH_W; k++)
          if (next_slot[k].lookup && ssit_index(in.disp_uop[k].pc) / 8 == write_row)
            stat_lookup_during_write++;

      if (state == T_IDLE && in.train_valid) begin
        load_index = ssit_index(in.train_load_pc);
        store_index = ssit_index(in.train_store_pc);
        wait_count = 0;
      end else if (state == T_READ && wait_count != WaitLimit) wait_count++;

      if (cancel) begin
        if (clear_now) stat_clears++;
        foreach (valid[i]) valid[i] = 0;
        next_state = T_IDLE;
      end
      clear_count = clear_now ? 0 : clear_count + 1;
      state = next_state;
      slot = next_slot;
      lfst = next_lfst;
    endfunction
  endclass

endpackage
