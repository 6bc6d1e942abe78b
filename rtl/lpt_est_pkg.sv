package lpt_est_pkg;

  import lpt_pkg::*;

  localparam int unsigned NumBanks = 2;
  localparam int unsigned PriceRowW = 13;
  localparam int unsigned TagW = 16;
  localparam int unsigned ProdW = DeltaW + WeightW;
  localparam int unsigned ClearAddrW = PriceRowW;

  typedef struct packed {
    logic valid;
    logic [IndexW-1:0] index;
    logic [MemberW-1:0] row;
  } member_t;

  typedef struct packed {
    logic constituent;
    logic [PriceRowW-1:0] price_row;
    member_t [MaxMemberships-1:0] member;
  } record_t;

  typedef enum logic [2:0] {
    OpFeed   = 3'd0,
    OpPrice  = 3'd1,
    OpReload = 3'd2,
    OpWeight = 3'd3,
    OpRecord = 3'd4,
    OpRead   = 3'd5,
    OpEpoch  = 3'd6
  } op_kind_e;

  // host operation offered to a lane
  typedef struct packed {
    logic valid;
    op_kind_e kind;
    logic [SlotW-1:0] slot;
    logic [31:0] value;
    logic bank;
    logic [IndexW-1:0] index;
    record_t record;
    logic [SeqW-1:0] seq;
    logic [LoadCountW-1:0] load_count;
  } op_t;

  // lane products in stage 6, one per membership and bank
  typedef struct packed {
    logic [MaxMemberships-1:0][NumBanks-1:0] enable;
    logic [MaxMemberships-1:0][IndexW-1:0] index;
    logic [MaxMemberships-1:0][NumBanks-1:0][ProdW-1:0] value;
    logic [MaxIndices-1:0] touched;
    trig_frame_t trig;
    logic fill_update;
    logic host;
  } lane_prod_t;

  // slot read result
  typedef struct packed {
    record_t record;
    logic [PriceW-1:0] price;
    logic [TagW-1:0] tag;
    logic [SeqW-1:0] seq;
    logic [LoadCountW-1:0] load_count;
    logic [MaxMemberships-1:0][NumBanks-1:0][WeightW-1:0] weight;
  } readback_t;

endpackage
