// Load queue store-address CAM
module sfl_lq_st_cam
  import sfl_pkg::*;
  import sfl_lq_pkg::*;
#(
  parameter int unsigned N = 64
) (
  input  logic                                         src_valid_i,
  input  logic                                         src_owns_entry_i,
  input  logic                                         src_line_i,
  input  lq_ptr_t                                      src_lq_ptr_i,
  input  sq_ptr_t                                      src_sq_ptr_i,
  input  word_addr_t                                   src_word_i,
  input  byte_mask_t                                   src_mask_i,
  input  lq_view_t   [          N-1:0]                 entry_i,
  input  lq_target_t [PIPE_STAGES-1:0][LOAD_PIPES-1:0] target_i,
  output logic       [          N-1:0]                 entry_hit_o,
  output logic       [PIPE_STAGES-1:0][LOAD_PIPES-1:0] target_hit_o
);

  // An AMO or SC owns the entry at its lq_ptr, so only later entries are younger.
  // A store dispatched into a full LQ has the head's index with the other wrap
  // bit, and that entry is older than the store.
  function automatic logic younger(lq_ptr_t ptr);
    logic full_wrap;
    full_wrap = (ptr.idx == src_lq_ptr_i.idx) && (ptr.wrap != src_lq_ptr_i.wrap);
    return src_owns_entry_i ? lq_ptr_older(src_lq_ptr_i, ptr) :
        (!lq_ptr_older(ptr, src_lq_ptr_i) && !full_wrap);
  endfunction

  // A part that took every byte from a store younger than the source saw the right data
  function automatic logic shadowed(logic forwarded, sq_ptr_t fwd_sq_ptr);
    return forwarded && sq_ptr_older(src_sq_ptr_i, fwd_sq_ptr);
  endfunction

  function automatic logic overlaps(word_addr_t word, byte_mask_t mask);
    logic same_line;
    same_line = (word[WORD_ADDR_W-1:LINE_WORD_LSB] == src_word_i[WORD_ADDR_W-1:LINE_WORD_LSB]);
    return src_line_i ? same_line : (same_line &&
        (word[LINE_WORD_LSB-1:0] == src_word_i[LINE_WORD_LSB-1:0]) && ((mask & src_mask_i) != '0));
  endfunction

  // Compare the page offset only, because E2 has no physical address yet
  function automatic logic offset_overlaps(logic [PAGE_OFF_W-1:WORD_OFF_W] offset,
                                           byte_mask_t mask);
    logic same_line;
    same_line = (offset[PAGE_OFF_W-1:LINE_OFF_W] ==
                 src_word_i[PAGE_OFF_W-WORD_OFF_W-1:LINE_WORD_LSB]);
    return src_line_i ? same_line : (same_line &&
        (offset[LINE_OFF_W-1:WORD_OFF_W] == src_word_i[LINE_WORD_LSB-1:0]) &&
        ((mask & src_mask_i) != '0));
  endfunction

  // Performed parts of younger entries
  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_hit_o[i] = 1'b0;
      for (int p = 0; p < LQ_PARTS; p++) begin
        if (entry_i[i].part[p].performed && overlaps(
                entry_i[i].part[p].word, entry_i[i].part[p].mask
            ) && !shadowed(
                entry_i[i].part[p].forwarded, entry_i[i].part[p].fwd_sq_ptr
            )) begin
          entry_hit_o[i] = 1'b1;
        end
      end
      entry_hit_o[i] = entry_hit_o[i] && src_valid_i && entry_i[i].valid && younger(entry_i[i].ptr);
    end
  end

  // Younger loads in E2 to E4
  always_comb begin
    for (int s = 0; s < PIPE_STAGES; s++) begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (s == STAGE_E2) begin
          target_hit_o[s][p] =
              offset_overlaps(target_i[s][p].addr[PAGE_OFF_W-1:WORD_OFF_W], target_i[s][p].mask);
        end else begin
          target_hit_o[s][p] =
              overlaps(target_i[s][p].addr[PA_W-1:WORD_OFF_W], target_i[s][p].mask);
        end
        target_hit_o[s][p] = target_hit_o[s][p] && src_valid_i && target_i[s][p].valid && younger(
            target_i[s][p].ptr) && !shadowed(target_i[s][p].forwarded, target_i[s][p].fwd_sq_ptr);
      end
    end
  end

endmodule
