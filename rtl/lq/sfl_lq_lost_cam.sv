// Load queue line-lost CAM
module sfl_lq_lost_cam
  import sfl_pkg::*;
  import sfl_lq_pkg::*;
#(
  parameter int unsigned N = 64
) (
  input  line_event_t                                   event_i,
  input  mem_model_e                                    model_i,
  input  lq_view_t    [          N-1:0]                 entry_i,
  input  logic        [          N-1:0][         N-1:0] older_i,
  input  lq_target_t  [PIPE_STAGES-1:0][LOAD_PIPES-1:0] target_i,
  output logic        [          N-1:0]                 entry_replay_o,
  output logic        [PIPE_STAGES-1:0][LOAD_PIPES-1:0] target_replay_o
);

  localparam int unsigned SetLineW = PAGE_OFF_W - LINE_OFF_W;

  logic [           N-1:0][LQ_PARTS-1:0] part_match;
  logic [           N-1:0]               marked;
  logic [           N-1:0]               pending;
  logic [           N-1:0]               older_pending;
  logic [LQ_DEPTH_MAX-1:0]               older_pending_by_idx;

  // Line compare per part
  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int p = 0; p < LQ_PARTS; p++) begin
        part_match[i][p] = (entry_i[i].part[p].word[WORD_ADDR_W-1:LINE_WORD_LSB] == event_i.line);
      end
    end
  end

  // Performed parts of the line, and older loads that can still read it
  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic unresolved;
      logic same_line_open;
      marked[i] = 1'b0;
      same_line_open = 1'b0;
      unresolved = !entry_i[i].part[0].addr_valid ||
          (entry_i[i].split && !entry_i[i].part[1].addr_valid);
      for (int p = 0; p < LQ_PARTS; p++) begin
        if (entry_i[i].part[p].performed && part_match[i][p]) begin
          marked[i] = 1'b1;
        end
        if (entry_i[i].part[p].addr_valid && !entry_i[i].part[p].performed &&
            part_match[i][p] && ((p == 0) || entry_i[i].split)) begin
          same_line_open = 1'b1;
        end
      end
      marked[i] = marked[i] && event_i.valid;
      if (model_i == MODEL_TSO) begin
        pending[i] = entry_i[i].unperformed;
      end else begin
        pending[i] = entry_i[i].unperformed && (unresolved || same_line_open);
      end
    end
  end

  // Reduce over the age matrix column of each entry
  for (genvar i = 0; i < N; i++) begin : g_older
    logic [N-1:0] older_than_i;
    for (genvar j = 0; j < N; j++) begin : g_column
      assign older_than_i[j] = older_i[j][i];
    end
    assign older_pending[i] = (older_than_i & pending) != '0;
  end

  assign entry_replay_o = marked & older_pending;
  assign older_pending_by_idx = LQ_DEPTH_MAX'(older_pending);

  // Loads in E2 to E4, with E2 matched on the set bits of the page offset
  always_comb begin
    for (int s = 0; s < PIPE_STAGES; s++) begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        logic line_hit;
        if (s == STAGE_E2) begin
          line_hit = (target_i[s][p].addr[PAGE_OFF_W-1:LINE_OFF_W] == event_i.line[SetLineW-1:0]);
        end else begin
          line_hit = (target_i[s][p].addr[PA_W-1:LINE_OFF_W] == event_i.line);
        end
        target_replay_o[s][p] = event_i.valid && target_i[s][p].valid && line_hit &&
            older_pending_by_idx[target_i[s][p].ptr.idx];
      end
    end
  end

endmodule
