#include "../../model/sbm_model.h"

#include <string.h>

/* flat int layout of struct sbm_decide_state, shared with tb_admit.sv */
#define QUEUE_INTS (4 + 2 * SBM_MODEL_WINDOW_PACKETS + 3)
#define STATE_HEAD (2 + 3 * SBM_MODEL_CLASSES)
#define STATE_INTS (STATE_HEAD + SBM_MODEL_QUEUES * QUEUE_INTS)
#define CLAIM_INTS 6
#define RESULT_HEAD 8

static void unpack(const int *flat, struct sbm_decide_state *state) {
  int c, q, e;
  memset(state, 0, sizeof *state);
  state->pushout = flat[0];
  state->free_cells = flat[1];
  for (c = 0; c < SBM_MODEL_CLASSES; c++) {
    state->resv[c] = flat[2 + c];
    state->lag_resv[c] = flat[2 + SBM_MODEL_CLASSES + c];
    state->alpha[c] = flat[2 + 2 * SBM_MODEL_CLASSES + c];
  }
  for (q = 0; q < SBM_MODEL_QUEUES; q++) {
    const int *in = flat + STATE_HEAD + q * QUEUE_INTS;
    struct sbm_decide_queue *queue = &state->queue[q];
    queue->len = in[0];
    queue->elig = in[1];
    queue->window_count = in[2];
    queue->beyond = in[3];
    for (e = 0; e < SBM_MODEL_WINDOW_PACKETS; e++) {
      queue->window[e].first_cell = in[4 + 2 * e];
      queue->window[e].cells = in[5 + 2 * e];
    }
    queue->cells_below = in[4 + 2 * SBM_MODEL_WINDOW_PACKETS];
    queue->commit_seq = in[5 + 2 * SBM_MODEL_WINDOW_PACKETS];
    queue->lag_len = in[6 + 2 * SBM_MODEL_WINDOW_PACKETS];
  }
}

static void pack(const struct sbm_decide_state *state, int *flat) {
  int c, q, e;
  flat[0] = state->pushout;
  flat[1] = state->free_cells;
  for (c = 0; c < SBM_MODEL_CLASSES; c++) {
    flat[2 + c] = state->resv[c];
    flat[2 + SBM_MODEL_CLASSES + c] = state->lag_resv[c];
    flat[2 + 2 * SBM_MODEL_CLASSES + c] = state->alpha[c];
  }
  for (q = 0; q < SBM_MODEL_QUEUES; q++) {
    int *out = flat + STATE_HEAD + q * QUEUE_INTS;
    const struct sbm_decide_queue *queue = &state->queue[q];
    out[0] = queue->len;
    out[1] = queue->elig;
    out[2] = queue->window_count;
    out[3] = queue->beyond;
    for (e = 0; e < SBM_MODEL_WINDOW_PACKETS; e++) {
      out[4 + 2 * e] = queue->window[e].first_cell;
      out[5 + 2 * e] = queue->window[e].cells;
    }
    out[4 + 2 * SBM_MODEL_WINDOW_PACKETS] = queue->cells_below;
    out[5 + 2 * SBM_MODEL_WINDOW_PACKETS] = queue->commit_seq;
    out[6 + 2 * SBM_MODEL_WINDOW_PACKETS] = queue->lag_len;
  }
}

static struct sbm_decide_state current;
static struct sbm_decide_result result;
static int result_flat[RESULT_HEAD + SBM_MODEL_CLASSES * CLAIM_INTS + STATE_INTS];

/* one arrival, on the flat state or, chained, on the state the previous arrival left */
int tb_decide(const int *state_flat, int chain, int port, int cls, int length) {
  struct sbm_decide_arrival arrival;
  int c, code;

  if (!chain) unpack(state_flat, &current);
  arrival.port = port;
  arrival.cls = cls;
  arrival.length = length;
  memset(&result, 0, sizeof result);

  /* outstanding claims do not limit an offer: decide without them, then add
     this claim's beyond cells and keep the smaller count of cells below */
  {
    static struct sbm_decide_state open;
    int q;
    open = current;
    for (q = 0; q < SBM_MODEL_QUEUES; q++) {
      open.queue[q].beyond = 0;
      open.queue[q].cells_below = 0;
    }
    code = sbm_model_decide(&open, &arrival, &result);
    for (q = 0; q < SBM_MODEL_QUEUES && code >= 0; q++) {
      struct sbm_decide_queue *next = &result.next.queue[q];
      const struct sbm_decide_queue *now = &current.queue[q];
      int taken = next->beyond;
      if (taken == 0 || (now->beyond > 0 && now->cells_below < next->cells_below))
        next->cells_below = now->cells_below;
      next->beyond = now->beyond + taken;
    }
  }
  result_flat[0] = code;
  result_flat[1] = result.victim_port;
  result_flat[2] = result.victim_class;
  result_flat[3] = result.cells;
  result_flat[4] = result.visible;
  result_flat[5] = result.deficit;
  result_flat[6] = result.surplus;
  result_flat[7] = result.beyond_decision;
  for (c = 0; c < SBM_MODEL_CLASSES; c++) {
    int *claim = result_flat + RESULT_HEAD + c * CLAIM_INTS;
    claim[0] = result.claim[c].taken;
    claim[1] = result.claim[c].named;
    claim[2] = result.claim[c].beyond;
    claim[3] = result.claim[c].first_cell;
    claim[4] = result.claim[c].named_cells;
    claim[5] = result.claim[c].seq;
  }
  if (code >= 0) current = result.next;
  pack(&current, result_flat + RESULT_HEAD + SBM_MODEL_CLASSES * CLAIM_INTS);
  return code;
}

/* verdict, claims, then the state after the arrival, in the flat layout */
int tb_result(int index) { return result_flat[index]; }

const char *tb_decide_error(void) { return sbm_model_error(); }
