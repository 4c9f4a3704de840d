// Physical memory protection check
module sfl_dtlb_pmp
  import sfl_pkg::*;
(
  input  pmp_cfg_t  [PMP_ENTRIES-1:0] pmp_cfg_i,
  input  pmp_addr_t [PMP_ENTRIES-1:0] pmp_addr_i,
  input  priv_e                       priv_i,
  input  ppn_t                        page_i,
  output logic                        read_o,
  output logic                        write_o
);

  // Granularity of 4 KiB: pmpaddr bits below this one never take part
  localparam int unsigned GRAIN_LSB = PAGE_OFF_W - 2;

  ppn_t [PMP_ENTRIES-1:0] bound;
  ppn_t [PMP_ENTRIES-1:0] care;
  logic [PMP_ENTRIES-1:0] at_or_above;
  logic [PMP_ENTRIES-1:0] match;

  for (genvar entry = 0; entry < PMP_ENTRIES; entry++) begin : g_entry
    pmp_addr_t napot;
    pmp_addr_t napot_care;
    logic      unused_care;

    assign bound[entry] = pmp_addr_i[entry][PA_W-3:GRAIN_LSB];

    // Read the bits below the granule as ones, so the smallest NAPOT region is one page
    assign napot = pmp_addr_i[entry] | pmp_addr_t'((1 << (GRAIN_LSB - 1)) - 1);
    assign napot_care = ~(napot ^ (napot + pmp_addr_t'(1)));
    assign care[entry] = napot_care[PA_W-3:GRAIN_LSB];
    assign unused_care = ^napot_care[GRAIN_LSB-1:0];

    assign at_or_above[entry] = (page_i >= bound[entry]);

    always_comb begin
      unique case (pmp_cfg_i[entry].match_mode)
        PMP_TOR: begin
          if (entry == 0) begin
            match[entry] = !at_or_above[entry];
          end else begin
            match[entry] = at_or_above[(entry+PMP_ENTRIES-1)%PMP_ENTRIES] && !at_or_above[entry];
          end
        end
        PMP_NA4:   match[entry] = (page_i == bound[entry]);
        PMP_NAPOT: match[entry] = ((page_i ^ bound[entry]) & care[entry]) == '0;
        default:   match[entry] = 1'b0;
      endcase
    end
  end

  // Let the lowest-numbered matching entry decide
  always_comb begin
    // An S or U access that matches no entry fails, because entries are implemented
    read_o  = (priv_i == PRIV_M);
    write_o = (priv_i == PRIV_M);
    for (int entry = PMP_ENTRIES - 1; entry >= 0; entry--) begin
      if (match[entry]) begin
        if ((priv_i == PRIV_M) && !pmp_cfg_i[entry].lock) begin
          read_o  = 1'b1;
          write_o = 1'b1;
        end else begin
          read_o  = pmp_cfg_i[entry].r;
          write_o = pmp_cfg_i[entry].w;
        end
      end
    end
  end

  // Execute permission and reserved bits play no part in data accesses
  logic unused_cfg;
  always_comb begin
    unused_cfg = 1'b0;
    for (int entry = 0; entry < PMP_ENTRIES; entry++) begin
      unused_cfg ^= pmp_cfg_i[entry].x ^ (^pmp_cfg_i[entry].reserved) ^
          (^pmp_addr_i[entry][GRAIN_LSB-1:0]);
    end
  end

endmodule
