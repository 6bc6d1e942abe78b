package lpt_risk_gate_formal_pkg;

  import lpt_pkg::*;

  // the reduced build with an order table of two entries
  localparam cfg_t SmallTableCfg = '{
    NumIndices: ReducedCfg.NumIndices,
    NumConstituents: ReducedCfg.NumConstituents,
    NumSlots: ReducedCfg.NumSlots,
    NumOrderEntries: 2,
    NumContracts: ReducedCfg.NumContracts,
    NumRespEntries: ReducedCfg.NumRespEntries,
    NumRespGroups: ReducedCfg.NumRespGroups
  };

endpackage
