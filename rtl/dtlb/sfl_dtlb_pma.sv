// Physical memory attribute check
module sfl_dtlb_pma
  import sfl_pkg::*;
(
  input  pma_region_t [PMA_REGIONS-1:0] pma_i,
  input  ppn_t                          page_i,
  output access_allow_t                 allow_o,
  output logic                          cacheable_o
);

  logic [PMA_REGIONS-1:0] hit;
  logic [PMA_REGIONS-1:0] readable;
  logic [PMA_REGIONS-1:0] writable;
  logic [PMA_REGIONS-1:0] atomic;

  // Find the regions holding the page. Require cacheable everywhere because
  // the L2 port moves only whole lines.
  for (genvar region = 0; region < PMA_REGIONS; region++) begin : g_region
    assign hit[region] = pma_i[region].valid && pma_i[region].cacheable &&
                         ((page_i & pma_i[region].mask) == pma_i[region].base);
    assign readable[region] = hit[region] && pma_i[region].readable;
    assign writable[region] = hit[region] && pma_i[region].writable;
    assign atomic[region] = pma_i[region].atomic;
  end

  // Grant each access kind when one region allows all that it needs
  assign allow_o[ACC_LOAD] = |readable;
  assign allow_o[ACC_LR] = |(readable & atomic);
  assign allow_o[ACC_STORE] = |writable;
  assign allow_o[ACC_SC] = |(writable & atomic);
  assign allow_o[ACC_AMO] = |(writable & atomic);
  assign cacheable_o = |hit;

endmodule
