// MSHR unit types
package sfl_mshr_pkg;

  import sfl_pkg::*;

  // Miss requester numbers (the allocator grants the SB ownership miss first)
  localparam int unsigned REQUESTERS = LOAD_PIPES + 2;
  localparam int unsigned REQ_OWN = LOAD_PIPES;
  localparam int unsigned REQ_AMO = LOAD_PIPES + 1;

  // Snoop budgets in cycles
  localparam int unsigned SNOOP_BOUND = 40;
  localparam int unsigned SNOOP_HOLD_MAX = 24;
  // Each other snoop held in the L1 can take this many cycles of the
  // coherence port ahead of a snoop once its budget is spent (a forced lookup
  // sent back and a lookup that reads the line), so the budget shrinks by as
  // much
  localparam int unsigned SNOOP_PORT_SHARE = 6;
  // A lookup is performed two cycles after its slot is picked, and the
  // request register can hold it one cycle more while the port finishes
  localparam int unsigned SNOOP_LOOKUP_LEAD = 2;
  // A snoop to a just-filled line waits until 12 cycles after fill_done.
  // Merged loads replay first, two a cycle, so up to 16 of them reach E4 in
  // that time, and half of the 24-cycle hold budget stays free for a store
  // buffer or AMO hold.
  localparam int unsigned FILL_HOLD_WINDOW = 12;
  localparam int unsigned SNOOP_AGE_W = $clog2(SNOOP_BOUND + 1);
  localparam int unsigned HOLD_W = $clog2(SNOOP_HOLD_MAX + 1);
  localparam int unsigned WINDOW_W = $clog2(FILL_HOLD_WINDOW + 1);

  typedef logic [WB_TRACK_IDX_W-1:0] track_idx_t;

  typedef enum logic [2:0] {
    MSHR_VICTIM      = 3'd0,
    MSHR_VICTIM_BUSY = 3'd1,
    MSHR_REQ         = 3'd2,
    MSHR_WAIT        = 3'd3,
    MSHR_FILL        = 3'd4,
    MSHR_INSTALL     = 3'd5,
    MSHR_DONE        = 3'd6
  } mshr_phase_e;

  typedef struct packed {
    logic        valid;
    mshr_phase_e phase;
    line_addr_t  line;
    l2_req_op_e  op;
    logic        lookup;
    logic        way_valid;
    way_t        way;
    logic        loads_waiting;
    logic        own_waiting;
    logic        release_wait;
    track_idx_t  release_idx;
    logic        track_wait;
    track_idx_t  track_idx;
  } mshr_entry_t;

  // Outcome of one victim engine pass
  typedef enum logic [1:0] {
    VICTIM_READY  = 2'd0,
    VICTIM_UNIQUE = 2'd1,
    VICTIM_RETRY  = 2'd2,
    VICTIM_OWNED  = 2'd3
  } victim_result_e;

  typedef enum logic [2:0] {
    SNP_FREE   = 3'd0,
    SNP_CHECK  = 3'd1,
    SNP_LOOKUP = 3'd2,
    SNP_RESP   = 3'd3,
    SNP_SEND   = 3'd4
  } snoop_phase_e;

  // Each helper reads one field of the line address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_idx_t line_set(line_addr_t line);
    return line[SET_W-1:0];
  endfunction

  function automatic tag_t line_tag(line_addr_t line);
    return line[LINE_ADDR_W-1:SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A snoop must wait for a fill that has started arriving
  function automatic logic phase_filling(mshr_phase_e phase);
    return phase inside {MSHR_FILL, MSHR_INSTALL, MSHR_DONE};
  endfunction

endpackage
