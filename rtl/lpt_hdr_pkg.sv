package lpt_hdr_pkg;

  localparam int unsigned BeatW = 14;
  localparam int unsigned PosW = 17;
  localparam int unsigned HdrPosW = 7;
  localparam int unsigned AddrW = 48;

  // classification, one counter each after the frame counter
  typedef enum logic [3:0] {
    ClassAccepted = 4'd0,
    ClassEthertype = 4'd1,
    ClassIpHeader = 4'd2,
    ClassLength = 4'd3,
    ClassFragment = 4'd4,
    ClassProtocol = 4'd5,
    ClassTcp = 4'd6,
    ClassChecksum = 4'd7,
    ClassUdpLength = 4'd8,
    ClassGroup = 4'd9,
    ClassShort = 4'd10,
    ClassTcpHeader = 4'd11
  } class_e;
  localparam int unsigned NumClasses = 12;

  // frame layout from the header walk, valid from beat 4
  typedef struct packed {
    logic [AddrW-1:0] dest_addr;
    logic [3:0] ihl;
    logic [15:0] total_length;
    logic [HdrPosW-1:0] ip_start;
    logic [HdrPosW-1:0] udp_start;
    logic [3:0] port_beat;
    logic port_high;
    logic [3:0] first_beat;
    logic [2:0] pay_start;
    logic [BeatW-1:0] last_beat;
    logic [2:0] pay_end;
    logic [15:0] udp_expect;
    logic nonempty;
  } hdr_layout_t;

  // header checks of the current beat and the checksum so far
  typedef struct packed {
    logic   fail;
    class_e cause;
    logic   tcp;
    logic   checksum_ok;
  } hdr_check_t;

endpackage
