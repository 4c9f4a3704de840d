// Load queue types
package sfl_lq_pkg;
  import sfl_pkg::*;

  // A load has at most two parts, one per 8-byte word
  localparam int unsigned LQ_PARTS = 2;
  localparam int unsigned WORD_ADDR_W = PA_W - WORD_OFF_W;
  localparam int unsigned LINE_WORD_LSB = LINE_OFF_W - WORD_OFF_W;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  // Address state of one part
  typedef struct packed {
    logic       addr_valid;
    logic       performed;
    word_addr_t word;
    byte_mask_t mask;
    logic       forwarded;
    sq_ptr_t    fwd_sq_ptr;
  } lq_part_t;

  // Entry state seen by the CAMs and the selectors
  typedef struct packed {
    logic                    valid;
    logic                    done;
    logic                    ready;
    logic                    waiting;
    logic                    unperformed;
    logic                    split;
    logic                    half;
    logic                    bus_error;
    lq_ptr_t                 ptr;
    rob_idx_t                rob;
    lq_part_t [LQ_PARTS-1:0] part;
  } lq_view_t;

  // Events that end a wait
  typedef struct packed {
    sq_event_t   sq_data;
    sq_event_t   sq_drain;
    sb_event_t   sb_release;
    walk_event_t walk_done;
    mshr_event_t fill_done;
    logic        mshr_free;
    sq_ptr_t     sq_head;
  } lq_wake_t;

  // Loads in flight, checked by the CAMs alongside the entries
  localparam int unsigned STAGE_E2 = 0;
  localparam int unsigned STAGE_E3 = 1;
  localparam int unsigned STAGE_E4 = 2;
  localparam int unsigned PIPE_STAGES = 3;

  // E2 targets carry the virtual address, so only its page offset is compared
  typedef struct packed {
    logic       valid;
    lq_ptr_t    ptr;
    paddr_t     addr;
    byte_mask_t mask;
    logic       forwarded;
    sq_ptr_t    fwd_sq_ptr;
  } lq_target_t;

  // Wait reason and tags of a sleeping part
  typedef struct packed {
    ld_outcome_e reason;
    mshr_id_t    mshr_id;
    sq_ptr_t     sq_ptr;
    sb_idx_t     sb_idx;
    walk_id_t    walk_id;
  } lq_wait_t;

  // A kill covers younger operations, and the named one when inclusive
  function automatic logic kill_covers(logic kill_valid, kill_t kill, rob_idx_t rob);
    return kill_valid && (rob_older(kill.rob, rob) || (kill.inclusive && (rob == kill.rob)));
  endfunction

  // A wait ends with its event, or once the SQ head has passed the store
  function automatic logic wait_woken(lq_wait_t wait_state, logic order_wait, lq_wake_t wake);
    logic woken;
    unique case (wait_state.reason)
      LD_WAIT_FILL: woken = wake.fill_done.valid && (wake.fill_done.mshr_id == wait_state.mshr_id);
      LD_WAIT_MSHR_FREE: woken = wake.mshr_free;
      LD_WAIT_SQ_DATA:
      woken = (wake.sq_data.valid && (wake.sq_data.sq_ptr == wait_state.sq_ptr)) ||
          (wake.sq_drain.valid && (wake.sq_drain.sq_ptr == wait_state.sq_ptr)) ||
          sq_ptr_older(wait_state.sq_ptr, wake.sq_head);
      LD_WAIT_SQ_DRAIN:
      woken = (wake.sq_drain.valid && (wake.sq_drain.sq_ptr == wait_state.sq_ptr)) ||
          sq_ptr_older(wait_state.sq_ptr, wake.sq_head);
      LD_WAIT_SB_DRAIN:
      woken = wake.sb_release.valid && (wake.sb_release.sb_idx == wait_state.sb_idx);
      LD_WAIT_WALK: woken = wake.walk_done.valid && (wake.walk_done.walk_id == wait_state.walk_id);
      LD_WAIT_ORDER: woken = !order_wait;
      default: woken = 1'b1;
    endcase
    return woken;
  endfunction

endpackage
