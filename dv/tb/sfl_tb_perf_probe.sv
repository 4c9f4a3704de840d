// Load pipe slot accounting
module sfl_tb_perf_probe
  import sfl_pkg::*;
#(
  parameter int unsigned NUM_WAYS = 8
) (
  input logic                                          clk_i,
  input logic                                          rst_ni,
  input logic        [  DISPATCH_W-1:0]                dispatch_valid_i,
  input logic        [             1:0]                dispatch_ready_i,
  input logic        [  LOAD_PIPES-1:0]                issue_valid_i,
  input logic        [  LOAD_PIPES-1:0]                issue_ready_i,
  input logic        [  LOAD_PIPES-1:0]                replay_valid_i,
  input logic                                          sb_write_valid_i,
  input logic                                          sb_write_ready_i,
  input ld_result_t  [  LOAD_PIPES-1:0]                result_i,
  input logic        [  LOAD_PIPES-1:0]                load_conflict_i,
  input logic        [  LOAD_PIPES-1:0]                load_lost_load_i,
  input logic        [  LOAD_PIPES-1:0][NUM_WAYS-1:0]  load_way_i,
  input bank_idx_t   [  LOAD_PIPES-1:0]                load_bank_i,
  input logic        [       BANKS-1:0][NUM_WAYS-1:0]  drain_here_i,
  input logic        [       BANKS-1:0][NUM_WAYS-1:0]  merge_here_i,
  input logic        [       BANKS-1:0]                drain_full_i
);

  localparam int unsigned GapCycles = 16;
  localparam int unsigned MinWindow = 5000;

  typedef struct {
    longint cycles;
    longint issued;
    longint replay_slots;
    longint idle_short;
    longint idle_full;
    longint refused;
    longint load_load;
    longint drain;
    longint merge;
    longint fill_or_snoop;
    longint waits;
  } counts_t;

  counts_t     window;
  counts_t     total;
  int unsigned quiet;
  bit          active;
  int unsigned windows_done;

  function automatic void clear(ref counts_t c);
    c = '{default: 0};
  endfunction

  function automatic void add(ref counts_t to, input counts_t from);
    to.cycles += from.cycles;
    to.issued += from.issued;
    to.replay_slots += from.replay_slots;
    to.idle_short += from.idle_short;
    to.idle_full += from.idle_full;
    to.refused += from.refused;
    to.load_load += from.load_load;
    to.drain += from.drain;
    to.merge += from.merge;
    to.fill_or_snoop += from.fill_or_snoop;
    to.waits += from.waits;
  endfunction

  // Print slots by use and replays by cause
  task automatic print(string label, counts_t c);
    longint slots = c.cycles * LOAD_PIPES;
    $display("PERF %m %s: %0d cycles, %0d load slots: %0d issued, %0d lost (%0d to replays, %0d idle with dispatch short, %0d idle with the SQ or SB full, %0d issue refused)",
             label, c.cycles, slots, c.issued, slots - c.issued, c.replay_slots, c.idle_short,
             c.idle_full, c.refused);
    $display("PERF %m %s: replays by cause: %0d load-load macro conflict, %0d drain conflict, %0d merge read or write, %0d fill or coherence read, %0d other replays (waits on fills, queues and order)",
             label, c.load_load, c.drain, c.merge, c.fill_or_snoop, c.waits);
  endtask

  // Classify each pipe's slot and each load's outcome
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      clear(window);
      quiet  = 0;
      active = 0;
    end else begin
      counts_t now;
      int unsigned offered;
      bit queue_full;
      clear(now);
      now.cycles = 1;
      offered = $countones(dispatch_valid_i);
      queue_full = (sb_write_valid_i && !sb_write_ready_i) || (offered > int'(dispatch_ready_i));
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (issue_valid_i[p] && issue_ready_i[p]) now.issued++;
        else if (replay_valid_i[p]) now.replay_slots++;
        else if (issue_valid_i[p]) now.refused++;
        else if (queue_full) now.idle_full++;
        else now.idle_short++;

        // The cause of a replay is known when its macro is refused in E3
        if (load_conflict_i[p]) begin
          if (load_lost_load_i[p]) now.load_load++;
          else if ((load_way_i[p] & merge_here_i[load_bank_i[p]]) != '0) now.merge++;
          else if ((load_way_i[p] & drain_here_i[load_bank_i[p]]) != '0)
            if (drain_full_i[load_bank_i[p]]) now.drain++;
            else now.merge++;
          else now.fill_or_snoop++;
        end
        if (result_i[p].valid && !(result_i[p].outcome inside {LD_DONE, LD_FAULT, LD_REPLAY}))
          now.waits++;
      end

      // A window runs from the first issue to a quiet gap
      if (now.issued != 0 || now.replay_slots != 0) begin
        quiet  = 0;
        active = 1;
      end else if (active) begin
        quiet++;
      end
      if (active) add(window, now);
      if (active && quiet >= GapCycles) begin
        if (window.cycles >= MinWindow) begin
          windows_done++;
          print($sformatf("window %0d", windows_done), window);
        end
        add(total, window);
        clear(window);
        active = 0;
        quiet  = 0;
      end
    end
  end

  final begin
    if (active) add(total, window);
    if (windows_done != 0) print("all windows", total);
  end

endmodule

bind sfl_lsu sfl_tb_perf_probe #(
  .NUM_WAYS(NUM_WAYS)
) u_perf_probe (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .dispatch_valid_i(dispatch_valid_i),
  .dispatch_ready_i(dispatch_ready_o),
  .issue_valid_i   (ld_issue_valid_i),
  .issue_ready_i   (ld_issue_ready_o),
  .replay_valid_i  (lq_replay_valid),
  .sb_write_valid_i(sb_write_valid),
  .sb_write_ready_i(sb_write_ready),
  .result_i        (ld_result),
  .load_conflict_i (u_dcache.u_data.load_conflict_o),
  .load_lost_load_i(u_dcache.u_data.load_lost_load),
  .load_way_i      (u_dcache.u_data.load_way_i),
  .load_bank_i     (u_dcache.u_data.load_bank_i),
  .drain_here_i    (u_dcache.u_data.drain_here),
  .merge_here_i    (u_dcache.u_data.merge_here),
  .drain_full_i    (u_dcache.u_data.drain_full)
);
