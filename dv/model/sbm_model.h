#ifndef SBM_MODEL_H
#define SBM_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* configuration and reset */
void sbm_model_init(int num_cells, int read_latency, int pushout);
void sbm_model_reset(void);
void sbm_model_set_resv(int cls, int cells);
void sbm_model_set_alpha(int cls, int exponent);

/* time: called once per clock cycle, after the cycle's events */
void sbm_model_tick(int cycle);

/* port events; a non-zero return is a legality error, see sbm_model_error() */
int sbm_model_verdict(int cycle, int pipe, int packet_id, int port, int cls,
                      int length, int code, int victim_port, int victim_class);
int sbm_model_commit(int cycle, int packet_id);
int sbm_model_start(int cycle, int packet_id);
int sbm_model_evict(int cycle, int packet_id, int queue, int cells);
int sbm_model_empty(int cycle, int queue);
/* an empty response accepted at cycle whose beat was first offered at offered */
int sbm_model_empty_offered(int cycle, int queue, int offered);
int sbm_model_free(int cycle, int cells);

/*
  Dequeue request handshake. Once it has been called, only the requested
  queue's head can hold an unseen start, which tightens the push-out checks.
  Without it every queue's head is taken to be possibly started.
*/
int sbm_model_request(int cycle, int port, int cls);

/* per-queue state for register comparison */
int sbm_model_queue_len(int queue);
int sbm_model_claim(int queue);

/* statistics */
int sbm_model_count(int which);
const char *sbm_model_error(void);

/* sbm_model_count selectors */
#define SBM_COUNT_VERDICTS        0
#define SBM_COUNT_PUSHOUT_VERDICTS 1
#define SBM_COUNT_EVICTIONS       2
#define SBM_COUNT_INVERSIONS      3
#define SBM_COUNT_PORT_DEVIATIONS 4
#define SBM_COUNT_VERDICT_DEVIATIONS 5
#define SBM_COUNT_FREE_CELLS      6
#define SBM_COUNT_EXACT_ADMITTED_CELLS 7
#define SBM_COUNT_CHECKS          8
#define SBM_COUNT_CLAIMS          9
#define SBM_COUNT_ERRORS          10

#ifdef __cplusplus
}
#endif

#endif
