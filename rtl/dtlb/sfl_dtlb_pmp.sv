// Physical memory protection check
module sfl_dtlb_pmp
  import sfl_pkg::*;
(
  input  pmp_cfg_t   [  PMP_ENTRIES-1:0] pmp_cfg_i,
  input  pmp_addr_t  [  PMP_ENTRIES-1:0] pmp_addr_i,
  input  priv_e                          priv_i,
  input  logic       [PA_W-1:WORD_OFF_W] word_i,
  input  byte_mask_t                     mask_i,
  input  logic                           need_read_i,
  input  logic                           need_write_i,
  output logic                           allow_o
);

  localparam int unsigned GRANULE_BYTES = 4;
  localparam int unsigned GRANULES = WORD_BYTES / GRANULE_BYTES;

  pmp_addr_t [   GRANULES-1:0]               granule_addr;
  logic      [   GRANULES-1:0]               touched;
  pmp_addr_t [PMP_ENTRIES-1:0]               napot_care;
  logic      [PMP_ENTRIES-1:0][GRANULES-1:0] at_or_above;
  logic      [PMP_ENTRIES-1:0][GRANULES-1:0] in_range;
  logic      [PMP_ENTRIES-1:0]               match_any;
  logic      [PMP_ENTRIES-1:0]               match_all;

  // Split the word into its two 4-byte granules
  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_granule
    assign granule_addr[granule] = {word_i, 1'(granule)};
    assign touched[granule] = |mask_i[granule*GRANULE_BYTES+:GRANULE_BYTES];
  end

  // Match every entry against both granules
  for (genvar entry = 0; entry < PMP_ENTRIES; entry++) begin : g_entry
    // Trailing ones of a NAPOT address mark the bits that do not take part
    assign napot_care[entry] = ~(pmp_addr_i[entry] ^ (pmp_addr_i[entry] + pmp_addr_t'(1)));

    for (genvar granule = 0; granule < GRANULES; granule++) begin : g_granule
      logic below_top;
      logic above_bottom;

      assign at_or_above[entry][granule] = (granule_addr[granule] >= pmp_addr_i[entry]);
      assign below_top = !at_or_above[entry][granule];
      if (entry == 0) begin : g_first
        assign above_bottom = 1'b1;
      end else begin : g_rest
        assign above_bottom = at_or_above[entry-1][granule];
      end

      always_comb begin
        unique case (pmp_cfg_i[entry].match_mode)
          PMP_TOR: in_range[entry][granule] = above_bottom && below_top;
          PMP_NA4: in_range[entry][granule] = (granule_addr[granule] == pmp_addr_i[entry]);
          PMP_NAPOT: begin
            in_range[entry][granule] =
                ((granule_addr[granule] ^ pmp_addr_i[entry]) & napot_care[entry]) == '0;
          end
          default: in_range[entry][granule] = 1'b0;
        endcase
      end
    end

    assign match_any[entry] = |(in_range[entry] & touched);
    assign match_all[entry] = &(in_range[entry] | ~touched);
  end

  // Let the lowest-numbered matching entry decide
  always_comb begin
    // An S or U access that matches no entry fails, because entries are implemented
    allow_o = (priv_i == PRIV_M);
    for (int entry = PMP_ENTRIES - 1; entry >= 0; entry--) begin
      if (match_any[entry]) begin
        if (!match_all[entry]) begin
          allow_o = 1'b0;
        end else if ((priv_i == PRIV_M) && !pmp_cfg_i[entry].lock) begin
          allow_o = 1'b1;
        end else begin
          allow_o = (!need_read_i || pmp_cfg_i[entry].r) && (!need_write_i || pmp_cfg_i[entry].w);
        end
      end
    end
  end

  // Execute permission and reserved bits play no part in data accesses
  logic unused_cfg;
  always_comb begin
    unused_cfg = 1'b0;
    for (int entry = 0; entry < PMP_ENTRIES; entry++) begin
      unused_cfg ^= pmp_cfg_i[entry].x ^ (^pmp_cfg_i[entry].reserved);
    end
  end

endmodule
