// PMP and PMA boundary search across a superpage
module sfl_dtlb_span
  import sfl_pkg::*;
(
  input  pmp_cfg_t    [PMP_ENTRIES-1:0] pmp_cfg_i,
  input  pmp_addr_t   [PMP_ENTRIES-1:0] pmp_addr_i,
  input  pma_region_t [PMA_REGIONS-1:0] pma_i,
  input  ppn_t                          page_i,
  input  page_level_e                   level_i,
  output logic                          uniform_o
);

  localparam int unsigned GRAIN_LSB = PAGE_OFF_W - 2;

  ppn_t                   inner;
  logic [PMP_ENTRIES-1:0] pmp_split;
  logic [PMA_REGIONS-1:0] pma_split;

  // Mark the page-number bits that vary inside the leaf
  always_comb begin
    inner = '0;
    for (int level = 1; level < LEVELS; level++) begin
      if (level <= int'(level_i)) begin
        inner[(level-1)*LEVEL_BITS+:LEVEL_BITS] = '1;
      end
    end
  end

  // A TOR bound splits the leaf when it falls strictly inside it
  function automatic logic inside_leaf(ppn_t bound, ppn_t page, ppn_t inner_bits);
    return (((bound ^ page) & ~inner_bits) == '0) && ((bound & inner_bits) != '0);
  endfunction

  for (genvar entry = 0; entry < PMP_ENTRIES; entry++) begin : g_pmp
    ppn_t      bound;
    ppn_t      below;
    ppn_t      care;
    pmp_addr_t napot;
    pmp_addr_t napot_care;
    logic      unused_care;

    assign bound = pmp_addr_i[entry][PA_W-3:GRAIN_LSB];
    if (entry == 0) begin : g_first
      assign below = '0;
    end else begin : g_rest
      assign below = pmp_addr_i[entry-1][PA_W-3:GRAIN_LSB];
    end

    assign napot = pmp_addr_i[entry] | pmp_addr_t'((1 << (GRAIN_LSB - 1)) - 1);
    assign napot_care = ~(napot ^ (napot + pmp_addr_t'(1)));
    assign care = napot_care[PA_W-3:GRAIN_LSB];
    assign unused_care = ^napot_care[GRAIN_LSB-1:0];

    // A NAPOT or NA4 region splits the leaf when it is smaller and lies inside
    always_comb begin
      unique case (pmp_cfg_i[entry].match_mode)
        PMP_TOR: pmp_split[entry] = inside_leaf(bound, page_i, inner) ||
                                    inside_leaf(below, page_i, inner);
        PMP_NA4: pmp_split[entry] = (inner != '0) && (((bound ^ page_i) & ~inner) == '0);
        PMP_NAPOT: begin
          pmp_split[entry] = ((care & inner) != '0) && (((bound ^ page_i) & care & ~inner) == '0);
        end
        default: pmp_split[entry] = 1'b0;
      endcase
    end
  end

  for (genvar region = 0; region < PMA_REGIONS; region++) begin : g_pma
    assign pma_split[region] = pma_i[region].valid && ((pma_i[region].mask & inner) != '0) &&
        ((((page_i ^ pma_i[region].base) & pma_i[region].mask) & ~inner) == '0);
  end

  assign uniform_o = (pmp_split == '0) && (pma_split == '0);

  // Permissions and attributes do not move a boundary
  logic unused_fields;
  always_comb begin
    unused_fields = 1'b0;
    for (int entry = 0; entry < PMP_ENTRIES; entry++) begin
      unused_fields ^= pmp_cfg_i[entry].lock ^ pmp_cfg_i[entry].x ^ pmp_cfg_i[entry].w ^
          pmp_cfg_i[entry].r ^ (^pmp_cfg_i[entry].reserved) ^ (^pmp_addr_i[entry][GRAIN_LSB-1:0]);
    end
    for (int region = 0; region < PMA_REGIONS; region++) begin
      unused_fields ^= pma_i[region].readable ^ pma_i[region].writable ^
          pma_i[region].cacheable ^ pma_i[region].atomic;
    end
  end

endmodule
