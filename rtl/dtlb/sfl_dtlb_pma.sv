// Physical memory attribute check
module sfl_dtlb_pma
  import sfl_pkg::*;
(
  input  pma_region_t [  PMA_REGIONS-1:0] pma_i,
  input  logic        [PA_W-1:PAGE_OFF_W] page_i,
  input  logic                            need_read_i,
  input  logic                            need_write_i,
  input  logic                            need_atomic_i,
  output logic                            allow_o,
  output logic                            cacheable_o
);

  logic [PMA_REGIONS-1:0] hit;
  logic [PMA_REGIONS-1:0] permits;
  logic [PMA_REGIONS-1:0] hit_cacheable;

  // Find the regions holding the page
  for (genvar region = 0; region < PMA_REGIONS; region++) begin : g_region
    assign hit[region] = pma_i[region].valid &&
                         ((page_i & pma_i[region].mask) == pma_i[region].base);

    // Require cacheable everywhere because the L2 port moves only whole lines
    assign permits[region] = hit[region] && pma_i[region].cacheable &&
                             (!need_read_i || pma_i[region].readable) &&
                             (!need_write_i || pma_i[region].writable) &&
                             (!need_atomic_i || pma_i[region].atomic);
    assign hit_cacheable[region] = hit[region] && pma_i[region].cacheable;
  end

  assign allow_o = |permits;
  assign cacheable_o = |hit_cacheable;

endmodule
