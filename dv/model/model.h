#ifndef LPT_MODEL_INTERNAL_H
#define LPT_MODEL_INTERNAL_H

#include <stdint.h>
#include <stddef.h>

#include "lpt_model.h"
#include "lpt_regs.h"

/* register fields from the generated register header */
#define REGION(name) ((int)(LPT_##name##_BASE >> 16))
#define REG(name) ((int)LPT_##name)
#define FIELD(reg, field, value) \
  (((uint32_t)(value) & LPT_##reg##_##field##_MASK) >> LPT_##reg##_##field##_SHIFT)

typedef __int128 i128;
typedef unsigned __int128 u128;

/* a lies after b in the order of a channel's sequence numbers, which run modulo 2^64. Numbers exactly 2^63 apart
   each lie after the other. */
static inline int seq_after(uint64_t a, uint64_t b)
{
  return (int)((b - a) >> 63);
}

/* engine sizes */
#define NUM_PORTS 3
#define NUM_LINKS 4
#define ORDER_PORT1 3
#define NUM_SESSIONS 2
#define NUM_CASH 2
#define FUT_PORT 2
#define MAX_INDICES 8
#define MAX_CONTRACTS 8
#define MAX_CONSTITUENTS 1024
#define NUM_SLOTS 4096
#define NUM_CHANNELS 16
#define NUM_FRAME_IDS 16
#define NUM_TEMPLATES 16
#define NUM_GROUPS 64
#define NUM_ENTRIES 64
#define NUM_BUCKETS 1024
#define NUM_WAYS 4

/* pipeline offsets from the trigger cycle */
#define OFF_RECORD 7
#define OFF_DECISION 18
#define LAT_DECISION 7
#define LAT_TOTAL 29

/* csr: a write handshake in h puts its request on the bus from h + 2 */
#define CSR_REQ 2

#define FRAME_BUF 65552
#define FRAME_RING 256
#define HIBER_LIMIT 97

/* verdict broadcast after the mac's own verdict, and the flags that join it */
#define VERDICT_DELAY 4
#define FLAG_WINDOW 3
#define DECODER_FLAG_DELAY 1

/* event codes */
#define EV_LINK_DOWN 0x01
#define EV_LINK_UP 0x02
#define EV_HI_BER 0x03
#define EV_SEQ_GAP 0x10
#define EV_MALFORMED 0x11
#define EV_BAD_VERDICT 0x12
#define EV_RANGE_OPEN 0x14
#define EV_RANGE_FILLED 0x15
#define EV_RANGE_FAULT 0x16
#define EV_TABLE_ERROR 0x21
#define EV_RISK_REFUSE 0x30
#define EV_KILL 0x31
#define EV_RESP_QUEUE_FULL 0x32
#define EV_RELEASE_MISMATCH 0x33
#define EV_ORDER_POISONED 0x40

#define EV_SRC_PCS 0
#define EV_SRC_DECODER 3
#define EV_SRC_LOOKUP 6
#define EV_SRC_RISK 8
#define EV_SRC_ORDER_TX 9
#define EV_SRC_SESSION 10
#define EV_SRC_RISK_ALERT 11
#define EV_SRC_PCS3 12
#define EV_SRC_RESP_DECODER 13
#define EV_SRC_SESSION1 14
#define EV_SRC_ORDER_TX1 15
#define EV_SRC_FAILOVER 16

#define EV_SEGMENT 0x50
#define EV_SESSION_HALT 0x51
#define EV_SESSION_DOWN 0x52
#define EV_FAILOVER 0x53
#define EV_NO_STANDBY 0x54
#define EV_HOST_SWITCH 0x55
#define EV_SWITCH_REFUSED 0x56
#define EV_SESSION_STANDBY 0x57

enum msg_kind { KIND_IGNORE = 0, KIND_CASH = 1, KIND_FUTURES = 2, KIND_ACCEPTED = 3,
                KIND_FILL = 4, KIND_DONE = 5, KIND_CANCEL = 6, KIND_REJECT = 7 };

enum field_id { FLD_ID = 0, FLD_PRICE, FLD_SIZE, FLD_SIDE, FLD_ORDER_ID, FLD_LEAVES, NUM_FIELDS };

/* time of day */
typedef struct {
  uint64_t sec;
  uint32_t ns;
} tod_t;

typedef struct {
  int64_t cycle;
  uint64_t sec;
  uint64_t t;
  uint64_t incr;
} tod_seg_t;

/* one received frame, kept for verdict holders */
typedef struct {
  int64_t number;
  int id;
  int64_t start_cycle;
  int64_t verdict_cycle;
  int good;
  int closed;
  int64_t own_verdict_cycle;
  int64_t flag_cycle;
  int done_dropped;
  /* the scoreboard has the frame's own done from sb_cycle on, whatever the broadcast shows, and a done put back
     late is bad */
  int64_t sb_cycle;
  int late;
} frame_rec_t;

typedef struct {
  int valid;
  int kind;
  int enable[NUM_FIELDS];
  int offset[NUM_FIELDS];
  int extent;
} template_t;

typedef struct {
  uint64_t committed;
  uint64_t speculative;
} channel_t;

/* per-port front end: pcs, mac, parser, decoder */
typedef struct {
  int port;
  int64_t known;

  /* pcs */
  int lock;
  int sh_cnt;
  int sh_bad;
  int status_lock;
  int status_hiber;
  int hiber;
  int ber_cnt;
  int64_t ber_window_start;
  uint32_t hiber_timer;

  /* mac */
  int in_frame;
  int drop_rest;
  int next_id;
  int64_t frame_number;
  int len;
  uint32_t crc;
  int bad_code;
  int bad_preamble;
  tod_t stamp;
  uint8_t buf[FRAME_BUF];
  int64_t beat_cycle[FRAME_BUF / 8 + 2];
  int max_len;
  frame_rec_t ring[FRAME_RING];

  /* decoder */
  template_t tmpl[NUM_TEMPLATES];
  template_t staging;
  int type_valid[NUM_TEMPLATES];
  int type_value[NUM_TEMPLATES];
  uint64_t seq_load;
  channel_t chan[NUM_CHANNELS];

  /* counters */
  int64_t count_frames_good;
  int64_t count_frames_bad;
  int64_t count_records;
  int64_t count_gaps;
  int64_t count_malformed;
  int64_t count_dups;
  int64_t count_bad_verdicts;
  int64_t count_hdr_drops;
} port_t;

/* cash and futures records reaching the back end */
typedef struct {
  int kind;
  int port;
  int channel;
  int fid;
  int64_t frame;
  tod_t stamp;
  uint32_t inst_id;
  int32_t price;
  uint32_t size;
  int side;
  int64_t t;
  int contract;
  int line;
  int fill;
  uint64_t seq;
  int load_count;
} record_t;

typedef struct {
  int valid;
  uint32_t id;
  int slot;
} way_t;

typedef struct {
  int constituent;
  int price_row;
  int member_valid[4];
  int member_index[4];
  int member_row[4];
} slot_rec_t;

typedef struct {
  int valid;
  int fid;
  int64_t frame;
  tod_t stamp;
} trig_frame_t;

typedef struct {
  int32_t bid_px;
  uint32_t bid_sz;
  int32_t ask_px;
  uint32_t ask_sz;
} book_t;

/* number, load count and known bit of one book side */
typedef struct {
  uint64_t seq;
  int load_count;
  int known;
} book_seq_t;

typedef struct {
  int enable;
  int index;
  int shift;
  int32_t ratio;
  uint32_t cooldown;
  int64_t buy_thr;
  int64_t sell_thr;
  int64_t hyst;
  int32_t aggr;
  uint32_t clip;
  int armed_buy;
  int armed_sell;
  int64_t hold_until;
  uint32_t lo_stage[3];
} contract_cfg_t;

typedef struct {
  int valid;
  int contract;
  int side;
  int32_t price;
  uint32_t qty;
  trig_frame_t trig[NUM_PORTS];
  int trig_port;
  int index;
  int64_t index_term;
  int64_t basis;
  int64_t fair;
  book_t book;
  int64_t decision_cycle;
} order_req_t;

typedef struct {
  order_req_t req;
  uint64_t order_id;
  int entry;
  int64_t pass_cycle;
  int session;
} order_t;

/* predicted order on the wire */
typedef struct {
  order_t order;
  uint8_t frame[LPT_MODEL_FRAME_MAX];
  int length;
  int64_t tx_cycle;
  int pad_beats;
  int fcs_inverted;
  int64_t ready_cycle;
  tod_t tx_stamp;
  uint32_t tcp_seq;
  int host;
  int port;
  int taken;
  int resolve;
  int report_index;
} order_out_t;

typedef struct {
  int64_t cycle;
  int count;
  int status;
  int session;
  uint64_t beats[16];
} report_t;

/* heap event */
typedef struct {
  int64_t cycle;
  int prio;
  int64_t seq;
  int type;
  int a;
  int b;
  int64_t c;
  uint64_t d;
  void *ptr;
} event_t;

enum ev_prio {
  PRIO_HOST = 0,
  PRIO_TABLE = 1,
  PRIO_FAULT = 2,
  PRIO_LOOKUP = 3,
  PRIO_LANE = 4,
  PRIO_BOOK = 5,
  PRIO_DECIDE = 6,
  PRIO_RISK = 7,
  PRIO_TX = 8
};

enum ev_type {
  EVT_FAULT,
  EVT_CASH_RECORD,
  EVT_LANE_OP,
  EVT_FUT_RECORD,
  EVT_DECIDE,
  EVT_RISK,
  EVT_FAULT_CLEAR,
  EVT_BOOK_CLEAR,
  EVT_REG,
  EVT_LANE_RETRY,
  EVT_EST_WAIT,
  EVT_SWAP,
  EVT_RELEASE,
  EVT_TX_START,
  EVT_TX_CHECK,
  EVT_TX_END,
  EVT_KILL,
  EVT_BUCKET_WAIT,
  EVT_FUT_MATCH,
  EVT_KILL_LOG,
  EVT_PURGE_LEAVE,
  EVT_HOST_TRY,
  EVT_HOST_END,
  EVT_SENT,
  EVT_RESP_JUDGE,
  EVT_RESP_TOTALS,
  EVT_FILL_BLOCK,
  EVT_FO_FAIL,
  EVT_FO_CMD,
  EVT_FO_ENABLE,
  EVT_FO_STEP,
  EVT_TX_ARRIVE
};

/* host operation of an estimator lane */
typedef struct {
  int op;
  int lane;
  int slot;
  int32_t value;
  int reload;
  int bank;
  int index;
  slot_rec_t rec;
  int mask;
  record_t feed;
  int is_feed;
  uint64_t seq;
  int load_count;
} lane_op_t;

typedef struct {
  int num_indices;
  int num_constituents;
  int num_contracts;
  int64_t reset_cycle;
  int64_t ready_cycle;
  int64_t input_cycle;
  int64_t given;
  int64_t processed;
  int64_t stepped;
  int64_t event_seq;

  event_t *heap;
  int heap_len;
  int heap_cap;

  port_t port[NUM_LINKS];

  /* time */
  tod_seg_t tod[64];
  int tod_len;
  uint64_t set_ns;
  uint64_t set_sec;
  uint32_t incr_frac_stage;
  uint32_t incr_ns_stage;
  int32_t offset_ns;
  int32_t offset_sec;

  /* lookup */
  uint32_t seed[NUM_CASH][2];
  way_t bucket[NUM_CASH][2][NUM_BUCKETS][NUM_WAYS];
  way_t way_stage[NUM_CASH][NUM_WAYS];
  int64_t lookup_misses[NUM_CASH];
  int64_t lookup_errors[NUM_CASH];

  /* estimator */
  slot_rec_t slot_rec[NUM_CASH][NUM_SLOTS];
  int32_t price[NUM_CASH][MAX_INDICES * MAX_CONSTITUENTS];
  uint16_t tag[NUM_CASH][MAX_INDICES * MAX_CONSTITUENTS];
  uint64_t row_seq[NUM_CASH][MAX_INDICES * MAX_CONSTITUENTS];
  uint8_t row_load_count[NUM_CASH][MAX_INDICES * MAX_CONSTITUENTS];
  int32_t weight[NUM_CASH][MAX_INDICES][MAX_CONSTITUENTS][2];
  uint16_t epoch[NUM_CASH];
  i128 acc[MAX_INDICES][2];
  int active[MAX_INDICES];
  int32_t est_stage_slot;
  int32_t est_stage_value;
  uint64_t est_stage_seq;
  int est_stage_load_count;
  slot_rec_t est_stage_rec;
  int64_t last_host_entry;
  int64_t index_checks;

  /* book */
  int ct_valid[MAX_CONTRACTS];
  uint32_t ct_id[MAX_CONTRACTS];
  book_t book[MAX_CONTRACTS];
  book_seq_t book_seq[MAX_CONTRACTS][2];

  /* decision */
  contract_cfg_t ct[MAX_CONTRACTS];
  int64_t basis[MAX_CONTRACTS];

  /* per decision cycle inputs */

  /* risk */
  int kill;
  int halt;
  int64_t kill_pulse_cycle;
  uint32_t max_size;
  uint32_t collar;
  uint32_t bucket_interval;
  uint32_t bucket_depth;
  uint32_t tokens;
  int64_t bucket_cycle;
  uint32_t bucket_counter;
  uint64_t entry_open;
  uint64_t entry_intx;
  int64_t entry_visible[NUM_ENTRIES];
  uint64_t entry_counter[NUM_ENTRIES];
  int queue_full;
  int entry_contract[NUM_ENTRIES];
  int entry_side[NUM_ENTRIES];
  uint64_t entry_qty[NUM_ENTRIES];
  int entry_session[NUM_ENTRIES];
  int entry_orphan[NUM_ENTRIES];
  int entry_poisoned[NUM_ENTRIES];
  int64_t entry_orphan_from[NUM_ENTRIES];
  int entry_orphan_counted[NUM_ENTRIES];
  uint32_t limit[MAX_CONTRACTS];
  int64_t position[MAX_CONTRACTS];
  uint32_t pos_stage[MAX_CONTRACTS];
  uint64_t open_buy[MAX_CONTRACTS];
  uint64_t open_sell[MAX_CONTRACTS];
  uint64_t order_counter;
  uint32_t release_stage;
  uint64_t host_id;
  uint32_t host_qty;
  int32_t host_price;
  int64_t host_released;
  int64_t stray_releases;
  int64_t release_mismatch;
  int64_t passed;
  int64_t refused;

  /* outputs */
  order_out_t *orders;
  int64_t orders_base;
  int orders_len;
  int orders_cap;
  int orders_head;
  report_t *events;
  int events_len;
  int events_cap;
  int events_head;
  report_t *reports;
  int reports_len;
  int reports_cap;
  int reports_head;

  /* records that left the decoders, kept for the self-test */
  record_t *rec_log;
  int rec_log_len;
  int rec_log_cap;
  int rec_log_on;

  int64_t event_drops;
  int64_t report_drops;

  /* failures other than release halts can occur, so sessions are looked at every cycle */
  int poll;

  /* checks */
  int errors;
  char last_error[256];
} model_t;

extern model_t *M;

/* util */
uint32_t crc32_update(uint32_t crc, const uint8_t *data, size_t len);
uint32_t crc32_frame(const uint8_t *data, size_t len);
uint32_t csum_add(uint32_t sum, const uint8_t *data, size_t len);
uint16_t csum_fold(uint32_t sum);
uint32_t lookup_hash(int bank, uint32_t id, uint32_t seed);
i128 wrap80(i128 v);
i128 sat_bits(i128 v, int bits);
i128 asr(i128 v, int n);
int64_t fair_value(i128 index, int shift, int32_t ratio, int64_t basis, int64_t *term48,
                   i128 *term56);
void model_error(const char *fmt, ...);
void model_note(const char *fmt, ...);
void model_lock(void);
void model_unlock(void);

/* time */
void tod_reset(int64_t cycle);
tod_t tod_at(int64_t cycle);

/* events */
void ev_push(int64_t cycle, int prio, int type, int a, int b, int64_t c, uint64_t d, void *ptr);
void run_until(int64_t limit);

/* front end */
void front_reset(void);
void block_decode(int sh, uint64_t payload, uint8_t *lane, uint8_t *ctrl);
void front_advance(int64_t cycle);
void front_block(int64_t cycle, int port, int sync_header, uint64_t payload);
void front_block_line(int64_t cycle, int port, int sync_header, uint64_t payload);
int front_holder_verdict(int port, int64_t frame, int64_t capture, int64_t *cycle, int *good);
void front_verdict_flag(int port, int64_t frame, int64_t cycle);
int front_link_up(int port, int64_t cycle);
void front_host_write(int64_t h, int region, int instance, int offset, uint32_t data);
void front_fault_apply(int port, int channel_mask, int64_t cycle);

/* back end */
void back_reset(void);
void back_event(event_t *ev);
void back_host_write(int64_t h, int region, int instance, int offset, uint32_t data);
void back_cash_record(const record_t *rec);
void back_fut_record(const record_t *rec);
int back_index_blocked(int index);
int back_contract_blocked(int contract);
int back_channel_fault(int port, int channel);
int back_channel_fault_at(int port, int channel, int64_t cycle);
void back_fill_block(int port, int channel, int open);
void fill_count(int unit, int id, int64_t from);
int64_t fill_counter_at(int unit, int id, int64_t x);

/* transmitter of each session's port, shared by orders and host frames */
int tx_port_free_for_host(int session, int64_t x);
void tx_port_claim(int session, int64_t free_from);
order_out_t *tx_out_slot(void);
void tx_session_take(int session, uint32_t *ident, uint32_t *seq, uint32_t *ack);
void tx_session_advance(int session, int64_t e, uint32_t amount);
void back_session_down(int session, int64_t d);

/* host frames */
#define HOST_REPORT_TYPE 0x05
#define HOST_REPORT_BEATS 3
void host_reset(void);
int host_reg_write(int session, int offset, uint32_t data, int64_t a);
int host_busy_of(int session, int64_t x);
int host_pending_of(int session, int64_t x);
void host_event(event_t *ev);
void host_note_request(int64_t q);
int host_busy(int64_t x);
int host_pending(int64_t x);
int64_t host_sent(void);
void log_event(int64_t cycle, int code, int source, uint64_t data);

/* basis filter */
void kal_reset(void);
void kal_capture(int64_t x, int contract, int64_t value, tod_t stamp, int fid);
void kal_host_write(int64_t a, int offset, uint32_t data);
void kal_to(int64_t y);
void kal_decision(int contract, i128 term, int64_t fair);
int64_t kal_counter(int id);
int kal_obs_status(int contract);
int kal_selftest(void);
int64_t front_frame_owner(int port, int id, int64_t x);
const frame_rec_t *front_frame(int port, int64_t number);
const frame_rec_t *front_frame_reuse(int port, int64_t number);
void front_drop_done(int port, int id);
void front_verdict_flag_late(int p, int64_t frame, int64_t cycle);

/* event log queues and stream */
void stream_reset(int64_t cycle);
void stream_enable_write(int64_t x, int enable);
void stream_tready(int64_t cycle, int tready);
void stream_to(int64_t x);
int stream_report_room(int64_t n);
int stream_next_event(int64_t now);
#define NUM_SIDE_QUEUES 3
void stream_side_record(int kind, int64_t cycle, const uint64_t *beats, int count);
void stream_side_record_of(int kind, int session, int64_t cycle, const uint64_t *beats, int count);
const uint64_t *stream_next_side(int64_t now, int kind, int *count, int64_t *cycle);
const uint64_t *stream_next_side_of(int64_t now, int kind, int session, int *count, int64_t *cycle);
int64_t stream_now(void);
int64_t stream_side_drops(int64_t now, int kind);

/* order session, response stream and response queue */
void session_reset(void);
void session_host_write(int64_t h, int offset, uint32_t data, int strobe);
int session_match(uint32_t src_ip, uint32_t dst_ip, int src_port, int dst_port, int64_t d);
int session_segment(int64_t frame, int fid, tod_t stamp, int64_t d, const uint8_t *tcp, int length, int *skip);
void session_payload_open(int64_t frame, int pay_start, int last_pay, int64_t first_cycle);
void session_payload_bytes(int64_t frame, int last_byte);
void front_decoder_event(int p, int64_t cycle, int code, uint64_t data);
void front_late_done(int p, int id, int64_t x);
int64_t front_done_cycle(int p, int id);
void session_parser_drop(int header, int64_t d);
/* port 2 counters of the parser (17 to 27) and the decoder (28 to 35), after the session's own ids */
enum {
  PORT_FRAMES = 17,
  PORT_ACCEPTED,
  PORT_DROP_ETHERTYPE,
  PORT_DROP_IP_HEADER,
  PORT_DROP_LENGTH,
  PORT_DROP_FRAGMENT,
  PORT_DROP_PROTOCOL,
  PORT_DROP_CHECKSUM,
  PORT_DROP_UDP_LENGTH,
  PORT_DROP_GROUP,
  PORT_SHORT,
  PORT_MESSAGES,
  PORT_DUPLICATES,
  PORT_TYPE_MISSES,
  PORT_GAPS,
  PORT_MALFORMED,
  PORT_RECORDS,
  PORT_BAD_VERDICTS,
  PORT_EVENT_DROPS,
  /* queue-full alerts moved to the next cycle by a kill or release mismatch event */
  ALERT_YIELDS
};
void session_port_count(int id, int64_t from);
void session_parser_clear(int64_t a);
void session_payload_end(int64_t frame, int last_byte, int ending_beat);
void resp_progress(int64_t n);
void session_tcp_checked(int64_t frame, int64_t c, int good);
uint32_t session_recv_ptr(int64_t x);
int session_halted(int64_t x);
void resp_reset(void);
void resp_host_write(int64_t a, int offset, uint32_t data);
void resp_event(event_t *ev);
int resp_queue_full(int64_t x);
int resp_overfill(int contract, int side, int64_t x);
uint64_t resp_pending(int contract, int side);
void risk_entry_release(int entry, int from_tx, int64_t x);

/* the same entry points for session 0 (port 2) or session 1 (port 3) */
void session_port_count_of(int session, int id, int64_t from);
void session_parser_drop_of(int session, int header, int64_t d);
void session_parser_clear_of(int session, int64_t a);
void session_host_write_of(int session, int64_t h, int offset, uint32_t data, int strobe);
int session_match_of(int session, uint32_t src_ip, uint32_t dst_ip, int src_port, int dst_port, int64_t d);
int session_segment_of(int session, int64_t frame, int fid, tod_t stamp, int64_t d, const uint8_t *tcp, int length,
                       int *skip);
void session_tcp_checked_of(int session, int64_t frame, int64_t c, int good);
uint32_t session_recv_ptr_of(int session, int64_t x);
int session_halted_of(int session, int64_t x);
void resp_host_write_of(int session, int64_t a, int offset, uint32_t data);
int resp_queue_full_of(int session, int64_t x);
void session_payload_open_of(int session, int64_t frame, int pay_start, int last_pay, int64_t first_cycle);
void session_payload_bytes_of(int session, int64_t frame, int last_byte);
void session_payload_end_of(int session, int64_t frame, int last_byte, int ending_beat);
void resp_progress_of(int session, int64_t n);
int resp_overfill_of(int session, int contract, int side, int64_t x);
uint64_t resp_pending_of(int session, int contract, int side);
void session_poll(int session, int64_t x);
void resp_host_command(int session, int64_t x, int fill, uint64_t id, uint32_t qty, int32_t price);
int64_t session_timer(int session, int64_t x);
uint32_t session_timeout(int session, int64_t x);

/* failover unit */
enum { SESS_DOWN = 0, SESS_STANDBY = 1, SESS_ACTIVE = 2 };
enum { FAIL_NONE = 0, FAIL_RESET, FAIL_CLOSE, FAIL_GAP, FAIL_LOST, FAIL_TIMEOUT, FAIL_LINK };
enum { RESOLVE_NONE = 0, RESOLVE_PURGED, RESOLVE_POISONED, RESOLVE_ORPHANED };
enum { FO_STANDBY = 1, FO_SWITCH = 2, FO_HALT_CLEAR = 3 };
/* per-session counters of the failover unit, transmitters, risk gate and port 3 parser */
enum { FO_CNT_FAILOVERS, FO_CNT_PURGED, FO_CNT_POISONED, FO_CNT_ORPHANED, FO_CNT_NOT_APPLIED, FO_CNT_PARSER_DROPS,
       FO_CNT_HOST_RESOLVED, FO_CNT_HOST_UNKNOWN, FO_NUM_COUNTERS };

/* session and not-applied bits of a response record */
#define RESP_REC_SESSION_BIT 20
#define RESP_REC_NOT_APPLIED_BIT 21
void fo_reset(void);
void fo_host_write(int64_t h, int offset, uint32_t data, int strobe);
void fo_enable_write(int64_t a, int enable);
void fo_command(int64_t a, int command, int target);
int fo_session_fail(int session, int64_t d, int cause);
int fo_taking(int session, int64_t d);
int fo_enabled(int64_t x);
int fo_route(int64_t p);
int fo_halted(int64_t p);
int fo_down(int session, int64_t x);
int fo_failed(int session, int64_t x);
int fo_state(int session, int64_t x);
int64_t fo_down_cycle(int session, int nth);
int64_t fo_latest_down(int session, int64_t x);
int fo_cause(int session, int64_t x);
int fo_link_up(int64_t x);
void fo_link_note(int64_t n);
int front_has_port3(void);
void fo_event(event_t *ev);
void fo_poll(int64_t x);
void fo_count(int session, int id, int64_t from);
int64_t fo_counter_at(int session, int id, int64_t x);

#endif
