package lpt_est_fill_formal_pkg;

  import lpt_pkg::*;

  // one index of two constituents, so two price rows, and two slots
  localparam cfg_t TwoRowCfg = '{
    NumIndices: 1,
    NumConstituents: 2,
    NumSlots: 2,
    NumOrderEntries: ReducedCfg.NumOrderEntries,
    NumContracts: ReducedCfg.NumContracts,
    NumRespEntries: ReducedCfg.NumRespEntries,
    NumRespGroups: ReducedCfg.NumRespGroups
  };

endpackage
