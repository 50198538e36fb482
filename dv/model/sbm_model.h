#ifndef SBM_MODEL_H
#define SBM_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define SBM_MODEL_PORTS 8
#define SBM_MODEL_CLASSES 8
#define SBM_MODEL_QUEUES 64
#define SBM_MODEL_WINDOW_PACKETS 16
#define SBM_MODEL_REGION_ENTRIES 4
#define SBM_MODEL_WINDOW_TRACK 32

/* configuration, and reset (rst_n sampled low), which forgets every packet,
   claim, setting and statistic */
void sbm_model_init(int num_cells, int read_latency, int pushout);
void sbm_model_reset(void);

/* cycles from a claim's verdict by which every packet it implies must have
   its eviction event, 0 for no deadline; kept through reset */
void sbm_model_set_evict_window(int cycles);

/* register writes, with the cycle of the accepted access */
void sbm_model_set_resv(int cycle, int cls, int cells);
void sbm_model_set_alpha(int cycle, int cls, int exponent);

/*
  Port events. Every call passes the cycle in which the event was seen at the
  ports, and the calls of one cycle come before that cycle's tick. Packet ids
  are the caller's and must be unique among live packets.
*/
void sbm_model_descriptor(int cycle, int pipe, int id, int port, int cls,
                          int length);
void sbm_model_verdict(int cycle, int pipe, int id, int code, int victim_port,
                       int victim_class);
/* each accepted m_wr address, in packet order */
void sbm_model_address(int cycle, int id, int cell, int last);
/* s_deq handshake */
void sbm_model_request(int cycle, int port, int cls);
/* m_deq_start high, for the start in the cycle before */
void sbm_model_start(int cycle, int port);
/* first cycle the response's first beat is valid, id -1 for an empty one */
void sbm_model_first_beat(int cycle, int port, int id);
/* each beat handshake, id -1 for the beat of an empty response */
void sbm_model_beat(int cycle, int port, int id);
void sbm_model_evict(int cycle, int lane, int queue, int first_cell,
                     int cells);

/* end of cycle, non-zero for an error with its text in sbm_model_error() */
int sbm_model_tick(int cycle);
/* end of test, called after the last tick, checks that every expected
   eviction has been seen; the push-out build also prints its inversions by
   kind and its decisions per cycle */
int sbm_model_finish(int cycle);
const char *sbm_model_error(void);

/* statistics */
int sbm_model_count(int which);

/* sbm_model_count selectors */
#define SBM_COUNT_VERDICTS 0
#define SBM_COUNT_PUSHOUT_VERDICTS 1
#define SBM_COUNT_EVICTIONS 2
/* priority inversions: evicted packets, named or covered beyond a window,
   that exact LQD on the same state would not evict */
#define SBM_COUNT_INVERSIONS 3
#define SBM_COUNT_PORT_DEVIATIONS 4
#define SBM_COUNT_BEYOND_DECISIONS 5
#define SBM_COUNT_CHECKS 6
#define SBM_COUNT_ERRORS 7
#define SBM_COUNT_FREE_CELLS 8
#define SBM_COUNT_STARTS 9
#define SBM_COUNT_EMPTY_RESPONSES 10
#define SBM_COUNT_POLICY_DROPS 11
#define SBM_COUNT_NAMED_EVICTIONS 12
#define SBM_COUNT_BEYOND_EVICTIONS 13
#define SBM_COUNT_SURPLUS_REUSE 14
#define SBM_COUNT_START_CLAIM_MEETINGS 15
#define SBM_COUNT_PENDING_EVICTIONS 16
#define SBM_COUNT_COMMITS 17
#define SBM_COUNT_ADMITTED_CELLS 18
#define SBM_COUNT_DROP_DEVIATIONS 19
/* named packets that entered their window by the refill */
#define SBM_COUNT_REFILLED_CLAIMS 20
/* push-outs that exact LQD admits into free cells, because a straddler's
   uncovered cells are free at once there */
#define SBM_COUNT_SURPLUS_EVICTIONS 21
/* policy drops that exact LQD admits or pushes out */
#define SBM_COUNT_DEVIATING_DROPS 22
/* cycles from the first decision since reset to the last, both included */
#define SBM_COUNT_DECISION_CYCLES 23
/* push-outs whose victim port or lowest victim class differs from exact LQD
   on the state without the straddlers' cells freed */
#define SBM_COUNT_VICTIM_DEVIATIONS 24
/* packets that push-out verdicts name or cover beyond a window */
#define SBM_COUNT_CLAIMED_PACKETS 25

/* exact state S(X) after the last processed decision cycle */
int sbm_model_queue_len(int queue);
int sbm_model_queue_elig(int queue);
int sbm_model_queue_beyond(int queue);
int sbm_model_queue_window(int queue);
/* tracked list T(q), the window being its top entries */
int sbm_model_queue_tracked(int queue);
int sbm_model_port_len(int port);
int sbm_model_free(void);
/* last decision cycle processed, -1 before the first */
int sbm_model_cycle(void);

/* the same figures in S(cycle) for the last 32 decision cycles, -1 when not
   held; index is the queue or the port */
int sbm_model_history(int which, int index, int cycle);

#define SBM_HISTORY_FREE 0
#define SBM_HISTORY_QUEUE_LEN 1
#define SBM_HISTORY_PORT_LEN 2

/*
  Decision function on an explicit state, one arrival at a time. The four
  arrivals of one cycle are decided by chaining: the second is decided on the
  first one's result->next, and so on.
*/

/* one window entry, a whole eligible packet */
struct sbm_decide_packet {
  int first_cell;
  int cells;
};

struct sbm_decide_queue {
  int len;                /* len(q) */
  int elig;               /* elig(q) */
  /* window W(q), window[0] is the oldest (bottom) entry and
     window[window_count - 1] the newest (top), 0 to 16 entries */
  int window_count;
  struct sbm_decide_packet window[SBM_MODEL_WINDOW_PACKETS];
  int beyond;             /* X(q), outstanding beyond-window cells */
  int cells_below;        /* the oldest entry's count, used only while beyond > 0 */
  /* claim groups of the region, oldest first: the cells they still owe
     and the eligible cells under them */
  int region_count;
  int region_owed[SBM_MODEL_REGION_ENTRIES];
  int region_below[SBM_MODEL_REGION_ENTRIES];
  int commit_seq;         /* packets committed to q in S(X-1), mod 2^16 */
  int lag_len;            /* len(q) in S(X-4), for U and own */
};

/* region entries of a queue: a claim of beyond cells with the eligible
   cells left under it, a start, covers and credits paid, a surplus */
void sbm_model_region_claim(struct sbm_decide_queue *queue, int cells, int below);
void sbm_model_region_start(struct sbm_decide_queue *queue, int cells);
void sbm_model_region_pay(struct sbm_decide_queue *queue, int cells);
void sbm_model_region_surplus(struct sbm_decide_queue *queue, int cells);

struct sbm_decide_state {
  int pushout;            /* 1 SBM-PO, 0 SBM-DT */
  int free_cells;         /* F */
  int resv[SBM_MODEL_CLASSES];      /* resv(c) for offers and the DT test */
  int lag_resv[SBM_MODEL_CLASSES];  /* resv(c) of decision cycle X-4, for U
                                       and own */
  int alpha[SBM_MODEL_CLASSES];     /* signed exponent k(c), -4 to 4 */
  struct sbm_decide_queue queue[SBM_MODEL_QUEUES];
};

struct sbm_decide_arrival {
  int port;
  int cls;
  int length;             /* bytes, as on s_desc_length */
};

/* the claim on queue victim_port * 8 + c */
struct sbm_decide_claim {
  int taken;              /* cells taken, named and beyond */
  int named;              /* k_c, window entries popped, 0 to 16 */
  int beyond;             /* x_c, beyond-window cells */
  int first_cell;         /* newest named packet, valid when named > 0 */
  int named_cells;        /* cells of the named packets */
  int seq;                /* S of the claim, the queue's commit_seq */
};

struct sbm_decide_result {
  int code;
  int victim_port;        /* 0 unless ADMIT_PUSHOUT */
  int victim_class;       /* 0 unless ADMIT_PUSHOUT */
  int cells;              /* n, 0 when malformed */
  int visible;            /* vis */
  int deficit;            /* d, 0 when admitted into free cells */
  int surplus;            /* 0 to 71 */
  int beyond_decision;    /* step 8b taken for some class */
  /* claims per class, all zero unless ADMIT_PUSHOUT */
  struct sbm_decide_claim claim[SBM_MODEL_CLASSES];
  /* exact LQD on the same state (push-out only) */
  int ideal_code;
  int ideal_victim_port;
  int ideal_victim_class;
  struct sbm_decide_state next;   /* state after this arrival */
};

/* returns result->code, or -1 for an inconsistent state (text in
   sbm_model_error()) */
int sbm_model_decide(const struct sbm_decide_state *state,
                     const struct sbm_decide_arrival *arrival,
                     struct sbm_decide_result *result);

#ifdef __cplusplus
}
#endif

#endif
