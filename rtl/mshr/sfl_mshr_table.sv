// MSHR entries
module sfl_mshr_table
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
#(
  parameter int unsigned MSHR_COUNT = 12
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic           [  MSHR_COUNT-1:0] alloc_i,
  input  mshr_entry_t    [  MSHR_COUNT-1:0] alloc_entry_i,
  input  logic           [  MSHR_COUNT-1:0] merge_load_i,
  input  logic           [  MSHR_COUNT-1:0] merge_own_i,
  input  logic                              take_valid_i,
  input  mshr_id_t                          take_id_i,
  input  logic                              way_valid_i,
  input  mshr_id_t                          way_id_i,
  input  way_t                              way_i,
  input  logic                              finish_valid_i,
  input  mshr_id_t                          finish_id_i,
  input  victim_result_e                    finish_result_i,
  input  way_t                              finish_way_i,
  input  logic                              send_valid_i,
  input  mshr_id_t                          send_id_i,
  input  logic                              start_valid_i,
  input  mshr_id_t                          start_id_i,
  input  logic                              last_valid_i,
  input  mshr_id_t                          last_id_i,
  input  logic                              install_valid_i,
  input  mshr_id_t                          install_id_i,
  input  logic                              done_valid_i,
  input  mshr_id_t                          done_id_i,
  input  logic                              release_valid_i,
  input  line_addr_t                        release_line_i,
  input  track_idx_t                        release_idx_i,
  input  logic                              ack_valid_i,
  input  track_idx_t                        ack_idx_i,
  output mshr_entry_t    [  MSHR_COUNT-1:0] entries_o,
  output logic           [MSHR_LIMIT_W-1:0] busy_count_o
);

  `include "sfl_assert.svh"

  mshr_entry_t [MSHR_COUNT-1:0] entry_q;
  mshr_entry_t [MSHR_COUNT-1:0] entry_d;

  // Apply allocation, merges and progress events
  always_comb begin
    entry_d = entry_q;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (entry_q[i].valid) begin
        if (merge_load_i[i]) begin
          entry_d[i].loads_waiting = 1'b1;
        end
        if (merge_own_i[i]) begin
          entry_d[i].own_waiting = 1'b1;
          // Ask for ownership directly while the read has not left
          if ((entry_q[i].op == L2_READ_SHARED)
              && (entry_q[i].phase inside {MSHR_VICTIM, MSHR_VICTIM_BUSY, MSHR_REQ})
              && !(send_valid_i && (send_id_i == mshr_id_t'(i)))) begin
            entry_d[i].op = L2_READ_UNIQUE;
          end
        end
      end

      if (take_valid_i && (take_id_i == mshr_id_t'(i))) begin
        entry_d[i].phase = MSHR_VICTIM_BUSY;
      end
      if (way_valid_i && (way_id_i == mshr_id_t'(i))) begin
        entry_d[i].way_valid = 1'b1;
        entry_d[i].way = way_i;
      end
      if (finish_valid_i && (finish_id_i == mshr_id_t'(i))) begin
        unique case (finish_result_i)
          VICTIM_READY: begin
            entry_d[i].phase = MSHR_REQ;
            if (entry_q[i].lookup) begin
              entry_d[i].op = L2_UPGRADE;
              entry_d[i].lookup = 1'b0;
              entry_d[i].way_valid = 1'b1;
              entry_d[i].way = finish_way_i;
            end
          end
          VICTIM_UNIQUE: begin
            entry_d[i].phase = MSHR_VICTIM;
            entry_d[i].op = L2_READ_UNIQUE;
            entry_d[i].lookup = 1'b0;
          end
          VICTIM_OWNED: begin
            entry_d[i].phase = MSHR_INSTALL;
            entry_d[i].lookup = 1'b0;
            entry_d[i].way_valid = 1'b1;
            entry_d[i].way = finish_way_i;
          end
          default: begin
            entry_d[i].phase = MSHR_VICTIM;
            entry_d[i].way_valid = 1'b0;
          end
        endcase
      end
      if (send_valid_i && (send_id_i == mshr_id_t'(i))) begin
        entry_d[i].phase = MSHR_WAIT;
      end
      if (start_valid_i && (start_id_i == mshr_id_t'(i))) begin
        entry_d[i].phase = MSHR_FILL;
      end
      if (last_valid_i && (last_id_i == mshr_id_t'(i))) begin
        entry_d[i].phase = MSHR_INSTALL;
      end
      if (install_valid_i && (install_id_i == mshr_id_t'(i))) begin
        entry_d[i].phase = MSHR_DONE;
      end

      // Hold the read while a release of the same line is unacknowledged. A
      // miss can allocate after the line was dropped and before its release
      // reaches the tracker, so the match is made here as well.
      if (ack_valid_i && entry_q[i].release_wait && (entry_q[i].release_idx == ack_idx_i)) begin
        entry_d[i].release_wait = 1'b0;
      end
      if (ack_valid_i && entry_q[i].track_wait && (entry_q[i].track_idx == ack_idx_i)) begin
        entry_d[i].track_wait = 1'b0;
      end
      if (release_valid_i && entry_q[i].valid && (entry_q[i].line == release_line_i)) begin
        entry_d[i].release_wait = 1'b1;
        entry_d[i].release_idx  = release_idx_i;
      end

      if (done_valid_i && (done_id_i == mshr_id_t'(i))) begin
        entry_d[i] = '0;
      end
      // Drop the wait of a new entry whose release is acknowledged in the
      // allocation cycle, because the acknowledge will not come again
      if (alloc_i[i]) begin
        entry_d[i] = alloc_entry_i[i];
        if (ack_valid_i && (alloc_entry_i[i].track_idx == ack_idx_i)) begin
          entry_d[i].track_wait = 1'b0;
        end
        if (release_valid_i && (alloc_entry_i[i].line == release_line_i)) begin
          entry_d[i].release_wait = 1'b1;
          entry_d[i].release_idx  = release_idx_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  assign entries_o = entry_q;

  // Count live entries
  always_comb begin
    busy_count_o = '0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      busy_count_o = busy_count_o + MSHR_LIMIT_W'(entry_q[i].valid);
    end
  end

  // Checks
  `SFL_ASSERT(
      a_take_from_victim,
      take_valid_i |-> entry_q[take_id_i].valid && (entry_q[take_id_i].phase == MSHR_VICTIM))
  `SFL_ASSERT(
      a_finish_busy,
      finish_valid_i |-> entry_q[finish_id_i].valid && (entry_q[finish_id_i].phase == MSHR_VICTIM_BUSY))
  `SFL_ASSERT(
      a_send_ready,
      send_valid_i |-> entry_q[send_id_i].valid && (entry_q[send_id_i].phase == MSHR_REQ) && !entry_q[send_id_i].release_wait && !entry_q[send_id_i].track_wait)
  `SFL_ASSERT(a_take_not_waiting, take_valid_i |-> !entry_q[take_id_i].track_wait)
  `SFL_ASSERT(
      a_response_expected,
      start_valid_i |-> entry_q[start_id_i].valid && (entry_q[start_id_i].phase inside {MSHR_WAIT, MSHR_FILL}))
  `SFL_ASSERT(a_last_in_fill,
              last_valid_i |-> entry_q[last_id_i].valid && (entry_q[last_id_i].phase == MSHR_FILL))
  `SFL_ASSERT(
      a_install_in_order,
      install_valid_i |-> entry_q[install_id_i].valid && (entry_q[install_id_i].phase == MSHR_INSTALL))
  `SFL_ASSERT(a_done_in_order,
              done_valid_i |-> entry_q[done_id_i].valid && (entry_q[done_id_i].phase == MSHR_DONE))
  `SFL_ASSERT(a_fill_has_way, start_valid_i |-> entry_q[start_id_i].way_valid)
  `SFL_ASSERT(a_busy_in_range, busy_count_o <= MSHR_LIMIT_W'(MSHR_COUNT))

  // One MSHR per line
  for (genvar i = 0; i < MSHR_COUNT; i++) begin : g_unique_line
    `SFL_ASSERT(a_alloc_free_entry, alloc_i[i] |-> !entry_q[i].valid)
    `SFL_ASSERT(a_track_wait_in_victim,
                entry_q[i].track_wait |-> entry_q[i].valid && (entry_q[i].phase == MSHR_VICTIM)
                && !entry_q[i].way_valid)
    `SFL_ASSERT(a_waits_apart, !(entry_q[i].track_wait && entry_q[i].release_wait))
    for (genvar j = i + 1; j < MSHR_COUNT; j++) begin : g_pair
      `SFL_ASSERT(a_one_mshr_per_line,
                  !(entry_q[i].valid && entry_q[j].valid && (entry_q[i].line == entry_q[j].line)))
    end
  end

endmodule
