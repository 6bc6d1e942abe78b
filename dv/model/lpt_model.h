#ifndef LPT_MODEL_H
#define LPT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LPT_MODEL_FRAME_MAX 2048

/* reset and configuration */
void lpt_model_reset(int num_indices, int num_constituents, int num_contracts);
void lpt_model_reset_at(long long cycle, int num_indices, int num_constituents, int num_contracts);
void lpt_model_ready(long long cycle);

/* inputs, in cycle order */
void lpt_model_rx_block(long long cycle, int port, int sync_header, long long payload);
void lpt_model_rx_block32(long long cycle, int port, int sync_header, int payload_lo, int payload_hi);
void lpt_model_rx_block_plain(long long cycle, int port, int sync_header, long long payload);
void lpt_model_rx_block_plain32(long long cycle, int port, int sync_header, int payload_lo,
                                int payload_hi);
void lpt_model_host_write(long long cycle, int address, int data);
void lpt_model_host_write_strobe(long long cycle, int address, int data, int strobe);
void lpt_model_advance(long long cycle);

/* predictions */
int lpt_model_next_order(long long now, unsigned char *frame, int *length, long long *tx_cycle,
                         int *pad_beats, int *fcs_inverted);
int lpt_model_next_report(long long now, long long *beats, int *count, long long *cycle);
int lpt_model_next_event(long long now, long long *beats, int *count, long long *cycle);
void lpt_model_axis_tready(long long cycle, int tready);
long long lpt_model_drops(int reports);

/* checks and counters */
int lpt_model_errors(void);
const char *lpt_model_last_error(void);
long long lpt_model_counter(int id);
long long lpt_model_index_value(int index, int bank, int word);
int lpt_model_order_count(void);
int lpt_model_fault_count(long long now, int port, int channel);
int lpt_model_fault(long long now, int port, int channel);
int lpt_model_tx_queue_count(long long now);

/* host frame reports (type 0x05), response records (0x03) and segment records (0x04) */
int lpt_model_next_record(long long now, int type, long long *beats, int *count, long long *cycle);
long long lpt_model_record_drops(long long now, int type);
int lpt_model_host_status(long long now);

/* order session: segment record counts by kind (id 0 to 7), RESP_APPLIED, RESP_DROPPED, RESP_IGNORED, RESP_LOST,
   the decoder's CNT_RESPONSES, RESP_LEVEL, and the port 2 parser's DROP_TCP and DROP_TCP_HEADER (8 to 15),
   responses judged in the cycle of a kill pulse (16), the other port 2 parser counters (17 to 27) and decoder
   counters (28 to 35), queue-full alerts moved by another alert (36), RESP_STATE, a done of the broadcast
   taken away, a done taken away that comes back in a later cycle, the cycle of a frame's done, the position and
   open quantities of a contract, and the receive pointer */
long long lpt_model_session_counter(long long now, int id);
int lpt_model_resp_state(long long now);
void lpt_model_drop_done(int port, int id);
void lpt_model_late_done(int port, int id, long long cycle);
long long lpt_model_done_cycle(int port, int id);
long long lpt_model_risk_total(long long now, int contract, int which);
uint32_t lpt_model_recv_ptr(long long now);

/* basis filter */
long long lpt_model_kalman_basis(long long now, int contract);
int lpt_model_kalman_state(long long now, int contract, int value, int word);
long long lpt_model_kalman_counter(long long now, int id);
int lpt_model_kalman_obs_status(long long now, int contract);
long long lpt_model_kalman_value(long long now, int contract, int which);
double lpt_model_kalman_accuracy(int which);

/* the session's committed pointer (0) and halt (1) in cycle now */
long long lpt_model_session_value(long long now, int which);

/* feed lines and gap fill: the fill state and speculative expected number of a channel in cycle now, by `which` */
enum {
  LPT_FILL_OPEN = 0,
  LPT_FILL_LINE = 1,
  LPT_FILL_LENGTH = 2,
  LPT_FILL_LOW = 3,
  LPT_FILL_HIGH = 4,
  LPT_FILL_DEADLINE = 5,
  LPT_FILL_BLOCKED = 6,
  LPT_FILL_LOAD_COUNT = 7,
  LPT_FILL_WINDOW = 8,
  LPT_FILL_SPECULATIVE = 9
};
long long lpt_model_fill_state(long long now, int port, int channel, int which);

/* per-line decoder counters in cycle now: delivered (0), skipped (1), opened (2), fills (3), skipped bad (4) */
long long lpt_model_line_counter(long long now, int port, int line, int id);

/* fill counters in cycle now: estimator FILLS_APPLIED0/1 (0, 1), FILLS_REFUSED0/1 (2, 3), UPDATES0/1 (4, 5),
   book FILLS_APPLIED (6) and FILLS_REFUSED (7) */
long long lpt_model_fill_counter(long long now, int id);

/* a price row after the operations of the cycles before now: price (0), number (1), load count (2) */
long long lpt_model_price_row(long long now, int lane, int row, int which);

/* a book side (0 bid, 1 ask) after the records of the cycles before now: price (0), size (1), number (2),
   load count (3), known (4) */
long long lpt_model_book_side(long long now, int contract, int side, int which);

/* second order port and failover. Ports 2 and 3 are the order ports of sessions 0 and 1. */
#define LPT_MODEL_NUM_LINKS 4
#define LPT_MODEL_FO_COUNTER 40

/* next frame on tx_block_o[port] (an order or a host frame, *host 1), in start order; the release
   lpt_model_next_order is this call for port 2 and shares its read pointer */
int lpt_model_next_tx(long long now, int port, unsigned char *frame, int *length, long long *tx_cycle, int *pad_beats,
                      int *fcs_inverted, int *host);
/* next frame of either order port in start order, with its port */
int lpt_model_next_tx_any(long long now, int *port, unsigned char *frame, int *length, long long *tx_cycle,
                          int *pad_beats, int *fcs_inverted, int *host);
/* tx_block_o[port] of an order port in cycle now: 0 a frame, 1 idle; -1 for ports 0 and 1 */
int lpt_model_tx_line(long long now, int port);

/* failover unit in cycle now: state of a session (0 down, 1 standby, 2 active), fo_o.active, the failover halt
   as fo_o shows it, the stored cause of a session, STATUS as a read returns it, and the cycle d of the nth taken
   failure of a session since reset (-1 for none) */
int lpt_model_session_state(long long now, int session);
int lpt_model_active_session(long long now);
int lpt_model_failover_halt(long long now);
int lpt_model_fail_cause(long long now, int session);
int lpt_model_failover_status(long long now);
long long lpt_model_down_cycle(int session, int nth);
/* failover unit counters: FAILOVERS of a session (0), DOWN (8), SWITCHES (9), REFUSED (10), EVENTS_DROPPED (11);
   the last three ignore the session */
long long lpt_model_failover_counter(long long now, int session, int id);

/* per-session forms of lpt_model_session_counter, lpt_model_session_value and lpt_model_resp_state. Counter ids
   0 to 36 are those of lpt_model_session_counter for the session's own unit and queue, and ids from
   LPT_MODEL_FO_COUNTER are failovers (40), failure purges (41), failure poisons (42), orphans (43), responses not
   applied (44), port 3 four-tuple drops (45), host fills and closes resolved (46) and unknown (47). Values are
   the committed pointer (0), the session halt (1), TIMEOUT (2) and the cycles since the timer's restart (3). */
long long lpt_model_session_counter_of(long long now, int session, int id);
long long lpt_model_session_value_of(long long now, int session, int which);
int lpt_model_resp_state_of(long long now, int session);

/* the next order report or record of a type (0x03, 0x04, 0x05) from one session's queue; a record taken here is
   not given again by the calls without a session */
int lpt_model_next_report_of(long long now, int session, long long *beats, int *count, long long *cycle);
int lpt_model_next_record_of(long long now, int type, int session, long long *beats, int *count, long long *cycle);

/* HOST_STATUS and STATUS.queue_count of the transmitter of a session */
int lpt_model_host_status_of(long long now, int session);
int lpt_model_tx_queue_count_of(long long now, int session);

/* order table entry in cycle now: open (0), session (1), orphan (2), remaining quantity (3), order counter (4),
   in transmitter (5) */
long long lpt_model_entry_state(long long now, int entry, int which);

#ifdef __cplusplus
}
#endif

#endif
