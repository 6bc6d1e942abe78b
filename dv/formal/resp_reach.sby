[tasks]
mac
parser
parser3
decoder
decoder_reach
session
session_reach

[options]
mac: mode prove
parser: mode prove
parser3: mode prove
decoder: mode prove
session: mode prove
decoder_reach: mode cover
decoder_reach: depth 24
session_reach: mode cover
session_reach: depth 24

[engines]
mac: abc pdr
parser: abc pdr
parser3: abc pdr
decoder: abc pdr
session: abc pdr
decoder_reach: smtbmc yices
session_reach: smtbmc yices

[script]
# receive mac
mac: read_slang --ignore-assertions lpt_pkg.sv lpt_crc_pkg.sv lpt_rx_mac.sv --top lpt_rx_mac
mac: read_slang lpt_pkg.sv lpt_frame_monitor_formal.sv lpt_rx_mac_reach_formal.sv --top lpt_rx_mac_reach_formal
mac: hierarchy -top lpt_rx_mac_reach_formal
mac: flatten
# the frame length limit takes any value in any cycle, which covers every register write
mac: cutpoint lpt_rx_mac_reach_formal/w:u_dut.max_length_q
mac: prep -top lpt_rx_mac_reach_formal

# header parser of port 2
parser: read_slang --ignore-assertions -G Port=2 lpt_pkg.sv lpt_hdr_pkg.sv lpt_hdr_groups.sv lpt_hdr_tcp.sv lpt_hdr_walk.sv lpt_hdr_regs.sv lpt_hdr_parser.sv --top lpt_hdr_parser
parser: read_slang lpt_pkg.sv lpt_frame_monitor_formal.sv lpt_hdr_parser_reach_formal.sv --top lpt_hdr_parser_reach_formal
parser: hierarchy -top lpt_hdr_parser_reach_formal
parser: flatten
# the group table matches udp frames only, so its answers are left free
parser: cutpoint lpt_hdr_parser_reach_formal/w:u_dut.gen_groups.u_groups.hit_o lpt_hdr_parser_reach_formal/w:u_dut.gen_groups.u_groups.channel_o lpt_hdr_parser_reach_formal/w:u_dut.gen_groups.u_groups.rdata_o
parser: prep -top lpt_hdr_parser_reach_formal

# header parser of port 3, which has no group table
parser3: read_slang --ignore-assertions -G Port=3 lpt_pkg.sv lpt_hdr_pkg.sv lpt_hdr_groups.sv lpt_hdr_tcp.sv lpt_hdr_walk.sv lpt_hdr_regs.sv lpt_hdr_parser.sv --top lpt_hdr_parser
parser3: read_slang lpt_pkg.sv lpt_frame_monitor_formal.sv lpt_hdr_parser_reach_formal.sv --top lpt_hdr_parser_reach_formal
parser3: hierarchy -top lpt_hdr_parser_reach_formal
parser3: prep -top lpt_hdr_parser_reach_formal

# response stream of the port 2 decoder
decoder: read_slang --ignore-assertions lpt_pkg.sv lpt_feed_resp.sv --top lpt_feed_resp
decoder_reach: read_slang --ignore-assertions lpt_pkg.sv lpt_feed_resp.sv --top lpt_feed_resp
decoder: read_slang lpt_pkg.sv lpt_frame_monitor_formal.sv lpt_feed_resp_reach_formal.sv --top lpt_feed_resp_reach_formal
decoder_reach: read_slang lpt_pkg.sv lpt_frame_monitor_formal.sv lpt_feed_resp_reach_formal.sv --top lpt_feed_resp_reach_formal
decoder_reach: chformal -assert -remove
decoder: prep -top lpt_feed_resp_reach_formal
decoder_reach: prep -top lpt_feed_resp_reach_formal

# order session
session: read_slang --ignore-assertions lpt_pkg.sv lpt_tcp_session.sv --top lpt_tcp_session
session_reach: read_slang --ignore-assertions lpt_pkg.sv lpt_tcp_session.sv --top lpt_tcp_session
session: read_slang lpt_pkg.sv lpt_frame_monitor_formal.sv lpt_tcp_session_reach_formal.sv --top lpt_tcp_session_reach_formal
session_reach: read_slang lpt_pkg.sv lpt_frame_monitor_formal.sv lpt_tcp_session_reach_formal.sv --top lpt_tcp_session_reach_formal
session: hierarchy -top lpt_tcp_session_reach_formal
session_reach: hierarchy -top lpt_tcp_session_reach_formal
session: flatten
session_reach: flatten
session: cd lpt_tcp_session_reach_formal
session_reach: cd lpt_tcp_session_reach_formal
session: connect -set pending u_dut.pending_q
session_reach: connect -set pending u_dut.pending_q
session: cd ..
session_reach: cd ..
session: prep -top lpt_tcp_session_reach_formal
session_reach: chformal -assert -remove
session_reach: prep -top lpt_tcp_session_reach_formal

[files]
rtl/lpt_pkg.sv
rtl/lpt_crc_pkg.sv
rtl/lpt_rx_mac.sv
rtl/lpt_hdr_pkg.sv
rtl/lpt_hdr_groups.sv
rtl/lpt_hdr_tcp.sv
rtl/lpt_hdr_walk.sv
rtl/lpt_hdr_regs.sv
rtl/lpt_hdr_parser.sv
rtl/lpt_feed_resp.sv
rtl/lpt_tcp_session.sv
dv/formal/lpt_frame_monitor_formal.sv
dv/formal/lpt_rx_mac_reach_formal.sv
dv/formal/lpt_hdr_parser_reach_formal.sv
dv/formal/lpt_feed_resp_reach_formal.sv
dv/formal/lpt_tcp_session_reach_formal.sv
