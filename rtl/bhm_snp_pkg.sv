package bhm_snp_pkg;

  import bhm_pkg::*;

  // one decoded result on its way to the tracker
  typedef struct packed {
    trk_idx_t trk;
    snp_res_e kind;
    logic     err;
  } res_t;

endpackage
