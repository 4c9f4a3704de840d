// PMP and PMA result of one page
module sfl_dtlb_phys
  import sfl_pkg::*;
(
  input  pmp_cfg_t      [PMP_ENTRIES-1:0] pmp_cfg_i,
  input  pmp_addr_t     [PMP_ENTRIES-1:0] pmp_addr_i,
  input  pma_region_t   [PMA_REGIONS-1:0] pma_i,
  input  priv_e                           priv_i,
  input  ppn_t                            page_i,
  output access_allow_t                   allow_o,
  output logic                            cacheable_o
);

  logic          pmp_read;
  logic          pmp_write;
  access_allow_t pma_allow;

  sfl_dtlb_pmp u_pmp (
    .pmp_cfg_i (pmp_cfg_i),
    .pmp_addr_i(pmp_addr_i),
    .priv_i    (priv_i),
    .page_i    (page_i),
    .read_o    (pmp_read),
    .write_o   (pmp_write)
  );

  sfl_dtlb_pma u_pma (
    .pma_i      (pma_i),
    .page_i     (page_i),
    .allow_o    (pma_allow),
    .cacheable_o(cacheable_o)
  );

  // PMP asks an AMO for read and write, LR for read and SC for write
  assign allow_o[ACC_LOAD] = pmp_read && pma_allow[ACC_LOAD];
  assign allow_o[ACC_LR] = pmp_read && pma_allow[ACC_LR];
  assign allow_o[ACC_STORE] = pmp_write && pma_allow[ACC_STORE];
  assign allow_o[ACC_SC] = pmp_write && pma_allow[ACC_SC];
  assign allow_o[ACC_AMO] = pmp_read && pmp_write && pma_allow[ACC_AMO];

endmodule
