module lpt_top
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg = BuildCfg
) (
    input logic clk,
    input logic rst_ni,

    // serdes blocks
    input  logic [NumLinks-1:0][65:0] rx_block_i,
    input  logic [NumLinks-1:0]       rx_block_valid_i,
    output logic [NumLinks-1:0]       rx_slip_o,
    output logic [NumLinks-1:0][65:0] tx_block_o,

    // host registers
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [19:0] s_axi_awaddr,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [19:0] s_axi_araddr,
    input  logic [ 2:0] s_axi_arprot,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,

    // reports
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic [ 7:0] m_axis_tkeep,
    output logic        m_axis_tlast,

    output logic irq_o
);

  logic rst_n;
  logic ready;
  logic [2:0] init_done;

  reg_req_t [NumTargets-1:0] reg_req;
  reg_rsp_t [NumTargets-1:0] reg_rsp;

  tod_t tod;
  tod_t rx_stamp;

  xgmii_t [NumPorts-1:0] xgmii;
  pcs_status_t [NumPorts-1:0] pcs_status;
  beat_t [NumPorts-1:0] mac_beat;
  vbus_t [NumPorts-1:0] vbus;
  vsb_t [NumPorts-1:0] vsb;
  vflag_t [NumPorts-1:0] parser_bad;
  vflag_t [NumPorts-1:0] decoder_bad;
  seg_hdr_t [NumPorts-1:0] segment;
  sess_cfg_t session_cfg;
  logic session0_halt;
  logic session_halt;
  sess_fail_t [NumSessions-1:0] session_fail;
  vflag_t session_drop;
  seg_rpt_t seg_rpt;
  pbeat_t [NumPorts-1:0] pbeat;
  trig_t [NumPorts-1:0] trig;
  resp_t [NumPorts-1:0] resp;
  vflag_t [NumPorts-1:0] resp_lost;
  logic [NumPorts-1:0][3:0] resp_lost_cause;
  logic [NumPorts-1:0][7:0] inhibit;
  logic [NumPorts-1:0][7:0] fault_pulse;

  slot_t [NumCashPorts-1:0] slot;
  acc_cs_t [MaxIndices-1:0] index_acc;
  logic [MaxIndices-1:0] index_upd;
  trig_frame_t [NumCashPorts-1:0] lane_trig;

  book_t [MaxContracts-1:0] book;
  logic [MaxContracts-1:0] book_upd;
  trig_frame_t fut_trig;
  logic [MaxContracts-1:0][FixW-1:0] basis;

  obs_t obs;
  order_req_t order_req;
  order_t order;
  order_t [NumSessions-1:0] session_order;
  release_t [NumSessions-1:0] order_release;
  order_rpt_t [NumSessions-1:0] order_rpt;
  resp_rec_t [NumSessions-1:0] resp_rec;
  host_rpt_t [NumSessions-1:0] host_rpt;
  logic [31:0] rcv_ptr;
  logic halt;
  logic kill;
  logic [NumSessions-1:0] order_room;
  logic report_room;
  fo_state_t fo_state;

  xgmii_t port3_xgmii;
  pcs_status_t port3_status;
  logic port3_link_up;
  beat_t port3_beat;
  vbus_t port3_vbus;
  vsb_t port3_vsb;
  vflag_t port3_parser_bad;
  vflag_t port3_decoder_bad;
  pbeat_t port3_pbeat;
  seg_hdr_t port3_segment;
  resp_t port3_resp;
  vflag_t port3_resp_lost;
  logic [3:0] port3_resp_lost_cause;

  sess_cfg_t session1_cfg;
  logic session1_halt;
  vflag_t session1_drop;
  seg_rpt_t session1_seg_rpt;
  logic [31:0] session1_rcv_ptr;

  event_t [NumEventSources-1:0] events;

  // reset and ready
  lpt_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign ready = &init_done;

  // host access
  lpt_csr #(
      .Cfg  (Cfg),
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_csr (
      .clk          (clk),
      .rst_ni       (rst_n),
      .ready_i      (ready),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .reg_req_o    (reg_req),
      .reg_rsp_i    (reg_rsp)
  );

  lpt_time #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_time (
      .clk       (clk),
      .rst_ni    (rst_n),
      .reg_req_i (reg_req[TgtTime]),
      .reg_rsp_o (reg_rsp[TgtTime]),
      .tod_o     (tod),
      .rx_stamp_o(rx_stamp)
  );

  // receive lanes
  for (genvar port = 0; port < NumPorts; port++) begin : gen_rx
    lpt_rx_pcs #(
        .Port (port),
        .req_t(reg_req_t),
        .rsp_t(reg_rsp_t)
    ) u_rx_pcs (
        .clk             (clk),
        .rst_ni          (rst_n),
        .ready_i         (ready),
        .rx_block_i      (rx_block_i[port]),
        .rx_block_valid_i(rx_block_valid_i[port]),
        .rx_slip_o       (rx_slip_o[port]),
        .xgmii_o         (xgmii[port]),
        .status_o        (pcs_status[port]),
        .event_o         (events[EvSrcPcs+port]),
        .reg_req_i       (reg_req[TgtPcs+port]),
        .reg_rsp_o       (reg_rsp[TgtPcs+port])
    );

    lpt_rx_mac #(
        .Port  (port),
        .beat_t(beat_t),
        .req_t (reg_req_t),
        .rsp_t (reg_rsp_t)
    ) u_rx_mac (
        .clk           (clk),
        .rst_ni        (rst_n),
        .xgmii_i       (xgmii[port]),
        .status_i      (pcs_status[port]),
        .stamp_i       (rx_stamp),
        .parser_flag_i (parser_bad[port]),
        .decoder_flag_i(decoder_bad[port]),
        .beat_o        (mac_beat[port]),
        .vbus_o        (vbus[port]),
        .vsb_o         (vsb[port]),
        .reg_req_i     (reg_req[TgtMac+port]),
        .reg_rsp_o     (reg_rsp[TgtMac+port])
    );

    lpt_hdr_parser #(
        .Port   (port),
        .beat_t (beat_t),
        .pbeat_t(pbeat_t),
        .req_t  (reg_req_t),
        .rsp_t  (reg_rsp_t)
    ) u_hdr_parser (
        .clk      (clk),
        .rst_ni   (rst_n),
        .beat_i   (mac_beat[port]),
        .pbeat_o  (pbeat[port]),
        .flag_o   (parser_bad[port]),
        .session_i(port == FutPort ? session_cfg : '0),
        .segment_o(segment[port]),
        .reg_req_i(reg_req[TgtParser+port]),
        .reg_rsp_o(reg_rsp[TgtParser+port])
    );

    lpt_feed_decoder #(
        .Port     (port),
        .pbeat_t  (pbeat_t),
        .seg_hdr_t(seg_hdr_t),
        .trig_t   (trig_t),
        .resp_t   (resp_t),
        .req_t    (reg_req_t),
        .rsp_t    (reg_rsp_t)
    ) u_feed_decoder (
        .clk          (clk),
        .rst_ni       (rst_n),
        .pbeat_i      (pbeat[port]),
        .segment_i    (segment[port]),
        .drop_i       (port == FutPort ? session_drop : '0),
        .vbus_i       (vbus[port]),
        .vsb_i        (vsb[port]),
        .link_up_i    (pcs_status[port].block_lock && !pcs_status[port].hi_ber),
        .trig_o       (trig[port]),
        .resp_o       (resp[port]),
        .bad_o        (decoder_bad[port]),
        .inhibit_o    (inhibit[port]),
        .fault_pulse_o(fault_pulse[port]),
        .event_o      (events[EvSrcDecoder+port]),
        .lost_o       (resp_lost[port]),
        .lost_cause_o (resp_lost_cause[port]),
        .reg_req_i    (reg_req[TgtDecoder+port]),
        .reg_rsp_o    (reg_rsp[TgtDecoder+port])
    );
  end

  // port 3 lane
  lpt_rx_pcs #(
      .Port (OrderPort1),
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_rx_pcs3 (
      .clk             (clk),
      .rst_ni          (rst_n),
      .ready_i         (ready),
      .rx_block_i      (rx_block_i[OrderPort1]),
      .rx_block_valid_i(rx_block_valid_i[OrderPort1]),
      .rx_slip_o       (rx_slip_o[OrderPort1]),
      .xgmii_o         (port3_xgmii),
      .status_o        (port3_status),
      .event_o         (events[EvSrcPcs3]),
      .reg_req_i       (reg_req[TgtPcs3]),
      .reg_rsp_o       (reg_rsp[TgtPcs3])
  );

  lpt_rx_mac #(
      .Port  (OrderPort1),
      .beat_t(beat_t),
      .req_t (reg_req_t),
      .rsp_t (reg_rsp_t)
  ) u_rx_mac3 (
      .clk           (clk),
      .rst_ni        (rst_n),
      .xgmii_i       (port3_xgmii),
      .status_i      (port3_status),
      .stamp_i       (rx_stamp),
      .parser_flag_i (port3_parser_bad),
      .decoder_flag_i(port3_decoder_bad),
      .beat_o        (port3_beat),
      .vbus_o        (port3_vbus),
      .vsb_o         (port3_vsb),
      .reg_req_i     (reg_req[TgtMac3]),
      .reg_rsp_o     (reg_rsp[TgtMac3])
  );

  // idle transmitters of the cash ports
  for (genvar port = 0; port < NumCashPorts; port++) begin : gen_tx_idle
    lpt_tx_idle u_tx_idle (
        .clk         (clk),
        .rst_ni      (rst_n),
        .block_lock_i(pcs_status[port].block_lock),
        .tx_block_o  (tx_block_o[port])
    );
  end

  assign port3_link_up = port3_status.block_lock && !port3_status.hi_ber;

  lpt_hdr_parser #(
      .Port   (OrderPort1),
      .beat_t (beat_t),
      .pbeat_t(pbeat_t),
      .req_t  (reg_req_t),
      .rsp_t  (reg_rsp_t)
  ) u_hdr_parser3 (
      .clk      (clk),
      .rst_ni   (rst_n),
      .beat_i   (port3_beat),
      .pbeat_o  (port3_pbeat),
      .flag_o   (port3_parser_bad),
      .session_i(session1_cfg),
      .segment_o(port3_segment),
      .reg_req_i(reg_req[TgtParser3]),
      .reg_rsp_o(reg_rsp[TgtParser3])
  );

  lpt_resp_decoder #(
      .pbeat_t  (pbeat_t),
      .seg_hdr_t(seg_hdr_t),
      .resp_t   (resp_t),
      .req_t    (reg_req_t),
      .rsp_t    (reg_rsp_t)
  ) u_resp_decoder (
      .clk         (clk),
      .rst_ni      (rst_n),
      .pbeat_i     (port3_pbeat),
      .segment_i   (port3_segment),
      .drop_i      (session1_drop),
      .vbus_i      (port3_vbus),
      .vsb_i       (port3_vsb),
      .resp_o      (port3_resp),
      .bad_o       (port3_decoder_bad),
      .event_o     (events[EvSrcRespDecoder]),
      .lost_o      (port3_resp_lost),
      .lost_cause_o(port3_resp_lost_cause),
      .reg_req_i   (reg_req[TgtRespDecoder]),
      .reg_rsp_o   (reg_rsp[TgtRespDecoder])
  );

  // cash lanes
  for (genvar lane = 0; lane < NumCashPorts; lane++) begin : gen_lookup
    lpt_inst_lookup #(
        .Cfg   (Cfg),
        .Lane  (lane),
        .trig_t(trig_t),
        .slot_t(slot_t),
        .req_t (reg_req_t),
        .rsp_t (reg_rsp_t)
    ) u_inst_lookup (
        .clk        (clk),
        .rst_ni     (rst_n),
        .trig_i     (trig[lane]),
        .slot_o     (slot[lane]),
        .init_done_o(init_done[lane]),
        .event_o    (events[EvSrcLookup+lane]),
        .reg_req_i  (reg_req[TgtLookup+lane]),
        .reg_rsp_o  (reg_rsp[TgtLookup+lane])
    );
  end

  lpt_index_est #(
      .Cfg   (Cfg),
      .slot_t(slot_t),
      .req_t (reg_req_t),
      .rsp_t (reg_rsp_t)
  ) u_index_est (
      .clk        (clk),
      .rst_ni     (rst_n),
      .slot_i     (slot),
      .index_o    (index_acc),
      .index_upd_o(index_upd),
      .lane_trig_o(lane_trig),
      .init_done_o(init_done[2]),
      .reg_req_i  (reg_req[TgtEstimator]),
      .reg_rsp_o  (reg_rsp[TgtEstimator])
  );

  // futures side
  lpt_fut_book #(
      .Cfg   (Cfg),
      .trig_t(trig_t),
      .req_t (reg_req_t),
      .rsp_t (reg_rsp_t)
  ) u_fut_book (
      .clk       (clk),
      .rst_ni    (rst_n),
      .trig_i    (trig[FutPort]),
      .clear_i   (fault_pulse[FutPort]),
      .book_o    (book),
      .book_upd_o(book_upd),
      .fut_trig_o(fut_trig),
      .reg_req_i (reg_req[TgtBook]),
      .reg_rsp_o (reg_rsp[TgtBook])
  );

  lpt_kalman #(
      .Cfg  (Cfg),
      .obs_t(obs_t),
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_kalman (
      .clk      (clk),
      .rst_ni   (rst_n),
      .obs_i    (obs),
      .vbus_i   (vbus),
      .vsb_i    (vsb),
      .basis_o  (basis),
      .reg_req_i(reg_req[TgtKalman]),
      .reg_rsp_o(reg_rsp[TgtKalman])
  );

  lpt_decision #(
      .Cfg        (Cfg),
      .obs_t      (obs_t),
      .order_req_t(order_req_t),
      .req_t      (reg_req_t),
      .rsp_t      (reg_rsp_t)
  ) u_decision (
      .clk          (clk),
      .rst_ni       (rst_n),
      .index_i      (index_acc),
      .index_upd_i  (index_upd),
      .lane_trig_i  (lane_trig),
      .book_i       (book),
      .book_upd_i   (book_upd),
      .fut_trig_i   (fut_trig),
      .basis_i      (basis),
      .index_block_i(inhibit[0] | inhibit[1]),
      .fut_block_i  (inhibit[FutPort]),
      .halt_i       (halt),
      .vsb_i        (vsb),
      .obs_o        (obs),
      .order_req_o  (order_req),
      .reg_req_i    (reg_req[TgtDecision]),
      .reg_rsp_o    (reg_rsp[TgtDecision])
  );

  lpt_risk_gate #(
      .Cfg        (Cfg),
      .order_req_t(order_req_t),
      .order_t    (order_t),
      .resp_t     (resp_t),
      .rpt_t      (order_rpt_t),
      .rec_t      (resp_rec_t),
      .req_t      (reg_req_t),
      .rsp_t      (reg_rsp_t)
  ) u_risk_gate (
      .clk           (clk),
      .rst_ni        (rst_n),
      .order_req_i   (order_req),
      .resp_i        (resp[FutPort]),
      .vbus_i        (vbus[FutPort]),
      .vsb_i         (vsb[FutPort]),
      .resp1_i       (port3_resp),
      .vbus1_i       (port3_vbus),
      .vsb1_i        (port3_vsb),
      .release_i     (order_release),
      .sent_i        (order_rpt),
      .session_halt_i(session_halt),
      .fo_i          (fo_state),
      .order_room_i  (order_room),
      .report_room_i (report_room),
      .order_o       (order),
      .resp_rec_o    (resp_rec),
      .halt_o        (halt),
      .kill_o        (kill),
      .event_o       (events[EvSrcRisk]),
      .alert_o       (events[EvSrcRiskAlert]),
      .reg_req_i     (reg_req[TgtRisk]),
      .reg_rsp_o     (reg_rsp[TgtRisk])
  );

  // order ports, each transmitter seeing only the orders of its own session
  for (genvar session = 0; session < NumSessions; session++) begin : gen_session_order
    always_comb begin
      session_order[session] = order;
      session_order[session].req.valid = order.req.valid && (order.session == 1'(session));
    end
  end

  lpt_order_tx #(
      .Cfg    (Cfg),
      .Session(0),
      .order_t(order_t),
      .rpt_t  (order_rpt_t),
      .host_t (host_rpt_t),
      .req_t  (reg_req_t),
      .rsp_t  (reg_rsp_t)
  ) u_order_tx (
      .clk              (clk),
      .rst_ni           (rst_n),
      .order_i          (session_order[0]),
      .order_req_valid_i(order_req.valid),
      .kill_i           (kill),
      .fail_i           (fo_state.fail[0]),
      .down_i           (fo_state.down[0]),
      .vbus_i           (vbus),
      .vsb_i            (vsb),
      .tod_i            (tod),
      .rcv_ptr_i        (rcv_ptr),
      .tx_block_o       (tx_block_o[FutPort]),
      .order_room_o     (order_room[0]),
      .release_o        (order_release[0]),
      .report_o         (order_rpt[0]),
      .event_o          (events[EvSrcOrderTx]),
      .host_rpt_o       (host_rpt[0]),
      .reg_req_i        (reg_req[TgtOrderTx]),
      .reg_rsp_o        (reg_rsp[TgtOrderTx])
  );

  lpt_order_tx #(
      .Cfg    (Cfg),
      .Session(1),
      .order_t(order_t),
      .rpt_t  (order_rpt_t),
      .host_t (host_rpt_t),
      .req_t  (reg_req_t),
      .rsp_t  (reg_rsp_t)
  ) u_order_tx1 (
      .clk              (clk),
      .rst_ni           (rst_n),
      .order_i          (session_order[1]),
      .order_req_valid_i(order_req.valid),
      .kill_i           (kill),
      .fail_i           (fo_state.fail[1]),
      .down_i           (fo_state.down[1]),
      .vbus_i           (vbus),
      .vsb_i            (vsb),
      .tod_i            (tod),
      .rcv_ptr_i        (session1_rcv_ptr),
      .tx_block_o       (tx_block_o[OrderPort1]),
      .order_room_o     (order_room[1]),
      .release_o        (order_release[1]),
      .report_o         (order_rpt[1]),
      .event_o          (events[EvSrcOrderTx1]),
      .host_rpt_o       (host_rpt[1]),
      .reg_req_i        (reg_req[TgtOrderTx1]),
      .reg_rsp_o        (reg_rsp[TgtOrderTx1])
  );

  // order session receive state
  lpt_tcp_session #(
      .Session   (0),
      .sess_cfg_t(sess_cfg_t),
      .seg_hdr_t (seg_hdr_t),
      .seg_rpt_t (seg_rpt_t),
      .fail_t    (sess_fail_t),
      .req_t     (reg_req_t),
      .rsp_t     (reg_rsp_t)
  ) u_tcp_session (
      .clk         (clk),
      .rst_ni      (rst_n),
      .segment_i   (segment[FutPort]),
      .vbus_i      (vbus[FutPort]),
      .lost_i      (resp_lost[FutPort]),
      .lost_cause_i(resp_lost_cause[FutPort]),
      .link_up_i   (1'b1),
      .session_o   (session_cfg),
      .rcv_ptr_o   (rcv_ptr),
      .halt_o      (session0_halt),
      .fail_o      (session_fail[0]),
      .drop_o      (session_drop),
      .seg_rpt_o   (seg_rpt),
      .event_o     (events[EvSrcSession]),
      .reg_req_i   (reg_req[TgtSession]),
      .reg_rsp_o   (reg_rsp[TgtSession])
  );

  lpt_tcp_session #(
      .Session   (1),
      .sess_cfg_t(sess_cfg_t),
      .seg_hdr_t (seg_hdr_t),
      .seg_rpt_t (seg_rpt_t),
      .fail_t    (sess_fail_t),
      .req_t     (reg_req_t),
      .rsp_t     (reg_rsp_t)
  ) u_tcp_session1 (
      .clk         (clk),
      .rst_ni      (rst_n),
      .segment_i   (port3_segment),
      .vbus_i      (port3_vbus),
      .lost_i      (port3_resp_lost),
      .lost_cause_i(port3_resp_lost_cause),
      .link_up_i   (port3_link_up),
      .session_o   (session1_cfg),
      .rcv_ptr_o   (session1_rcv_ptr),
      .halt_o      (session1_halt),
      .fail_o      (session_fail[1]),
      .drop_o      (session1_drop),
      .seg_rpt_o   (session1_seg_rpt),
      .event_o     (events[EvSrcSession1]),
      .reg_req_i   (reg_req[TgtSession1]),
      .reg_rsp_o   (reg_rsp[TgtSession1])
  );

  // session states and failover
  lpt_failover #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_failover (
      .clk      (clk),
      .rst_ni   (rst_n),
      .fail_i   (session_fail),
      .link_up_i(port3_link_up),
      .fo_o     (fo_state),
      .event_o  (events[EvSrcFailover]),
      .reg_req_i(reg_req[TgtFailover]),
      .reg_rsp_o(reg_rsp[TgtFailover])
  );

  // With failover enabled a failed session goes down instead, and the failover
  // halt in the risk gate stops trading when no session can take over.
  assign session_halt = !fo_state.enable && (session0_halt || session1_halt);

  // reports and events
  lpt_event_log #(
      .rpt_t (order_rpt_t),
      .host_t(host_rpt_t),
      .rec_t (resp_rec_t),
      .seg_t (seg_rpt_t),
      .req_t (reg_req_t),
      .rsp_t (reg_rsp_t)
  ) u_event_log (
      .clk          (clk),
      .rst_ni       (rst_n),
      .event_i      (events),
      .report_i     (order_rpt),
      .report_room_o(report_room),
      .host_rpt_i   (host_rpt),
      .resp_rec_i   (resp_rec),
      .seg_rpt_i    ({session1_seg_rpt, seg_rpt}),
      .tod_i        (tod),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .irq_o        (irq_o),
      .reg_req_i    (reg_req[TgtEventLog]),
      .reg_rsp_o    (reg_rsp[TgtEventLog])
  );

  // the risk gate takes the failover state one cycle before its order leaves
  a_order_session :
  assert property (@(posedge clk) disable iff (!rst_n) order.req.valid |-> order.session == $past(
      fo_state.active
  ))
  else $error("order sent to a session that was not active in its check cycle");
  a_order_halt :
  assert property (@(posedge clk) disable iff (!rst_n) order.req.valid |-> !$past(fo_state.halt))
  else $error("order passed after the failover halt was set");

endmodule
