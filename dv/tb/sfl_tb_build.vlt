// Build settings of the LSU benches
`verilator_config

// Keep the LSU a module of its own, so that the four instances of the
// multi-hart bench share one compiled model instead of four inlined copies
no_inline -module "sfl_lsu"
