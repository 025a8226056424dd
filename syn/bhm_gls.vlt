`verilator_config

// gate netlists, each translated and compiled on its own
hier_block -module "bhm_mem_slice*"
hier_block -module "bhm_err"
hier_block -module "bhm_csr"
