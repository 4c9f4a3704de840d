// Data cache line state and replacement
module sfl_dcache_state
  import sfl_pkg::*;
#(
  parameter  int unsigned NUM_WAYS = 8,
  localparam int unsigned TreeWays = 1 << $clog2(NUM_WAYS),
  localparam int unsigned LruBits  = TreeWays - 1,
  localparam int unsigned RowSets  = SETS / TAG_ROWS
) (
  input  logic                                                        clk_i,
  input  logic                                                        rst_ni,
  input  logic          [LOAD_PIPES-1:0][TAG_ROW_W-1:0]               load_row_i,
  output logic          [LOAD_PIPES-1:0][  RowSets-1:0][NUM_WAYS-1:0] load_valid_o,
  input  set_idx_t                                                    coh_set_i,
  output mesi_e         [  NUM_WAYS-1:0]                              coh_state_o,
  input  logic                                                        coh_update_i,
  input  set_idx_t                                                    coh_update_set_i,
  input  way_t                                                        coh_update_way_i,
  input  mesi_e                                                       coh_update_state_i,
  input  logic                                                        fill_valid_i,
  input  fill_write_t                                                 fill_i,
  input  logic                                                        install_valid_i,
  input  line_install_t                                               install_i,
  input  set_idx_t      [     BANKS-1:0]                              drain_set_i,
  input  way_t          [     BANKS-1:0]                              drain_way_i,
  output logic          [     BANKS-1:0]                              drain_owned_o,
  input  logic          [     BANKS-1:0]                              drain_write_i,
  input  logic          [LOAD_PIPES-1:0]                              touch_valid_i,
  input  set_idx_t      [LOAD_PIPES-1:0]                              touch_set_i,
  input  way_t          [LOAD_PIPES-1:0]                              touch_way_i,
  input  set_idx_t                                                    victim_set_i,
  output logic          [  NUM_WAYS-1:0]                              victim_invalid_o,
  output logic          [   LruBits-1:0]                              victim_lru_o
);

  `include "sfl_assert.svh"

  localparam int unsigned Levels = $clog2(TreeWays);
  localparam int unsigned Touches = LOAD_PIPES + 1;

  mesi_e    [   SETS-1:0][NUM_WAYS-1:0] state_q;
  mesi_e    [   SETS-1:0][NUM_WAYS-1:0] state_d;
  logic     [   SETS-1:0][ LruBits-1:0] lru_q;
  logic     [   SETS-1:0][ LruBits-1:0] lru_d;

  logic     [Touches-1:0]               touch_valid;
  set_idx_t [Touches-1:0]               touch_set;
  way_t     [Touches-1:0]               touch_way;

  // Tree bits on the path to a way, and the values that point away from it
  function automatic logic [LruBits-1:0] path_mask(way_t way);
    logic        [LruBits-1:0] mask;
    int unsigned               node;
    mask = '0;
    for (int level = 0; level < Levels; level++) begin
      node = (TreeWays + 32'(way)) >> (Levels - level);
      mask[node-1] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [LruBits-1:0] path_value(way_t way);
    logic        [LruBits-1:0] value;
    int unsigned               node;
    value = '0;
    for (int level = 0; level < Levels; level++) begin
      node = (TreeWays + 32'(way)) >> (Levels - level);
      value[node-1] = !way[Levels-1-level];
    end
    return value;
  endfunction

  // Read the valid bits of both candidate sets of each load's tag row in E2,
  // with this cycle's install and coherence update applied, so that E3 gets
  // them from a register and not through the set multiplexer. Drain writes
  // are left out, because they only turn E into M.
  logic [LOAD_PIPES-1:0][RowSets-1:0][NUM_WAYS-1:0] load_valid_d;
  logic [LOAD_PIPES-1:0][RowSets-1:0][NUM_WAYS-1:0] load_valid_q;

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      for (int high = 0; high < RowSets; high++) begin
        set_idx_t set;
        set = {(SET_W - TAG_ROW_W)'(high), load_row_i[pipe]};
        for (int way = 0; way < NUM_WAYS; way++) begin
          load_valid_d[pipe][high][way] = state_q[set][way] != MESI_I;
          if (install_valid_i && (install_i.set == set) && (install_i.way == way_t'(way))) begin
            load_valid_d[pipe][high][way] = install_i.state != MESI_I;
          end
          if (coh_update_i && (coh_update_set_i == set) && (coh_update_way_i == way_t'(way))) begin
            load_valid_d[pipe][high][way] = coh_update_state_i != MESI_I;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= '0;
    end else begin
      load_valid_q <= load_valid_d;
    end
  end

  assign load_valid_o = load_valid_q;

  // Look up the coherence port set
  assign coh_state_o = state_q[coh_set_i];

  // Look up the drain target
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_drain
    assign drain_owned_o[bank] = (32'(drain_way_i[bank]) < NUM_WAYS)
        && (state_q[drain_set_i[bank]][drain_way_i[bank]] inside {MESI_E, MESI_M});
  end

  // Look up the victim set
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_victim
    assign victim_invalid_o[way] = state_q[victim_set_i][way] == MESI_I;
  end
  assign victim_lru_o = lru_q[victim_set_i];

  // Apply drain, install and coherence updates, which never share a line
  always_comb begin
    state_d = state_q;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (drain_write_i[bank]) begin
        state_d[drain_set_i[bank]][drain_way_i[bank]] = MESI_M;
      end
    end
    if (install_valid_i) begin
      state_d[install_i.set][install_i.way] = install_i.state;
    end
    if (coh_update_i) begin
      state_d[coh_update_set_i][coh_update_way_i] = coh_update_state_i;
    end
  end

  // Touch replacement bits, load pipes first and the install last
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_touch
    assign touch_valid[pipe] = touch_valid_i[pipe];
    assign touch_set[pipe]   = touch_set_i[pipe];
    assign touch_way[pipe]   = touch_way_i[pipe];
  end
  assign touch_valid[LOAD_PIPES] = install_valid_i;
  assign touch_set[LOAD_PIPES]   = install_i.set;
  assign touch_way[LOAD_PIPES]   = install_i.way;

  always_comb begin
    lru_d = lru_q;
    for (int touch = 0; touch < Touches; touch++) begin
      if (touch_valid[touch]) begin
        lru_d[touch_set[touch]] = (lru_d[touch_set[touch]] & ~path_mask(touch_way[touch])) |
            path_value(touch_way[touch]);
      end
    end
  end

  // Reset invalidates every line in one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {(SETS * NUM_WAYS) {MESI_I}};
      lru_q   <= '0;
    end else begin
      state_q <= state_d;
      lru_q   <= lru_d;
    end
  end

  // The tag goes to the tag copies at allocation, and fills are only checked.
  // A line is dirty when it is in M, so the dirty bit of an install is only
  // checked against its state.
  logic unused_inputs;
  assign unused_inputs = ^{install_i.tag, install_i.dirty, fill_valid_i, fill_i};

  // Checks
  logic install_meets_coh;
  logic [BANKS-1:0] drain_meets_coh;
  logic [BANKS-1:0] drain_meets_install;

  assign install_meets_coh   = (install_i.set == coh_update_set_i)
                               && (install_i.way == coh_update_way_i);
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_drain_meets
    assign drain_meets_coh[bank] = drain_write_i[bank] && (drain_set_i[bank] == coh_update_set_i)
                                   && (drain_way_i[bank] == coh_update_way_i);
    assign drain_meets_install[bank] = drain_write_i[bank] && (drain_set_i[bank] == install_i.set)
                                       && (drain_way_i[bank] == install_i.way);
  end

  `SFL_ASSERT_INIT(a_ways_in_range, (NUM_WAYS >= 2) && (NUM_WAYS <= WAYS_MAX))
  `SFL_ASSERT(a_install_way_in_range, install_valid_i |-> (32'(install_i.way) < NUM_WAYS))
  `SFL_ASSERT(a_coh_way_in_range, coh_update_i |-> (32'(coh_update_way_i) < NUM_WAYS))
  `SFL_ASSERT(a_install_dirty_is_modified,
              install_valid_i && install_i.dirty |-> (install_i.state == MESI_M))
  `SFL_ASSERT(a_drain_owned, (drain_write_i & ~drain_owned_o) == '0)
  `SFL_ASSERT(a_fill_into_invalid, fill_valid_i |-> (state_q[fill_i.set][fill_i.way] == MESI_I))
  `SFL_ASSERT(a_install_not_coherence_line, install_valid_i && coh_update_i |-> !install_meets_coh)
  `SFL_ASSERT(a_drain_not_coherence_line, coh_update_i |-> (drain_meets_coh == '0))
  `SFL_ASSERT(a_drain_not_install_line, install_valid_i |-> (drain_meets_install == '0))

  `SFL_ASSERT_KNOWN(a_state_known, state_q)

endmodule
