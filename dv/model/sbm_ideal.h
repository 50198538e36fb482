#ifndef SBM_IDEAL_H
#define SBM_IDEAL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
  Exact push-out policy on a trace of arrivals and dequeue requests, with the
  block's timing removed: an admitted packet is queued at once, a claim is
  served by evictions at once, and a dequeued packet's cells are free again
  read_latency cycles after its request.
*/
void sbm_ideal_init(int num_cells, int read_latency);
void sbm_ideal_reset(void);
void sbm_ideal_set_resv(int cls, int cells);

/* frees that fall due by cycle; call before the cycle's requests */
void sbm_ideal_tick(int cycle);

/* returns the verdict code */
int sbm_ideal_arrival(int cycle, int port, int cls, int length);

/* returns the cells of the dequeued packet, 0 for an empty response */
int sbm_ideal_request(int cycle, int port, int cls);

/* non-zero once the state has broken an invariant, see sbm_ideal_error() */
int sbm_ideal_check(void);
const char *sbm_ideal_error(void);

int sbm_ideal_count(int which);

/* cells queued in port * 8 + class */
int sbm_ideal_queue_len(int queue);

/* sbm_ideal_count selectors */
#define SBM_IDEAL_ARRIVALS         0
#define SBM_IDEAL_ADMITTED_CELLS   1
#define SBM_IDEAL_DELIVERED_CELLS  2
#define SBM_IDEAL_DELIVERED        3
#define SBM_IDEAL_PUSHOUT_VERDICTS 4
#define SBM_IDEAL_POLICY_DROPS     5
#define SBM_IDEAL_EVICTIONS        6
#define SBM_IDEAL_EVICTED_CELLS    7
#define SBM_IDEAL_FREE_CELLS       8
#define SBM_IDEAL_REQUESTS         9

#ifdef __cplusplus
}
#endif

#endif
