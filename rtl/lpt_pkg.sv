package lpt_pkg;

  // build configuration
  typedef struct packed {
    int unsigned NumIndices;
    int unsigned NumConstituents;
    int unsigned NumSlots;
    int unsigned NumOrderEntries;
    int unsigned NumContracts;
    int unsigned NumRespEntries;
    int unsigned NumRespGroups;
  } cfg_t;

  localparam cfg_t DefaultCfg = '{
    NumIndices: 4,
    NumConstituents: 512,
    NumSlots: 4096,
    NumOrderEntries: 64,
    NumContracts: 8,
    NumRespEntries: 256,
    NumRespGroups: 32
  };

  localparam cfg_t ReducedCfg = '{
    NumIndices: 1,
    NumConstituents: 64,
    NumSlots: 4096,
    NumOrderEntries: 64,
    NumContracts: 2,
    NumRespEntries: 256,
    NumRespGroups: 32
  };

  // build selected by defines, the default build unless a file list sets them
`ifndef LPT_NUM_INDICES
  `define LPT_NUM_INDICES 4
`endif
`ifndef LPT_NUM_CONSTITUENTS
  `define LPT_NUM_CONSTITUENTS 512
`endif
`ifndef LPT_NUM_CONTRACTS
  `define LPT_NUM_CONTRACTS 8
`endif

  localparam cfg_t BuildCfg = '{
    NumIndices: `LPT_NUM_INDICES,
    NumConstituents: `LPT_NUM_CONSTITUENTS,
    NumSlots: 4096,
    NumOrderEntries: 64,
    NumContracts: `LPT_NUM_CONTRACTS,
    NumRespEntries: 256,
    NumRespGroups: 32
  };

  // fixed sizes, NumPorts counting the ports that carry market data
  localparam int unsigned NumPorts = 3;
  localparam int unsigned NumCashPorts = 2;
  localparam int unsigned FutPort = 2;
  localparam int unsigned NumLinks = 4;
  localparam int unsigned OrderPort1 = 3;
  localparam int unsigned NumSessions = 2;
  localparam int unsigned MaxIndices = 8;
  localparam int unsigned MaxContracts = 8;
  localparam int unsigned MaxConstituents = 1024;
  localparam int unsigned MaxMemberships = 4;
  localparam int unsigned NumChannels = 16;
  localparam int unsigned NumFrameIds = 16;
  localparam int unsigned NumTemplates = 16;
  localparam int unsigned NumGroups = 64;
  localparam int unsigned MaxOrderEntries = 64;

  // field widths
  localparam int unsigned PortW = 2;
  localparam int unsigned ChanW = 4;
  localparam int unsigned FrameIdW = 4;
  localparam int unsigned SlotW = 12;
  localparam int unsigned IndexW = 3;
  localparam int unsigned ContractW = 3;
  localparam int unsigned MemberW = 10;
  localparam int unsigned PriceW = 32;
  localparam int unsigned SizeW = 32;
  localparam int unsigned InstIdW = 32;
  localparam int unsigned WeightW = 32;
  localparam int unsigned DeltaW = 33;
  localparam int unsigned AccW = 80;
  localparam int unsigned IndexTermW = 48;
  localparam int unsigned RatioW = 32;
  localparam int unsigned FixW = 64;
  localparam int unsigned TimeW = 80;
  localparam int unsigned SeqW = 64;
  localparam int unsigned OrderIdW = 64;
  localparam int unsigned EntryW = 6;
  localparam int unsigned LoadCountW = 8;
  localparam int unsigned FillWindowW = 24;
  localparam int unsigned FillLenW = 16;

  // sequence numbers run modulo 2^64, and a lies after b when (a - b) is between 1 and 2^63
  function automatic logic seq_after(logic [SeqW-1:0] a, logic [SeqW-1:0] b);
    logic [SeqW-1:0] back;
    back = b - a;
    return back[SeqW-1];
  endfunction

  // pipeline offsets from the trigger cycle t, in register stages from rx_block_i
  localparam int unsigned LatPcs = 2;
  localparam int unsigned LatMac = 1;
  localparam int unsigned LatParser = 1;
  localparam int unsigned LatDecoder = 2;
  localparam int unsigned LatLookup = 3;
  localparam int unsigned LatEstimator = 8;
  localparam int unsigned LatDecision = 7;
  localparam int unsigned LatRisk = 2;
  localparam int unsigned LatOrderStart = 2;

  // the decoder input sees the price beat at t + 4 and the trigger beat at t + 5
  localparam int unsigned OffPriceBeat = LatPcs + LatMac + LatParser;
  localparam int unsigned OffRecord = OffPriceBeat + 1 + LatDecoder;
  localparam int unsigned OffSlot = OffRecord + LatLookup;
  localparam int unsigned OffDecision = OffSlot + LatEstimator;
  localparam int unsigned OffOrderReq = OffDecision + LatDecision;
  localparam int unsigned OffOrder = OffOrderReq + LatRisk;
  localparam int unsigned LatTotal = OffOrder + LatOrderStart;

  // time of day
  typedef struct packed {
    logic [47:0] sec;
    logic [31:0] ns;
  } tod_t;

  // decoded 25GBASE-R block, XGMII lanes with lane 0 in bits 7:0
  typedef struct packed {
    logic valid;
    logic [7:0] ctrl;
    logic [63:0] data;
  } xgmii_t;

  typedef struct packed {
    logic block_lock;
    logic hi_ber;
  } pcs_status_t;

  // frame beat out of the mac, byte 0 of the frame in lane 0
  typedef struct packed {
    logic valid;
    logic sof;
    logic eof;
    logic [7:0] keep;
    logic [63:0] data;
    logic [FrameIdW-1:0] frame_id;
    tod_t stamp;
  } beat_t;

  // verdict broadcast of one port
  typedef struct packed {
    logic start;
    logic [FrameIdW-1:0] start_id;
    logic done;
    logic [FrameIdW-1:0] done_id;
    logic good;
  } vbus_t;

  // verdict scoreboard of one port, read by every holder at capture
  typedef struct packed {
    logic [NumFrameIds-1:0] pending;
    logic [NumFrameIds-1:0] bad;
  } vsb_t;

  // feed line of a group entry
  typedef enum logic {
    LineA = 1'b0,
    LineB = 1'b1
  } line_e;

  typedef enum logic [1:0] {
    PayUdp = 2'd0,
    PayTcp = 2'd1,
    PayNone = 2'd3
  } pay_kind_e;

  // parser beat: the frame beat with its payload bounds
  typedef struct packed {
    logic valid;
    logic sof;
    logic eof;
    logic [63:0] data;
    logic [FrameIdW-1:0] frame_id;
    tod_t stamp;
    logic [ChanW-1:0] channel;
    line_e line;
    pay_kind_e kind;
    logic pay;
    logic pay_first;
    logic [2:0] pay_start;
    logic pay_last;
    logic [2:0] pay_end;
  } pbeat_t;

  typedef enum logic [2:0] {
    KindIgnore = 3'd0,
    KindCash = 3'd1,
    KindFutures = 3'd2,
    KindAccepted = 3'd3,
    KindFill = 3'd4,
    KindDone = 3'd5,
    KindCancel = 3'd6,
    KindReject = 3'd7
  } msg_kind_e;

  // trigger record out of a feed decoder
  typedef struct packed {
    logic valid;
    msg_kind_e kind;
    logic [PortW-1:0] port;
    logic [ChanW-1:0] channel;
    logic [FrameIdW-1:0] frame_id;
    tod_t stamp;
    logic [InstIdW-1:0] inst_id;
    logic signed [PriceW-1:0] price;
    logic [SizeW-1:0] size;
    logic [7:0] side;
    logic fill;
    logic [SeqW-1:0] seq;
    logic [LoadCountW-1:0] load_count;
  } trig_t;

  // order response out of the futures decoder, applied only after a good verdict
  typedef struct packed {
    logic valid;
    msg_kind_e kind;
    logic [FrameIdW-1:0] frame_id;
    tod_t stamp;
    logic [OrderIdW-1:0] order_id;
    logic signed [PriceW-1:0] price;
    logic [SizeW-1:0] size;
    logic [SizeW-1:0] leaves;
  } resp_t;

  // frame found bad behind the mac (tcp checksum, malformed payload). A flag
  // joins the frame's verdict when it arrives within FlagWindow cycles after the
  // frame's eof beat leaves the parser, so every broadcast verdict waits
  // VerdictDelay cycles longer than the mac's own.
  localparam int unsigned FlagWindow = 3;
  localparam int unsigned VerdictDelay = 4;

  typedef struct packed {
    logic valid;
    logic [FrameIdW-1:0] frame_id;
  } vflag_t;

  // order session segment, as classified against the receive pointer
  typedef enum logic [2:0] {
    SegInOrder = 3'd0,
    SegOutOfOrder = 3'd1,
    SegDuplicate = 3'd2,
    SegTrimmed = 3'd3,
    SegReset = 3'd4,
    SegFin = 3'd5,
    SegDropped = 3'd6,
    SegCommitted = 3'd7
  } seg_kind_e;

  typedef struct packed {
    logic valid;
    seg_kind_e kind;
    logic [FrameIdW-1:0] frame_id;
    tod_t stamp;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [7:0] flags;
    logic [15:0] length;
  } seg_rpt_t;

  // order session settings and speculative pointer, as the port 2 parser sees them
  typedef struct packed {
    logic enable;
    logic halted;
    logic [31:0] expected;
    logic [31:0] local_ip;
    logic [31:0] remote_ip;
    logic [15:0] local_port;
    logic [15:0] remote_port;
  } sess_cfg_t;

  // header of a session segment from the port 2 parser
  typedef struct packed {
    logic valid;
    logic in_order;
    logic trimmed;
    logic [15:0] skip;
    logic halted;
    logic [FrameIdW-1:0] frame_id;
    tod_t stamp;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [7:0] flags;
    logic [15:0] length;
  } seg_hdr_t;

  // order session states, held by the failover unit
  typedef enum logic [1:0] {
    SessDown = 2'd0,
    SessStandby = 2'd1,
    SessActive = 2'd2
  } sess_state_e;

  // cause of a session failure
  typedef enum logic [2:0] {
    FailNone = 3'd0,
    FailReset = 3'd1,
    FailClose = 3'd2,
    FailGap = 3'd3,
    FailLost = 3'd4,
    FailTimeout = 3'd5,
    FailLink = 3'd6
  } fail_cause_e;

  // failure of one session, from its session unit to the failover unit
  typedef struct packed {
    logic valid;
    fail_cause_e cause;
  } sess_fail_t;

  // failover state as the risk gate and the transmitters see it: fail in
  // the down cycle d only, down from d + 1 until the host makes the session
  // standby again
  typedef struct packed {
    logic enable;
    logic active;
    logic halt;
    logic [NumSessions-1:0] fail;
    logic [NumSessions-1:0] down;
  } fo_state_t;

  // how an order of a session that went down was resolved
  typedef enum logic [1:0] {
    ResolveNone = 2'd0,
    ResolvePurged = 2'd1,
    ResolvePoisoned = 2'd2,
    ResolveOrphaned = 2'd3
  } resolve_e;

  // host frame report from the transmitter
  typedef struct packed {
    logic valid;
    tod_t tx_stamp;
    logic [8:0] length;
    logic patched;
    logic [31:0] tcp_seq;
    logic [31:0] tcp_ack;
    logic fcs_inverted;
  } host_rpt_t;

  // lookup result of one cash lane
  typedef struct packed {
    logic valid;
    logic hit;
    logic [SlotW-1:0] slot;
    logic signed [PriceW-1:0] price;
    logic [FrameIdW-1:0] frame_id;
    logic [ChanW-1:0] channel;
    tod_t stamp;
    logic fill;
    logic [SeqW-1:0] seq;
    logic [LoadCountW-1:0] load_count;
  } slot_t;

  // frame of a trigger that changed state in a decision cycle
  typedef struct packed {
    logic valid;
    logic [FrameIdW-1:0] frame_id;
    tod_t stamp;
  } trig_frame_t;

  // carry-save accumulator
  typedef struct packed {
    logic [AccW-1:0] sum;
    logic [AccW-1:0] carry;
  } acc_cs_t;

  typedef struct packed {
    logic signed [PriceW-1:0] bid_px;
    logic [SizeW-1:0] bid_sz;
    logic signed [PriceW-1:0] ask_px;
    logic [SizeW-1:0] ask_sz;
  } book_t;

  // one flag per frame ID of each port
  typedef logic [NumPorts-1:0][NumFrameIds-1:0] frame_set_t;

  // filter observation at a futures book update
  typedef struct packed {
    logic valid;
    logic [ContractW-1:0] contract;
    logic signed [FixW-1:0] value;
    tod_t stamp;
    logic [FrameIdW-1:0] frame_id;
    frame_set_t wait_set;
  } obs_t;

  // basis filter state and noise parameters of one contract
  localparam int unsigned KalLevelW = 96;
  localparam int unsigned KalValueW = 64;
  localparam int unsigned KalParamW = 32;

  typedef struct packed {
    logic signed [KalLevelW-1:0] level;
    logic signed [KalValueW-1:0] drift;
    logic signed [KalValueW-1:0] p00;
    logic signed [KalValueW-1:0] p01;
    logic signed [KalValueW-1:0] p11;
  } kal_state_t;

  typedef struct packed {
    logic [KalParamW-1:0] q_level;
    logic [KalParamW-1:0] q_drift;
    logic [KalParamW-1:0] r_obs;
  } kal_param_t;

  typedef enum logic {
    SideBuy = 1'b0,
    SideSell = 1'b1
  } side_e;

  // order intent from the decision unit, with what explains it
  typedef struct packed {
    logic valid;
    logic [ContractW-1:0] contract;
    side_e side;
    logic signed [PriceW-1:0] price;
    logic [SizeW-1:0] qty;
    trig_frame_t [NumPorts-1:0] trig;
    logic [PortW-1:0] trig_port;
    logic [IndexW-1:0] index;
    logic signed [IndexTermW-1:0] index_term;
    logic signed [FixW-1:0] basis;
    logic signed [FixW-1:0] fair;
    book_t book;
  } order_req_t;

  // order passed by the risk gate, with the session that sends it
  typedef struct packed {
    order_req_t req;
    logic [OrderIdW-1:0] order_id;
    logic [EntryW-1:0] entry;
    logic session;
  } order_t;

  // open quantity given back by the transmitter
  typedef struct packed {
    logic valid;
    logic [EntryW-1:0] entry;
    logic [ContractW-1:0] contract;
    side_e side;
    logic [SizeW-1:0] qty;
    logic session;
    resolve_e resolve;
  } release_t;

  // order report from the transmitter
  typedef struct packed {
    order_t order;
    tod_t tx_stamp;
    logic [31:0] tcp_seq;
    logic [7:0] pad_beats;
    logic fcs_inverted;
    resolve_e resolve;
  } order_rpt_t;

  // outcome of a response judged by the risk gate
  typedef enum logic [3:0] {
    RespApplied = 4'd0,
    RespOverfill = 4'd1,
    RespDropped = 4'd2,
    RespUnknown = 4'd3,
    RespStale = 4'd4,
    RespNotResponse = 4'd5,
    RespOrphan = 4'd6,
    RespHostFill = 4'd7,
    RespHostClose = 4'd8
  } resp_outcome_e;

  // response record for the event log
  typedef struct packed {
    logic valid;
    resp_outcome_e outcome;
    msg_kind_e kind;
    logic [FrameIdW-1:0] frame_id;
    logic [OrderIdW-1:0] order_id;
    logic signed [PriceW-1:0] price;
    logic [SizeW-1:0] size;
    logic [SizeW-1:0] leaves;
    logic session;
    logic not_applied;
  } resp_rec_t;

  // event record before the log stamps it
  typedef struct packed {
    logic valid;
    logic [7:0] code;
    logic [7:0] source;
    logic [47:0] data;
  } event_t;

  // event codes
  localparam logic [7:0] EvLinkDown = 8'h01;
  localparam logic [7:0] EvLinkUp = 8'h02;
  localparam logic [7:0] EvHiBer = 8'h03;
  localparam logic [7:0] EvSeqGap = 8'h10;
  localparam logic [7:0] EvMalformed = 8'h11;
  localparam logic [7:0] EvBadVerdict = 8'h12;
  localparam logic [7:0] EvHdrDrop = 8'h13;
  localparam logic [7:0] EvRangeOpen = 8'h14;
  localparam logic [7:0] EvRangeFilled = 8'h15;
  localparam logic [7:0] EvRangeFault = 8'h16;
  localparam logic [7:0] EvLookupMiss = 8'h20;
  localparam logic [7:0] EvTableError = 8'h21;
  localparam logic [7:0] EvRiskRefuse = 8'h30;
  localparam logic [7:0] EvKill = 8'h31;
  localparam logic [7:0] EvRespQueueFull = 8'h32;
  localparam logic [7:0] EvReleaseMismatch = 8'h33;
  localparam logic [7:0] EvOrderPoisoned = 8'h40;
  localparam logic [7:0] EvSegment = 8'h50;
  localparam logic [7:0] EvSessionHalt = 8'h51;
  localparam logic [7:0] EvSessionDown = 8'h52;
  localparam logic [7:0] EvFailover = 8'h53;
  localparam logic [7:0] EvNoStandby = 8'h54;
  localparam logic [7:0] EvHostSwitch = 8'h55;
  localparam logic [7:0] EvSwitchRefused = 8'h56;
  localparam logic [7:0] EvSessionStandby = 8'h57;

  // event sources
  localparam int unsigned EvSrcPcs = 0;
  localparam int unsigned EvSrcDecoder = 3;
  localparam int unsigned EvSrcLookup = 6;
  localparam int unsigned EvSrcRisk = 8;
  localparam int unsigned EvSrcOrderTx = 9;
  localparam int unsigned EvSrcSession = 10;
  localparam int unsigned EvSrcRiskAlert = 11;
  localparam int unsigned EvSrcPcs3 = 12;
  localparam int unsigned EvSrcRespDecoder = 13;
  localparam int unsigned EvSrcSession1 = 14;
  localparam int unsigned EvSrcOrderTx1 = 15;
  localparam int unsigned EvSrcFailover = 16;
  localparam int unsigned NumEventSources = 17;

  // internal register bus, one request outstanding per target
  typedef struct packed {
    logic valid;
    logic write;
    logic [13:0] addr;
    logic [31:0] wdata;
    logic [3:0] wstrb;
  } reg_req_t;

  typedef struct packed {
    logic ack;
    logic err;
    logic [31:0] rdata;
  } reg_rsp_t;

  // register regions, address bits 19:16, instance in bits 15:14
  localparam logic [3:0] RegionGlobal = 4'h0;
  localparam logic [3:0] RegionTime = 4'h1;
  localparam logic [3:0] RegionPcs = 4'h2;
  localparam logic [3:0] RegionMac = 4'h3;
  localparam logic [3:0] RegionParser = 4'h4;
  localparam logic [3:0] RegionDecoder = 4'h5;
  localparam logic [3:0] RegionLookup = 4'h6;
  localparam logic [3:0] RegionEstimator = 4'h7;
  localparam logic [3:0] RegionBook = 4'h8;
  localparam logic [3:0] RegionKalman = 4'h9;
  localparam logic [3:0] RegionDecision = 4'hA;
  localparam logic [3:0] RegionRisk = 4'hB;
  localparam logic [3:0] RegionOrderTx = 4'hC;
  localparam logic [3:0] RegionEventLog = 4'hD;
  localparam logic [3:0] RegionSession = 4'hE;

  // register bus targets
  localparam int unsigned TgtTime = 0;
  localparam int unsigned TgtPcs = 1;
  localparam int unsigned TgtMac = 4;
  localparam int unsigned TgtParser = 7;
  localparam int unsigned TgtDecoder = 10;
  localparam int unsigned TgtLookup = 13;
  localparam int unsigned TgtEstimator = 15;
  localparam int unsigned TgtBook = 16;
  localparam int unsigned TgtKalman = 17;
  localparam int unsigned TgtDecision = 18;
  localparam int unsigned TgtRisk = 19;
  localparam int unsigned TgtOrderTx = 20;
  localparam int unsigned TgtEventLog = 21;
  localparam int unsigned TgtSession = 22;
  localparam int unsigned TgtPcs3 = 23;
  localparam int unsigned TgtMac3 = 24;
  localparam int unsigned TgtParser3 = 25;
  localparam int unsigned TgtRespDecoder = 26;
  localparam int unsigned TgtOrderTx1 = 27;
  localparam int unsigned TgtSession1 = 28;
  localparam int unsigned TgtFailover = 29;
  localparam int unsigned NumTargets = 30;

endpackage
