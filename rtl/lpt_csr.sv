module lpt_csr
  import lpt_pkg::*;
#(
    parameter cfg_t Cfg   = DefaultCfg,
    parameter type  req_t = reg_req_t,
    parameter type  rsp_t = reg_rsp_t
) (
    input  logic                  clk,
    input  logic                  rst_ni,
    input  logic                  ready_i,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [          19:0] s_axi_awaddr,
    input  logic [           2:0] s_axi_awprot,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [          31:0] s_axi_wdata,
    input  logic [           3:0] s_axi_wstrb,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [          19:0] s_axi_araddr,
    input  logic [           2:0] s_axi_arprot,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [          31:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output req_t [NumTargets-1:0] reg_req_o,
    input  rsp_t [NumTargets-1:0] reg_rsp_i
);

  localparam int unsigned AddrW = 20;
  localparam int unsigned OffsetW = 14;
  localparam int unsigned TargetW = $clog2(NumTargets);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  localparam logic [31:0] EngineId = 32'h4C54_3254;
  localparam logic [31:0] EngineVersion = 32'h0001_0000;

  // global register offsets
  localparam logic [OffsetW-1:0] AddrId = 14'h000;
  localparam logic [OffsetW-1:0] AddrVersion = 14'h004;
  localparam logic [OffsetW-1:0] AddrBuild0 = 14'h008;
  localparam logic [OffsetW-1:0] AddrBuild1 = 14'h00C;
  localparam logic [OffsetW-1:0] AddrStatus = 14'h010;
  localparam logic [OffsetW-1:0] AddrScratch = 14'h014;

  typedef enum logic [1:0] {
    DestUnit,
    DestGlobal,
    DestSlvErr,
    DestDecErr
  } dest_e;

  typedef struct packed {
    dest_e dest;
    logic [TargetW-1:0] target;
  } route_t;

  typedef enum logic [1:0] {
    StIdle,
    StBus,
    StResp
  } state_e;

  // target of an instance in a region with one instance per link, port 3's
  // unit sitting apart from the first three
  function automatic logic [TargetW-1:0] link_target(
      logic [TargetW-1:0] first, logic [TargetW-1:0] port3, logic [1:0] instance_num);
    return (32'(instance_num) == OrderPort1) ? port3 : first + TargetW'(instance_num);
  endfunction

  // region and instance to target
  function automatic route_t route(logic [3:0] region, logic [1:0] instance_num,
                                   logic [1:0] byte_offset);
    logic [TargetW-1:0] target;
    int unsigned count;
    route_t result;
    target = '0;
    count  = 1;
    case (region)
      RegionGlobal: count = 1;
      RegionTime: target = TargetW'(TgtTime);
      RegionPcs: begin
        target = link_target(TargetW'(TgtPcs), TargetW'(TgtPcs3), instance_num);
        count  = NumLinks;
      end
      RegionMac: begin
        target = link_target(TargetW'(TgtMac), TargetW'(TgtMac3), instance_num);
        count  = NumLinks;
      end
      RegionParser: begin
        target = link_target(TargetW'(TgtParser), TargetW'(TgtParser3), instance_num);
        count  = NumLinks;
      end
      RegionDecoder: begin
        target = link_target(TargetW'(TgtDecoder), TargetW'(TgtRespDecoder), instance_num);
        count  = NumLinks;
      end
      RegionLookup: begin
        target = TargetW'(TgtLookup + 32'(instance_num));
        count  = NumCashPorts;
      end
      RegionEstimator: target = TargetW'(TgtEstimator);
      RegionBook: target = TargetW'(TgtBook);
      RegionKalman: target = TargetW'(TgtKalman);
      RegionDecision: target = TargetW'(TgtDecision);
      RegionRisk: target = TargetW'(TgtRisk);
      RegionOrderTx: begin
        target = (instance_num == 2'd1) ? TargetW'(TgtOrderTx1) : TargetW'(TgtOrderTx);
        count  = NumSessions;
      end
      RegionEventLog: target = TargetW'(TgtEventLog);
      RegionSession: begin
        case (instance_num)
          2'd0: target = TargetW'(TgtSession);
          2'd1: target = TargetW'(TgtSession1);
          default: target = TargetW'(TgtFailover);
        endcase
        count = NumSessions + 1;
      end
      default: count = 0;
    endcase
    result.target = target;
    if (32'(instance_num) >= count) begin
      result.dest = DestDecErr;
    end else if (byte_offset != 2'b00) begin
      result.dest = DestSlvErr;
    end else if (region == RegionGlobal) begin
      result.dest = DestGlobal;
    end else begin
      result.dest = DestUnit;
    end
    return result;
  endfunction

  state_e state_q;
  logic alive_q;

  logic aw_held_q;
  logic [AddrW-1:0] aw_addr_q;
  logic w_held_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic ar_held_q;
  logic [AddrW-1:0] ar_addr_q;

  logic is_write_q;
  logic [NumTargets-1:0] select_q;
  logic [OffsetW-1:0] req_addr_q;
  logic [31:0] req_wdata_q;
  logic [3:0] req_wstrb_q;

  logic bvalid_q;
  logic [1:0] bresp_q;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [31:0] rdata_q;

  logic [31:0] scratch_q;

  route_t write_route;
  route_t read_route;
  logic write_can_start;
  logic read_can_start;
  logic start_write;
  logic start_read;
  route_t start_route;
  logic [OffsetW-1:0] start_offset;
  logic aw_take;
  logic w_take;
  logic ar_take;

  logic global_hit;
  logic [31:0] global_value;
  logic global_error;
  logic [1:0] local_resp;

  rsp_t bus_rsp;
  logic response_done;

  // holding registers
  assign s_axi_awready = alive_q && !aw_held_q;
  assign s_axi_wready = alive_q && !w_held_q;
  assign s_axi_arready = alive_q && !ar_held_q;
  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign w_take = s_axi_wvalid && s_axi_wready;
  assign ar_take = s_axi_arvalid && s_axi_arready;

  // start arbitration, write first
  assign write_route = route(aw_addr_q[19:16], aw_addr_q[15:14], aw_addr_q[1:0]);
  assign read_route = route(ar_addr_q[19:16], ar_addr_q[15:14], ar_addr_q[1:0]);
  assign write_can_start = aw_held_q && w_held_q && ((write_route.dest != DestUnit) || ready_i);
  assign read_can_start = ar_held_q && ((read_route.dest != DestUnit) || ready_i);
  assign start_write = (state_q == StIdle) && write_can_start;
  assign start_read = (state_q == StIdle) && !write_can_start && read_can_start;
  assign start_route = start_write ? write_route : read_route;
  assign start_offset = start_write ? aw_addr_q[OffsetW-1:0] : ar_addr_q[OffsetW-1:0];

  // global region
  always_comb begin
    global_hit   = 1'b1;
    global_value = '0;
    case (start_offset)
      AddrId: global_value = EngineId;
      AddrVersion: global_value = EngineVersion;
      AddrBuild0: begin
        global_value[7:0]  = 8'(Cfg.NumIndices);
        global_value[15:8] = 8'(Cfg.NumContracts);
      end
      AddrBuild1: begin
        global_value[15:0]  = 16'(Cfg.NumConstituents);
        global_value[31:16] = 16'(Cfg.NumSlots);
      end
      AddrStatus: global_value[0] = ready_i;
      AddrScratch: global_value = scratch_q;
      default: global_hit = 1'b0;
    endcase
    global_error = !global_hit || (start_write && (w_strb_q != 4'hF));
  end

  always_comb begin
    case (start_route.dest)
      DestDecErr: local_resp = RespDecErr;
      DestSlvErr: local_resp = RespSlvErr;
      default: local_resp = global_error ? RespSlvErr : RespOkay;
    endcase
  end

  // answer of the addressed target
  always_comb begin
    bus_rsp = '0;
    for (int target = 0; target < NumTargets; target++) begin
      if (select_q[target]) begin
        bus_rsp = bus_rsp | reg_rsp_i[target];
      end
    end
  end

  assign response_done = (s_axi_bvalid && s_axi_bready) || (s_axi_rvalid && s_axi_rready);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      state_q <= StIdle;
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
      is_write_q <= 1'b0;
      select_q <= '0;
      req_addr_q <= '0;
      req_wdata_q <= '0;
      req_wstrb_q <= '0;
      bvalid_q <= 1'b0;
      bresp_q <= RespOkay;
      rvalid_q <= 1'b0;
      rresp_q <= RespOkay;
      rdata_q <= '0;
      scratch_q <= '0;
    end else begin
      alive_q <= 1'b1;

      if (aw_take) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axi_awaddr;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axi_wdata;
        w_strb_q <= s_axi_wstrb;
      end
      if (ar_take) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= s_axi_araddr;
      end

      case (state_q)
        StIdle: begin
          if (start_write || start_read) begin
            is_write_q <= start_write;
            if (start_write) begin
              aw_held_q <= 1'b0;
              w_held_q  <= 1'b0;
            end else begin
              ar_held_q <= 1'b0;
            end
            if (start_route.dest == DestUnit) begin
              state_q <= StBus;
              select_q <= NumTargets'(1) << start_route.target;
              req_addr_q <= start_offset;
              req_wdata_q <= start_write ? w_data_q : '0;
              req_wstrb_q <= start_write ? w_strb_q : '0;
            end else begin
              state_q <= StResp;
              if (start_write) begin
                bvalid_q <= 1'b1;
                bresp_q  <= local_resp;
                if ((local_resp == RespOkay) && (start_offset == AddrScratch)) begin
                  scratch_q <= w_data_q;
                end
              end else begin
                rvalid_q <= 1'b1;
                rresp_q  <= local_resp;
                rdata_q  <= (local_resp == RespOkay) ? global_value : '0;
              end
            end
          end
        end
        StBus: begin
          if (bus_rsp.ack) begin
            state_q  <= StResp;
            select_q <= '0;
            if (is_write_q) begin
              bvalid_q <= 1'b1;
              bresp_q  <= bus_rsp.err ? RespSlvErr : RespOkay;
            end else begin
              rvalid_q <= 1'b1;
              rresp_q  <= bus_rsp.err ? RespSlvErr : RespOkay;
              rdata_q  <= bus_rsp.err ? '0 : bus_rsp.rdata;
            end
          end
        end
        default: begin
          if (response_done) begin
            state_q  <= StIdle;
            bvalid_q <= 1'b0;
            rvalid_q <= 1'b0;
          end
        end
      endcase
    end
  end

  // register bus fan-out, only the addressed target sees valid
  always_comb begin
    for (int target = 0; target < NumTargets; target++) begin
      reg_req_o[target] = '0;
      reg_req_o[target].valid = select_q[target];
      reg_req_o[target].write = is_write_q;
      reg_req_o[target].addr = req_addr_q;
      reg_req_o[target].wdata = req_wdata_q;
      reg_req_o[target].wstrb = req_wstrb_q;
    end
  end

  assign s_axi_bvalid = bvalid_q;
  assign s_axi_bresp  = bresp_q;
  assign s_axi_rvalid = rvalid_q;
  assign s_axi_rresp  = rresp_q;
  assign s_axi_rdata  = rdata_q;

  // verilator lint_off UNUSEDSIGNAL
  // protection bits carry nothing this slave uses
  logic [5:0] unused_prot;
  assign unused_prot = {s_axi_awprot, s_axi_arprot};
  // verilator lint_on UNUSEDSIGNAL

  // host side of the handshakes
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ))
  else $error("awvalid dropped or awaddr changed before awready");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ))
  else $error("wvalid dropped or write data changed before wready");
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ))
  else $error("arvalid dropped or araddr changed before arready");

  // slave side of the handshakes
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ))
  else $error("bvalid dropped or bresp changed before bready");
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rdata
  ))
  else $error("rvalid dropped or read data changed before rready");
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_ni) !(s_axi_bvalid && s_axi_rvalid))
  else $error("write and read responses at once");

  // register bus
  a_one_target :
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(select_q))
  else $error("more than one register target selected");
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (state_q == StBus) && !bus_rsp.ack |=> (state_q == StBus) && $stable(
      select_q
  ) && $stable(
      req_addr_q
  ) && $stable(
      req_wdata_q
  ) && $stable(
      req_wstrb_q
  ) && $stable(
      is_write_q
  ))
  else $error("register request changed before ack");

  for (genvar target = 0; target < NumTargets; target++) begin : gen_target_checks
    a_ack_addressed :
    assert property (@(posedge clk) disable iff (!rst_ni)
      reg_rsp_i[target].ack |-> select_q[target])
    else $error("ack from a target that was not addressed");
  end

endmodule
