// Testbench for the common primitives
module tb_common;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  int unsigned cycle = 0;
  int unsigned groups_passed;
  int unsigned groups_failed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $display("WATCHDOG: no end after %0d cycles", cycle);
      $fatal(1, "watchdog expired");
    end
  end

  task automatic report(input string name, input int unsigned checks, input int unsigned errors);
    if (errors == 0 && checks > 0) begin
      groups_passed++;
      $display("[%0d] %s: passed, %0d checks", cycle, name, checks);
    end else begin
      groups_failed++;
      $display("[%0d] %s: FAILED, %0d errors in %0d checks", cycle, name, errors, checks);
    end
  endtask

  // Wait for the clock edge, then move off it
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // ---------------------------------------------------------------------------
  // FIFO of a packed struct, depth not a power of two
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] payload;
  } entry_t;

  localparam int unsigned FifoDepth = 5;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  logic                    fifo_rst_n;
  logic                    fifo_flush;
  logic                    fifo_push_valid;
  logic                    fifo_push_ready;
  entry_t                  fifo_push_data;
  logic                    fifo_pop_valid;
  logic                    fifo_pop_ready;
  entry_t                  fifo_pop_data;
  logic   [FifoCountW-1:0] fifo_count;

  sfl_fifo #(
    .T    (entry_t),
    .DEPTH(FifoDepth)
  ) u_fifo (
    .clk_i       (clk),
    .rst_ni      (fifo_rst_n),
    .flush_i     (fifo_flush),
    .push_valid_i(fifo_push_valid),
    .push_ready_o(fifo_push_ready),
    .push_data_i (fifo_push_data),
    .pop_valid_o (fifo_pop_valid),
    .pop_ready_i (fifo_pop_ready),
    .pop_data_o  (fifo_pop_data),
    .count_o     (fifo_count)
  );

  task automatic test_fifo();
    entry_t      model      [$];
    int unsigned checks = 0;
    int unsigned errors = 0;
    int unsigned push_bias;
    int unsigned pushes = 0;
    int unsigned pops = 0;

    fifo_flush      = 1'b0;
    fifo_push_valid = 1'b0;
    fifo_pop_ready  = 1'b0;
    fifo_push_data  = '0;
    wait (rst_n);
    next_cycle();

    for (int unsigned i = 0; i < Cycles; i++) begin
      // Reset in mid-traffic, then push in the first cycle after it
      if (i == Cycles / 2) begin
        fifo_rst_n = 1'b0;
        #1;
        model.delete();
        checks++;
        if (fifo_count != '0 || fifo_pop_valid) begin
          errors++;
          $display("[%0d] fifo: not empty in reset", cycle);
        end
        next_cycle();
        fifo_rst_n      = 1'b1;
        fifo_push_valid = 1'b1;
        fifo_pop_ready  = 1'b0;
        fifo_flush      = 1'b0;
        fifo_push_data  = entry_t'($urandom);
      end else begin
        // Vary the fill level in phases
        push_bias       = ((i / 500) % 3 == 0) ? 80 : ((i / 500) % 3 == 1) ? 20 : 50;
        fifo_push_valid = ($urandom_range(99) < push_bias);
        fifo_pop_ready  = ($urandom_range(99) >= push_bias);
        fifo_flush      = ($urandom_range(999) == 0);
        fifo_push_data  = entry_t'($urandom);
      end
      #1;

      // Compare outputs with the model
      checks++;
      if (fifo_count != FifoCountW'(model.size()) ||
          fifo_push_ready != (model.size() < FifoDepth) ||
          fifo_pop_valid != (model.size() > 0) ||
          (fifo_pop_valid && fifo_pop_data != model[0])) begin
        errors++;
        if (errors < 10) begin
          $display("[%0d] fifo: count %0d ready %0b valid %0b data %h, model size %0d head %h",
                   cycle, fifo_count, fifo_push_ready, fifo_pop_valid, fifo_pop_data, model.size(),
                   (model.size() > 0) ? model[0] : entry_t'('0));
        end
      end

      // Update the model with this cycle's transfers
      if (fifo_flush) begin
        model.delete();
      end else begin
        if (fifo_pop_valid && fifo_pop_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (fifo_push_valid && fifo_push_ready) begin
          model.push_back(fifo_push_data);
          pushes++;
        end
      end
      next_cycle();
    end
    fifo_push_valid = 1'b0;
    fifo_pop_ready  = 1'b0;
    $display("[%0d] fifo: %0d pushes, %0d pops", cycle, pushes, pops);
    report("fifo", checks, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Round-robin arbiter
  // ---------------------------------------------------------------------------
  localparam int unsigned ArbN = 5;

  logic [ArbN-1:0] arb_req;
  logic            arb_advance;
  logic [ArbN-1:0] arb_grant;
  logic            arb_grant_valid;

  sfl_rr_arb #(
    .N(ArbN)
  ) u_rr_arb (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .req_i        (arb_req),
    .advance_i    (arb_advance),
    .grant_o      (arb_grant),
    .grant_valid_o(arb_grant_valid)
  );

  task automatic test_rr_arb();
    int unsigned checks = 0;
    int unsigned errors = 0;
    int unsigned pointer = 0;
    int unsigned winner;
    logic [ArbN-1:0] expected;
    int unsigned taken[ArbN];

    arb_req     = '0;
    arb_advance = 1'b0;
    wait (rst_n);
    next_cycle();

    for (int unsigned i = 0; i < Cycles; i++) begin
      arb_req = ArbN'($urandom);
      if ((i / 1000) % 2 == 1) begin
        arb_req = '1;
      end

      // Find the first requester at or after the pointer
      expected = '0;
      for (int unsigned k = 0; k < ArbN; k++) begin
        winner = (pointer + k) % ArbN;
        if (arb_req[winner]) begin
          expected[winner] = 1'b1;
          break;
        end
      end
      arb_advance = (expected != '0) && ($urandom_range(3) != 0);
      #1;

      checks++;
      if (arb_grant != expected || arb_grant_valid != (arb_req != '0)) begin
        errors++;
        if (errors < 10) begin
          $display("[%0d] rr_arb: req %b grant %b, expected %b", cycle, arb_req, arb_grant,
                   expected);
        end
      end

      // Rotate past the taken grant
      if (arb_advance) begin
        for (int unsigned k = 0; k < ArbN; k++) begin
          if (expected[k]) begin
            pointer = (k + 1) % ArbN;
            taken[k]++;
          end
        end
      end
      next_cycle();
    end
    arb_req     = '0;
    arb_advance = 1'b0;

    // Every requester must have been served under full load
    for (int unsigned k = 0; k < ArbN; k++) begin
      checks++;
      if (taken[k] == 0) begin
        errors++;
        $display("[%0d] rr_arb: requester %0d never served", cycle, k);
      end
    end
    report("rr_arb", checks, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Oldest picker
  // ---------------------------------------------------------------------------
  localparam int unsigned PickN = 6;

  logic [PickN-1:0]            pick_req;
  logic [PickN-1:0][PickN-1:0] pick_older;
  logic [PickN-1:0]            pick_grant;
  logic                        pick_grant_valid;

  sfl_oldest_pick #(
    .N(PickN)
  ) u_oldest_pick (
    .req_i        (pick_req),
    .older_i      (pick_older),
    .grant_o      (pick_grant),
    .grant_valid_o(pick_grant_valid)
  );

  task automatic test_oldest_pick();
    int unsigned checks = 0;
    int unsigned errors = 0;
    int unsigned age[PickN];
    int unsigned oldest;
    logic [PickN-1:0] expected;

    pick_req   = '0;
    pick_older = '0;
    wait (rst_n);
    next_cycle();

    for (int unsigned i = 0; i < Cycles / 4; i++) begin
      // Draw distinct ages by shuffling the entry order
      for (int unsigned k = 0; k < PickN; k++) begin
        age[k] = k;
      end
      for (int unsigned k = PickN - 1; k > 0; k--) begin
        int unsigned j = $urandom_range(k);
        int unsigned t = age[k];
        age[k] = age[j];
        age[j] = t;
      end
      for (int unsigned a = 0; a < PickN; a++) begin
        for (int unsigned b = 0; b < PickN; b++) begin
          pick_older[a][b] = (age[a] < age[b]);
        end
      end
      pick_req = PickN'($urandom);

      expected = '0;
      oldest   = PickN;
      for (int unsigned k = 0; k < PickN; k++) begin
        if (pick_req[k] && (oldest == PickN || age[k] < age[oldest])) begin
          oldest = k;
        end
      end
      if (oldest < PickN) begin
        expected[oldest] = 1'b1;
      end
      #1;

      checks++;
      if (pick_grant != expected || pick_grant_valid != (pick_req != '0)) begin
        errors++;
        if (errors < 10) begin
          $display("[%0d] oldest_pick: req %b grant %b, expected %b", cycle, pick_req, pick_grant,
                   expected);
        end
      end
      next_cycle();
    end
    pick_req = '0;
    report("oldest_pick", checks, errors);
  endtask

  // ---------------------------------------------------------------------------
  // One-port RAM wrappers: flops and a 2 x 2 tile of macros
  // ---------------------------------------------------------------------------
  localparam int unsigned RamSmallDepth = 32;
  localparam int unsigned RamSmallWidth = 16;
  localparam int unsigned RamBigDepth = 512;
  localparam int unsigned RamBigWidth = 100;

  logic                             ram_small_ce;
  logic                             ram_small_we;
  logic [$clog2(RamSmallDepth)-1:0] ram_small_addr;
  logic [        RamSmallWidth-1:0] ram_small_wdata;
  logic [        RamSmallWidth-1:0] ram_small_rdata;

  logic                             ram_big_ce;
  logic                             ram_big_we;
  logic [  $clog2(RamBigDepth)-1:0] ram_big_addr;
  logic [          RamBigWidth-1:0] ram_big_wdata;
  logic [          RamBigWidth-1:0] ram_big_rdata;

  sfl_ram_1p #(
    .DEPTH(RamSmallDepth),
    .WIDTH(RamSmallWidth)
  ) u_ram_small (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .ce_i   (ram_small_ce),
    .we_i   (ram_small_we),
    .addr_i (ram_small_addr),
    .wdata_i(ram_small_wdata),
    .rdata_o(ram_small_rdata)
  );

  sfl_ram_1p #(
    .DEPTH(RamBigDepth),
    .WIDTH(RamBigWidth)
  ) u_ram_big (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .ce_i   (ram_big_ce),
    .we_i   (ram_big_we),
    .addr_i (ram_big_addr),
    .wdata_i(ram_big_wdata),
    .rdata_o(ram_big_rdata)
  );

  // Random single-port traffic against a reference array of written rows
  task automatic test_ram_1p(input bit big);
    int unsigned         checks = 0;
    int unsigned         errors = 0;
    int unsigned         depth = big ? RamBigDepth : RamSmallDepth;
    int unsigned         width = big ? RamBigWidth : RamSmallWidth;
    logic        [127:0] model                                         [int unsigned];
    logic        [127:0] mask;
    logic        [127:0] expected;
    logic        [127:0] wdata;
    logic        [127:0] rdata;
    bit                  read_pending = 1'b0;
    bit                  ce;
    bit                  we;
    int unsigned         addr;
    int unsigned         reads = 0;
    int unsigned         writes = 0;
    string               name = big ? "ram_1p macros" : "ram_1p flops";

    mask = (128'(1) << width) - 1;
    ram_small_ce = 1'b0;
    ram_big_ce = 1'b0;
    wait (rst_n);
    next_cycle();

    for (int unsigned i = 0; i < Cycles; i++) begin
      ce    = ($urandom_range(3) != 0);
      we    = (i < depth) || ($urandom_range(2) == 0);
      addr  = (i < depth) ? i : $urandom_range(depth - 1);
      wdata = {$urandom, $urandom, $urandom, $urandom} & mask;
      if (big) begin
        ram_big_ce    = ce;
        ram_big_we    = we;
        ram_big_addr  = addr[$clog2(RamBigDepth)-1:0];
        ram_big_wdata = wdata[RamBigWidth-1:0];
      end else begin
        ram_small_ce    = ce;
        ram_small_we    = we;
        ram_small_addr  = addr[$clog2(RamSmallDepth)-1:0];
        ram_small_wdata = wdata[RamSmallWidth-1:0];
      end
      #1;

      // Check the read of the previous cycle
      rdata = big ? 128'(ram_big_rdata) : 128'(ram_small_rdata);
      if (read_pending) begin
        checks++;
        if (rdata != expected) begin
          errors++;
          if (errors < 10) begin
            $display("[%0d] %s: read %h, expected %h", cycle, name, rdata, expected);
          end
        end
      end

      // Update the model
      read_pending = 1'b0;
      if (ce && we) begin
        model[addr] = wdata;
        writes++;
      end else if (ce && model.exists(addr)) begin
        read_pending = 1'b1;
        expected     = model[addr];
        reads++;
      end
      next_cycle();
    end
    ram_small_ce = 1'b0;
    ram_big_ce   = 1'b0;
    $display("[%0d] %s: %0d writes, %0d reads", cycle, name, writes, reads);
    report(name, checks, errors);
  endtask

  // ---------------------------------------------------------------------------
  // 1R1W register-file wrappers: flops, 64-row macros and 128-row macros
  // ---------------------------------------------------------------------------
  localparam int unsigned RfCount = 3;
  localparam int unsigned RfDepth[RfCount] = '{16, 64, 256};
  localparam int unsigned RfWidth[RfCount] = '{8, 128, 72};
  localparam int unsigned RfMaxWidth = 128;
  localparam int unsigned RfMaxAddrW = 8;

  logic [RfCount-1:0]                 rf_re;
  logic [RfCount-1:0][RfMaxAddrW-1:0] rf_raddr;
  logic [RfCount-1:0][RfMaxWidth-1:0] rf_rdata;
  logic [RfCount-1:0]                 rf_we;
  logic [RfCount-1:0][RfMaxAddrW-1:0] rf_waddr;
  logic [RfCount-1:0][RfMaxWidth-1:0] rf_wdata;
  logic [RfCount-1:0][RfMaxWidth-1:0] rf_wmask;

  for (genvar g = 0; g < RfCount; g++) begin : g_rf
    localparam int unsigned Depth = RfDepth[g];
    localparam int unsigned Width = RfWidth[g];
    localparam int unsigned AddrW = $clog2(Depth);
    logic [Width-1:0] rdata;

    sfl_rf_1r1w #(
      .DEPTH(Depth),
      .WIDTH(Width)
    ) u_rf (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .re_i   (rf_re[g]),
      .raddr_i(rf_raddr[g][AddrW-1:0]),
      .rdata_o(rdata),
      .we_i   (rf_we[g]),
      .waddr_i(rf_waddr[g][AddrW-1:0]),
      .wdata_i(rf_wdata[g][Width-1:0]),
      .wmask_i(rf_wmask[g][Width-1:0])
    );

    assign rf_rdata[g] = RfMaxWidth'(rdata);
  end

  // Random reads and masked writes, compared on the bits written so far
  task automatic test_rf(input int unsigned index);
    int unsigned                  checks = 0;
    int unsigned                  errors = 0;
    int unsigned                  depth = RfDepth[index];
    int unsigned                  width = RfWidth[index];
    logic        [RfMaxWidth-1:0] model                                             [int unsigned];
    logic        [RfMaxWidth-1:0] known                                             [int unsigned];
    logic        [RfMaxWidth-1:0] width_mask;
    logic        [RfMaxWidth-1:0] expected;
    logic        [RfMaxWidth-1:0] expected_known;
    bit                           read_pending = 1'b0;
    int unsigned                  same_row = 0;
    int unsigned                  raddr;
    int unsigned                  waddr;
    string                        name = $sformatf("rf_1r1w %0dx%0d", depth, width);

    width_mask = (RfMaxWidth'(1) << width) - 1;
    if (width == RfMaxWidth) begin
      width_mask = '1;
    end
    for (int unsigned a = 0; a < depth; a++) begin
      model[a] = '0;
      known[a] = '0;
    end
    rf_re[index] = 1'b0;
    rf_we[index] = 1'b0;
    wait (rst_n);
    next_cycle();

    for (int unsigned i = 0; i < Cycles; i++) begin
      raddr = $urandom_range(depth - 1);
      waddr = ($urandom_range(3) == 0) ? raddr : $urandom_range(depth - 1);
      rf_re[index]    = ($urandom_range(3) != 0);
      rf_we[index]    = ($urandom_range(1) == 0);
      rf_raddr[index] = RfMaxAddrW'(raddr);
      rf_waddr[index] = RfMaxAddrW'(waddr);
      for (int unsigned w = 0; w < RfMaxWidth / 32; w++) begin
        rf_wdata[index][w*32+:32] = $urandom;
        rf_wmask[index][w*32+:32] = ($urandom_range(3) == 0) ? '1 : $urandom;
      end
      rf_wdata[index] &= width_mask;
      rf_wmask[index] &= width_mask;
      #1;

      // Check the read of the previous cycle on the bits known so far
      if (read_pending) begin
        checks++;
        if (((rf_rdata[index] ^ expected) & expected_known) != '0) begin
          errors++;
          if (errors < 10) begin
            $display("[%0d] %s: read %h, expected %h under %h", cycle, name, rf_rdata[index],
                     expected, expected_known);
          end
        end
      end

      // A read of the row written on the same edge sees the old data
      read_pending = rf_re[index] && (known[raddr] != '0);
      if (rf_re[index]) begin
        expected       = model[raddr];
        expected_known = known[raddr];
        if (rf_we[index] && raddr == waddr) begin
          same_row++;
        end
      end
      if (rf_we[index]) begin
        model[waddr] = (model[waddr] & ~rf_wmask[index]) | (rf_wdata[index] & rf_wmask[index]);
        known[waddr] |= rf_wmask[index];
      end
      next_cycle();
    end
    rf_re[index] = 1'b0;
    rf_we[index] = 1'b0;
    $display("[%0d] %s: %0d reads of the row being written", cycle, name, same_row);
    report(name, checks, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Bit picks, one-hot encode and lane rotation
  // ---------------------------------------------------------------------------
  localparam int unsigned BitsN = 12;
  localparam int unsigned BitsIdxW = $clog2(BitsN);

  logic [   BitsN-1:0] bits_vec;
  logic [BitsIdxW-1:0] bits_start;
  logic [   BitsN-1:0] bits_low;
  logic [   BitsN-1:0] bits_high;
  logic [   BitsN-1:0] bits_from;
  logic                bits_low_found;
  logic                bits_high_found;
  logic                bits_from_found;
  logic [BitsIdxW-1:0] bits_index;
  logic [        63:0] rotate_in;
  logic [         2:0] rotate_shift;
  logic [        63:0] rotate_out;

  sfl_bit_pick #(
    .N      (BitsN),
    .HIGHEST(1'b0)
  ) u_pick_low (
    .vec_i   (bits_vec),
    .onehot_o(bits_low),
    .found_o (bits_low_found)
  );

  sfl_bit_pick #(
    .N      (BitsN),
    .HIGHEST(1'b1)
  ) u_pick_high (
    .vec_i   (bits_vec),
    .onehot_o(bits_high),
    .found_o (bits_high_found)
  );

  sfl_bit_pick_from #(
    .N(BitsN)
  ) u_pick_from (
    .vec_i   (bits_vec),
    .start_i (bits_start),
    .onehot_o(bits_from),
    .found_o (bits_from_found)
  );

  sfl_onehot_encode #(
    .N(BitsN)
  ) u_encode (
    .onehot_i(bits_from),
    .index_o (bits_index)
  );

  sfl_lane_rotate #(
    .LANES (8),
    .LANE_W(8)
  ) u_rotate (
    .data_i (rotate_in),
    .shift_i(rotate_shift),
    .data_o (rotate_out)
  );

  task automatic test_bits();
    int unsigned checks = 0;
    int unsigned errors = 0;
    int          low;
    int          high;
    int          from;
    logic [63:0] rotated;

    bits_vec     = '0;
    bits_start   = '0;
    rotate_in    = '0;
    rotate_shift = '0;
    wait (rst_n);
    next_cycle();

    for (int unsigned i = 0; i < Cycles / 4; i++) begin
      // Draw sparse and dense vectors and a start inside the width
      bits_vec     = BitsN'($urandom) & ((i % 3 == 0) ? BitsN'($urandom) : '1);
      bits_start   = BitsIdxW'($urandom_range(BitsN - 1));
      rotate_in    = {$urandom, $urandom};
      rotate_shift = 3'($urandom);
      #1;

      // Work out the expected picks one bit at a time
      low  = -1;
      high = -1;
      from = -1;
      for (int k = 0; k < BitsN; k++) begin
        if (bits_vec[k] && low < 0) low = k;
        if (bits_vec[k]) high = k;
        if (bits_vec[k] && k >= int'(bits_start) && from < 0) from = k;
      end
      if (from < 0) from = low;
      rotated = '0;
      for (int lane = 0; lane < 8; lane++) begin
        rotated[((lane+rotate_shift)%8)*8+:8] = rotate_in[lane*8+:8];
      end

      checks++;
      if ((bits_low != ((low < 0) ? '0 : BitsN'(1) << low)) ||
          (bits_high != ((high < 0) ? '0 : BitsN'(1) << high)) ||
          (bits_from != ((from < 0) ? '0 : BitsN'(1) << from)) ||
          (bits_low_found != (low >= 0)) || (bits_high_found != (high >= 0)) ||
          (bits_from_found != (from >= 0)) ||
          ((from >= 0) && (bits_index != BitsIdxW'(from))) || (rotate_out != rotated)) begin
        errors++;
        if (errors < 10) begin
          $display("[%0d] bits: vec %b start %0d low %b high %b from %b index %0d, rotate %h by %0d gave %h",
                   cycle, bits_vec, bits_start, bits_low, bits_high, bits_from, bits_index,
                   rotate_in, rotate_shift, rotate_out);
        end
      end
      next_cycle();
    end
    bits_vec = '0;
    report("bits", checks, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
      void'($urandom(seed));
    end
    rst_n      = 1'b0;
    fifo_rst_n = 1'b0;
    $display("[%0d] reset", cycle);
    repeat (4) next_cycle();
    rst_n      = 1'b1;
    fifo_rst_n = 1'b1;

    fork
      test_fifo();
      test_rr_arb();
      test_oldest_pick();
      test_bits();
      test_ram_1p(1'b0);
      test_ram_1p(1'b1);
      test_rf(0);
      test_rf(1);
      test_rf(2);
    join

    if (groups_failed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $display("%0d passed, %0d failed", groups_passed, groups_failed);
    $finish;
  end

endmodule
