// Data cache tag copy
module sfl_dcache_tag_copy
  import sfl_pkg::*;
#(
  parameter  int unsigned NUM_WAYS = 8,
  localparam int unsigned RowSets  = SETS / TAG_ROWS
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   read_valid_i,
  input  logic     [TAG_ROW_W-1:0]               read_row_i,
  output tag_t     [  RowSets-1:0][NUM_WAYS-1:0] read_tags_o,
  input  logic                                   write_valid_i,
  input  set_idx_t                               write_set_i,
  input  way_t                                   write_way_i,
  input  tag_t                                   write_tag_i
);

  `include "sfl_assert.svh"

  localparam int unsigned Slots = RowSets * NUM_WAYS;
  localparam int unsigned Width = Slots * TAG_W;
  localparam int unsigned RowSetW = $clog2(RowSets);

  logic [    Width-1:0] read_data;
  logic [    Width-1:0] write_data;
  logic [    Width-1:0] write_mask;
  logic [    Slots-1:0] write_slot;
  logic [TAG_ROW_W-1:0] write_row;
  logic [  RowSetW-1:0] write_row_set;

  // Same-edge write capture
  logic                 patch_valid_q;
  logic [    Slots-1:0] patch_slot_q;
  tag_t                 patch_tag_q;

  assign write_row     = write_set_i[TAG_ROW_W-1:0];
  assign write_row_set = write_set_i[SET_W-1:TAG_ROW_W];

  // Build the masked write of one way in one set
  always_comb begin
    write_slot = '0;
    for (int half = 0; half < RowSets; half++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if ((RowSetW'(half) == write_row_set) && (way_t'(way) == write_way_i)) begin
          write_slot[half*NUM_WAYS+way] = 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    assign write_data[slot*TAG_W+:TAG_W] = write_tag_i;
    assign write_mask[slot*TAG_W+:TAG_W] = {TAG_W{write_slot[slot]}};
  end

  sfl_rf_1r1w #(
    .DEPTH(TAG_ROWS),
    .WIDTH(Width)
  ) u_rf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (read_valid_i),
    .raddr_i(read_row_i),
    .rdata_o(read_data),
    .we_i   (write_valid_i),
    .waddr_i(write_row),
    .wdata_i(write_data),
    .wmask_i(write_mask)
  );

  // A read on the edge of a write to its row returns the old tag, so keep
  // that write and lay it over the read data.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patch_valid_q <= 1'b0;
      patch_slot_q  <= '0;
      patch_tag_q   <= '0;
    end else begin
      patch_valid_q <= read_valid_i && write_valid_i && (write_row == read_row_i);
      patch_slot_q  <= write_slot;
      patch_tag_q   <= write_tag_i;
    end
  end

  for (genvar half = 0; half < RowSets; half++) begin : g_half
    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      localparam int unsigned Slot = half * NUM_WAYS + way;
      assign read_tags_o[half][way] = (patch_valid_q && patch_slot_q[Slot])
                                      ? patch_tag_q : read_data[Slot*TAG_W+:TAG_W];
    end
  end

  // Checks
  `SFL_ASSERT_INIT(a_two_sets_a_row, RowSets == 2)
  `SFL_ASSERT(a_write_way_in_range, write_valid_i |-> (32'(write_way_i) < NUM_WAYS))
  `SFL_ASSERT_ONEHOT0(a_write_one_slot, write_slot)

endmodule
