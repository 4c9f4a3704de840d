// Data cache load yield
(* keep_hierarchy *)
module sfl_dcache_load_yield
  import sfl_pkg::*;
#(
  parameter int unsigned NUM_WAYS = 8
) (
  input  logic [LOAD_PIPES-1:0][  NUM_WAYS-1:0] load_way_i,
  input  logic [LOAD_PIPES-1:0][  NUM_WAYS-1:0] load_meets_i,
  input  logic [     BANKS-1:0][LOAD_PIPES-1:0] word_held_i,
  output logic [     BANKS-1:0]                 load_yield_o
);

  logic [LOAD_PIPES-1:0] on_word;

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe
    assign on_word[pipe] = (load_way_i[pipe] & load_meets_i[pipe]) != '0;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign load_yield_o[bank] = (word_held_i[bank] & on_word) != '0;
  end

endmodule
