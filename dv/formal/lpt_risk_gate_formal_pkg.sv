package lpt_risk_gate_formal_pkg;

  import lpt_pkg::*;

  // the reduced build with an order table of two entries and a response
  // queue of two entries and two frame groups
  localparam cfg_t SmallTableCfg = '{
    NumIndices: ReducedCfg.NumIndices,
    NumConstituents: ReducedCfg.NumConstituents,
    NumSlots: ReducedCfg.NumSlots,
    NumOrderEntries: 2,
    NumContracts: ReducedCfg.NumContracts,
    NumRespEntries: 2,
    NumRespGroups: 2
  };

  // the same with the shipped order table of 64 entries
  localparam cfg_t FullTableCfg = '{
    NumIndices: ReducedCfg.NumIndices,
    NumConstituents: ReducedCfg.NumConstituents,
    NumSlots: ReducedCfg.NumSlots,
    NumOrderEntries: ReducedCfg.NumOrderEntries,
    NumContracts: ReducedCfg.NumContracts,
    NumRespEntries: 2,
    NumRespGroups: 2
  };

endpackage
