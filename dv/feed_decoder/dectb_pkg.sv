package dectb_pkg;

  import lpt_pkg::*;

  localparam int ResetEnd = 4;
  localparam int Calibration = 10;
  localparam int PostResetSlack = 2;
  localparam logic [13:0] CalibAddr = 14'h024;
  localparam logic [13:0] RecordsAddr = 14'h214;
  localparam int MaxLatency = 2;
  localparam int Watchdog = 4000;

  typedef struct {
    int cyc;
    pbeat_t beat;
  } stim_beat_t;

  typedef struct {
    int cyc;
    vbus_t vbus;
  } stim_vbus_t;

  typedef struct {
    int cyc;
    vsb_t vsb;
  } stim_vsb_t;

  typedef struct {
    int cyc;
    logic level;
  } stim_level_t;

  typedef struct {
    int sched;
    logic write;
    logic [13:0] addr;
    logic [31:0] wdata;
  } stim_op_t;

  typedef struct {
    int cyc;
    msg_kind_e kind;
    logic [ChanW-1:0] channel;
    logic [FrameIdW-1:0] frame_id;
    tod_t stamp;
    logic [InstIdW-1:0] inst_id;
    logic [PriceW-1:0] price;
    logic [SizeW-1:0] size;
    logic [7:0] side;
    logic fill;
    logic [SeqW-1:0] seq;
    logic [LoadCountW-1:0] load_count;
    bit optional;
  } exp_record_t;

  typedef struct {
    int cyc;
    logic [7:0] code;
    logic [47:0] data;
  } exp_event_t;

  typedef struct {
    int cyc;
    resp_t resp;
  } exp_resp_t;

  typedef struct {
    int cyc;
    logic [FrameIdW-1:0] frame_id;
  } exp_flag_t;

  typedef struct {
    int cyc;
    logic [FrameIdW-1:0] frame_id;
    logic [3:0] cause;
  } exp_lost_t;

  typedef struct {
    int cyc;
    logic [7:0] value;
  } exp_mask_t;

  typedef struct {
    int index;
    int cyc;
    logic err;
    logic [31:0] rdata;
    int check;
    int slack;
  } exp_access_t;

  // stimulus
  stim_beat_t beats[$];
  stim_vbus_t verdicts[$];
  stim_vsb_t scoreboards[$];
  stim_level_t links[$];
  stim_level_t resets[$];
  stim_op_t ops[$];
  int end_cycle = -1;

  // expected results of port 0 (slot 0) and port 2 (slot 1)
  localparam int NumSlots = 2;
  exp_record_t records[NumSlots][$];
  exp_event_t events[NumSlots][$];
  exp_mask_t inhibits[NumSlots][$];
  exp_mask_t pulses[NumSlots][$];
  exp_access_t accesses[NumSlots][$];
  exp_resp_t responses[NumSlots][$];
  exp_flag_t flags[NumSlots][$];
  exp_lost_t losts[NumSlots][$];
  int optional_records[NumSlots];

  function automatic void load_stimulus(string name);
    int fd;
    int got;
    string tag;
    int cyc;
    logic [63:0] data;
    logic [79:0] stamp;
    logic [3:0] frame_id;
    logic [3:0] channel;
    logic [1:0] kind;
    logic [2:0] pay_start;
    logic [2:0] pay_end;
    logic sof, eof, pay, pay_first, pay_last;
    logic line;
    logic start, done, good;
    logic [3:0] start_id, done_id;
    logic [15:0] pending, bad;
    logic level, write;
    logic [13:0] addr;
    logic [31:0] wdata;
    stim_beat_t beat;

    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    while (!$feof(fd)) begin
      tag = "";
      got = $fscanf(fd, "%s", tag);
      if (got != 1) break;
      case (tag)
        "B": begin
          got = $fscanf(fd, "%d %d %d %h %h %h %h %h %d %d %d %d %d %d", cyc, sof, eof, data,
                        frame_id, stamp, channel, kind, pay, pay_first, pay_start, pay_last,
                        pay_end, line);
          if (got != 14) $fatal(1, "bad beat line in %s", name);
          beat.cyc = cyc;
          beat.beat = '0;
          beat.beat.valid = 1'b1;
          beat.beat.sof = sof;
          beat.beat.eof = eof;
          beat.beat.data = data;
          beat.beat.frame_id = frame_id;
          beat.beat.stamp = stamp;
          beat.beat.channel = channel;
          beat.beat.line = line_e'(line);
          beat.beat.kind = pay_kind_e'(kind);
          beat.beat.pay = pay;
          beat.beat.pay_first = pay_first;
          beat.beat.pay_start = pay_start;
          beat.beat.pay_last = pay_last;
          beat.beat.pay_end = pay_end;
          beats.push_back(beat);
        end
        "V": begin
          got = $fscanf(fd, "%d %d %h %d %h %d", cyc, start, start_id, done, done_id, good);
          if (got != 6) $fatal(1, "bad verdict line in %s", name);
          verdicts.push_back('{cyc: cyc, vbus: '{start: start, start_id: start_id, done: done,
                                                   done_id: done_id, good: good}});
        end
        "S": begin
          got = $fscanf(fd, "%d %h %h", cyc, pending, bad);
          if (got != 3) $fatal(1, "bad scoreboard line in %s", name);
          scoreboards.push_back('{cyc: cyc, vsb: '{pending: pending, bad: bad}});
        end
        "L", "R": begin
          got = $fscanf(fd, "%d %d", cyc, level);
          if (got != 2) $fatal(1, "bad level line in %s", name);
          if (tag == "L") links.push_back('{cyc: cyc, level: level});
          else resets.push_back('{cyc: cyc, level: level});
        end
        "Q": begin
          got = $fscanf(fd, "%d %d %h %h", cyc, write, addr, wdata);
          if (got != 4) $fatal(1, "bad access line in %s", name);
          ops.push_back('{sched: cyc, write: write, addr: addr, wdata: wdata});
        end
        "E": begin
          got = $fscanf(fd, "%d", end_cycle);
          if (got != 1) $fatal(1, "bad end line in %s", name);
        end
        default: $fatal(1, "unknown line '%s' in %s", tag, name);
      endcase
    end
    $fclose(fd);
    if (end_cycle < 0) $fatal(1, "no end line in %s", name);
  endfunction

  function automatic void load_expected(string name, int slot);
    int fd;
    int got;
    string tag;
    int cyc;
    int index;
    int check;
    int slack;
    int optional;
    logic [2:0] kind;
    logic [3:0] channel, frame_id;
    logic [79:0] stamp;
    logic [31:0] inst_id, price, size, rdata;
    logic [7:0] side, code, value;
    logic fill;
    logic [63:0] seq;
    logic [7:0] load_count;
    logic [47:0] data;
    logic err;
    exp_record_t record;
    resp_t resp;
    logic [63:0] order_id;
    logic [31:0] leaves;
    int cause;

    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    optional_records[slot] = -1;
    while (!$feof(fd)) begin
      tag = "";
      got = $fscanf(fd, "%s", tag);
      if (got != 1) break;
      case (tag)
        "T": begin
          got = $fscanf(fd, "%d %d %h %h %h %h %h %h %h %d %h %h %d", cyc, kind, channel, frame_id,
                        stamp, inst_id, price, size, side, fill, seq, load_count, optional);
          if (got != 13) $fatal(1, "bad record line in %s", name);
          record.cyc = cyc;
          record.kind = msg_kind_e'(kind);
          record.channel = channel;
          record.frame_id = frame_id;
          record.stamp = stamp;
          record.inst_id = inst_id;
          record.price = price;
          record.size = size;
          record.side = side;
          record.fill = fill;
          record.seq = seq;
          record.load_count = load_count;
          record.optional = optional != 0;
          records[slot].push_back(record);
        end
        "V": begin
          got = $fscanf(fd, "%d %h %h", cyc, code, data);
          if (got != 3) $fatal(1, "bad event line in %s", name);
          events[slot].push_back('{cyc: cyc, code: code, data: data});
        end
        "I", "P": begin
          got = $fscanf(fd, "%d %h", cyc, value);
          if (got != 2) $fatal(1, "bad mask line in %s", name);
          if (tag == "I") inhibits[slot].push_back('{cyc: cyc, value: value});
          else pulses[slot].push_back('{cyc: cyc, value: value});
        end
        "A": begin
          got = $fscanf(fd, "%d %d %d %h %d %d", index, cyc, err, rdata, check, slack);
          if (got != 6) $fatal(1, "bad access line in %s", name);
          accesses[slot].push_back('{index: index, cyc: cyc, err: err, rdata: rdata, check: check,
                                     slack: slack});
        end
        "R": begin
          got = $fscanf(fd, "%d %d %h %h %h %h %h %h", cyc, kind, frame_id, stamp, order_id, price,
                        size, leaves);
          if (got != 8) $fatal(1, "bad response line in %s", name);
          resp = '0;
          resp.valid = 1'b1;
          resp.kind = msg_kind_e'(kind);
          resp.frame_id = frame_id;
          resp.stamp = stamp;
          resp.order_id = order_id;
          resp.price = price;
          resp.size = size;
          resp.leaves = leaves;
          responses[slot].push_back('{cyc: cyc, resp: resp});
        end
        "F": begin
          got = $fscanf(fd, "%d %h", cyc, frame_id);
          if (got != 2) $fatal(1, "bad flag line in %s", name);
          flags[slot].push_back('{cyc: cyc, frame_id: frame_id});
        end
        "L": begin
          got = $fscanf(fd, "%d %h %d", cyc, frame_id, cause);
          if (got != 3) $fatal(1, "bad lost line in %s", name);
          losts[slot].push_back('{cyc: cyc, frame_id: frame_id, cause: cause});
        end
        "O": begin
          got = $fscanf(fd, "%d", optional_records[slot]);
          if (got != 1) $fatal(1, "bad optional line in %s", name);
        end
        default: $fatal(1, "unknown line '%s' in %s", tag, name);
      endcase
    end
    $fclose(fd);
    if (optional_records[slot] < 0) $fatal(1, "no optional line in %s", name);
  endfunction

endpackage
