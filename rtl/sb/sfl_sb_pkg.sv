// Store buffer types
package sfl_sb_pkg;
  import sfl_pkg::*;

  localparam int unsigned EpochW = SB_IDX_W + 1;
  localparam int unsigned WordIdxW = $clog2(LINE_WORDS);
  localparam int unsigned CountW = SB_IDX_W + 1;
  localparam logic [CountW-1:0] FullCount = CountW'(SB_DEPTH);


  typedef logic [SB_DEPTH-1:0] entry_vec_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [WordIdxW-1:0] word_idx_t;
  typedef logic [LINE_WORDS-1:0] word_vec_t;

  // Pointers carry a wrap bit above the index
  typedef logic [SB_IDX_W:0] sb_ptr_t;

  typedef enum logic [2:0] {
    OWN_CHECK      = 3'd0,
    OWN_CHECK_WAIT = 3'd1,
    OWN_MISS       = 3'd2,
    OWN_FILL_WAIT  = 3'd3,
    OWN_OWNED      = 3'd4,
    OWN_LOST       = 3'd5,
    OWN_DROPPED    = 3'd6
  } own_state_e;

  // Per-entry control state, reset
  typedef struct packed {
    logic       valid;
    logic       is_cbo;
    cbo_op_e    cbo_op;
    own_state_e own;
    logic       have_shared;
    logic       lost_in_check;
    epoch_t     epoch;
  } entry_ctrl_t;

  function automatic word_vec_t words_of(line_mask_t mask);
    word_vec_t words;
    for (int w = 0; w < LINE_WORDS; w++) begin
      words[w] = (mask[w*WORD_BYTES+:WORD_BYTES] != '0);
    end
    return words;
  endfunction

  // Tell a write that carries bytes: a store or CBO.ZERO
  function automatic logic write_has_bytes(mop_type_e mtype, cbo_op_e cbo_op);
    return (mtype == MOP_STORE) || ((mtype == MOP_CBO) && (cbo_op == CBO_ZERO));
  endfunction

  // Place a write's bytes in its line. CBO.ZERO covers the whole line.
  function automatic line_mask_t write_line_mask(mop_type_e mtype, cbo_op_e cbo_op,
                                                 byte_mask_t mask, word_idx_t word);
    if ((mtype == MOP_CBO) && (cbo_op == CBO_ZERO)) begin
      return '1;
    end
    return line_mask_t'(mask) << (word * WORD_BYTES);
  endfunction

endpackage
