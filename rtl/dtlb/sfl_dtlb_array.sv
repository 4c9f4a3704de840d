// DTLB entry array
module sfl_dtlb_array
  import sfl_pkg::*;
#(
  parameter int unsigned PORTS = 3
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic       [PORTS-1:0] lookup_valid_i,
  input  vpn_t       [PORTS-1:0] lookup_vpn_i,
  input  asid_t                  lookup_asid_i,
  output logic       [PORTS-1:0] hit_o,
  output tlb_entry_t [PORTS-1:0] entry_o,
  input  logic                   write_i,
  input  tlb_entry_t             write_entry_i,
  input  logic                   flush_i,
  input  logic                   drop_faults_i,
  input  logic                   sfence_i,
  input  sfence_t                sfence_req_i
);

  `include "sfl_assert.svh"

  localparam int unsigned ENTRIES = DTLB_ENTRIES;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  typedef logic [ENTRIES-1:0] entry_vec_t;

  // Compare two page numbers above the given page size
  function automatic logic vpn_match(vpn_t a, vpn_t b, page_level_e size);
    logic same;
    same = 1'b1;
    for (int level = 0; level < LEVELS; level++) begin
      if ((level >= int'(size)) && (a[level*LEVEL_BITS+:LEVEL_BITS] != b[level*LEVEL_BITS+:LEVEL_BITS])) begin
        same = 1'b0;
      end
    end
    return same;
  endfunction

  function automatic page_level_e larger(page_level_e a, page_level_e b);
    return (a > b) ? a : b;
  endfunction

  entry_vec_t                     valid_q;
  entry_vec_t                     valid_d;
  entry_vec_t                     used_q;
  entry_vec_t                     used_d;
  tlb_entry_t [  ENTRIES-1:0]     entry_q;
  entry_vec_t [    PORTS-1:0]     hit;
  entry_vec_t                     any_hit;
  entry_vec_t                     fenced;
  entry_vec_t                     overlap;
  entry_vec_t                     faulty;
  logic       [  INDEX_W-1:0]     victim;
  vpn_t                           fence_vpn;

  assign fence_vpn = sfence_req_i.vaddr[PAGE_OFF_W+:VPN_W];

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
      assign hit[port][entry] = valid_q[entry] &&
          vpn_match(entry_q[entry].vpn, lookup_vpn_i[port], entry_q[entry].size) &&
          (entry_q[entry].is_global || (entry_q[entry].asid == lookup_asid_i));
    end

    // Select the matching entry; at most one can match
    always_comb begin
      entry_o[port] = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        entry_o[port] |= entry_q[entry] & {$bits(tlb_entry_t){hit[port][entry]}};
      end
    end

    assign hit_o[port] = |hit[port];
  end

  always_comb begin
    any_hit = '0;
    for (int port = 0; port < PORTS; port++) begin
      any_hit |= hit[port] & {ENTRIES{lookup_valid_i[port]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Invalidation and replacement
  // ---------------------------------------------------------------------------

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_inval
    // Match a fence at the leaf size, so every piece of a split superpage goes
    assign fenced[entry] = valid_q[entry] &&
        (!sfence_req_i.by_addr || vpn_match(entry_q[entry].vpn, fence_vpn, entry_q[entry].leaf_size)) &&
        (!sfence_req_i.by_asid ||
         (!entry_q[entry].is_global && (entry_q[entry].asid == sfence_req_i.asid)));

    // Remove an entry that could match an access together with the new one
    assign overlap[entry] = valid_q[entry] &&
        vpn_match(entry_q[entry].vpn, write_entry_i.vpn,
                  larger(entry_q[entry].size, write_entry_i.size)) &&
        (entry_q[entry].is_global || write_entry_i.is_global ||
         (entry_q[entry].asid == write_entry_i.asid));

    assign faulty[entry] = valid_q[entry] && (entry_q[entry].fault != TLB_FAULT_NONE);
  end

  // Take the first free entry, else the first not used since the last sweep
  always_comb begin
    victim = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (!used_q[entry]) begin
        victim = INDEX_W'(entry);
      end
    end
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        victim = INDEX_W'(entry);
      end
    end
  end

  always_comb begin
    valid_d = valid_q;
    if (flush_i) begin
      valid_d = '0;
    end
    if (sfence_i) begin
      valid_d &= ~fenced;
    end
    if (drop_faults_i) begin
      valid_d &= ~faulty;
    end
    if (write_i) begin
      valid_d &= ~overlap;
      valid_d[victim] = 1'b1;
    end
  end

  // Mark used entries, and start a new sweep once every entry is marked
  always_comb begin
    used_d = used_q | any_hit;
    if (write_i) begin
      used_d[victim] = 1'b1;
    end
    used_d &= valid_d;
    if (&(used_d | ~valid_d) && (valid_d != '0)) begin
      used_d = '0;
      if (write_i) begin
        used_d[victim] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      used_q  <= '0;
    end else begin
      valid_q <= valid_d;
      used_q  <= used_d;
    end
  end

  // Entry payload, guarded by valid_q
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      entry_q[victim] <= write_entry_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < PORTS; port++) begin : g_checks
    `SFL_ASSERT_ONEHOT0(a_one_hit, hit[port])
  end

  `SFL_ASSERT(a_no_write_in_flush, !(write_i && (flush_i || sfence_i)))

endmodule
