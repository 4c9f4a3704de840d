// Store queue types
package sfl_sq_pkg;
  import sfl_pkg::*;

  localparam int unsigned PARTS = 2;

  // Per-entry control state, reset
  typedef struct packed {
    logic             valid;
    logic             wrap;
    mop_type_e        mtype;
    logic             aq;
    logic             split;
    logic [PARTS-1:0] addr_valid;
    logic             moved;       // part 0 of a split store is in the SB
    logic             data_valid;
    logic [PARTS-1:0] walk_wait;
    logic [PARTS-1:0] replay;
    logic             done;        // st_done reported
    logic             faulted;
    logic             addr_evt;    // address event still to present
    logic             no_data;     // CBO.CLEAN, CBO.FLUSH or CBO.INVAL
  } entry_ctrl_t;

  // Per-entry payload written at dispatch, guarded by valid
  typedef struct packed {
    rob_idx_t  rob;
    mem_size_e size;
    logic      is_unsigned;
    logic      rl;
    amo_op_e   amo_op;
    cbo_op_e   cbo_op;
    lq_ptr_t   lq_ptr;
    vaddr_t    pc;
  } entry_info_t;

  // Fields of an entry that the hand-off and the atomics unit read
  typedef struct packed {
    entry_ctrl_t ctrl;
    rob_idx_t    rob;
    mem_size_e   size;
    amo_op_e     amo_op;
    cbo_op_e     cbo_op;
    exc_cause_e  cause;
    vaddr_t      va;
    paddr_t      pa0;
    paddr_t      pa1;
    byte_mask_t  mask0;
    byte_mask_t  mask1;
    xdata_t      data;
  } view_t;

  function automatic logic kill_covers(logic valid, kill_t kill, rob_idx_t rob);
    return valid && (rob_older(kill.rob, rob) || (kill.inclusive && (rob == kill.rob)));
  endfunction

endpackage
