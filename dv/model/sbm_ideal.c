#include "sbm_ideal.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PORTS 8
#define CLASSES 8
#define QUEUES (PORTS * CLASSES)
#define CELL_BYTES 128
#define MAX_LENGTH 9216
#define MAX_CELLS 72
#define PENDING_SLOTS 1024
#define COUNTS 16

enum { ADMIT, ADMIT_PUSHOUT, DROP_POLICY, DROP_THRESHOLD, DROP_MALFORMED };

/* packets of one queue, head first */
struct ring {
  int *cells;
  int head;
  int size;
};

struct pending {
  int due;
  int cells;
};

struct ideal {
  int num_cells;
  int read_latency;
  int free_cells;
  int len[QUEUES];
  int resv[CLASSES];
  struct ring queue[QUEUES];
  struct pending frees[PENDING_SLOTS];
  int frees_head;
  int frees_size;
  int pending_cells;
  int counts[COUNTS];
  char error[256];
};

static struct ideal *ideal;

static int min_int(int a, int b) { return a < b ? a : b; }
static int max_int(int a, int b) { return a > b ? a : b; }

static void fail(const char *format, ...) {
  va_list args;
  if (ideal->error[0]) return;
  va_start(args, format);
  vsnprintf(ideal->error, sizeof ideal->error, format, args);
  va_end(args);
}

static void ring_push_tail(struct ring *ring, int cells) {
  if (ring->size >= ideal->num_cells) {
    fail("queue holds more packets than cells");
    return;
  }
  ring->cells[(ring->head + ring->size) % ideal->num_cells] = cells;
  ring->size++;
}

static int ring_pop_head(struct ring *ring) {
  int cells = ring->cells[ring->head];
  ring->head = (ring->head + 1) % ideal->num_cells;
  ring->size--;
  return cells;
}

static int ring_pop_tail(struct ring *ring) {
  ring->size--;
  return ring->cells[(ring->head + ring->size) % ideal->num_cells];
}

void sbm_ideal_reset(void) {
  int q;
  if (!ideal) return;
  ideal->free_cells = ideal->num_cells;
  for (q = 0; q < QUEUES; q++) {
    ideal->len[q] = 0;
    ideal->queue[q].head = 0;
    ideal->queue[q].size = 0;
  }
  ideal->frees_head = 0;
  ideal->frees_size = 0;
  ideal->pending_cells = 0;
  memset(ideal->counts, 0, sizeof ideal->counts);
  ideal->error[0] = '\0';
}

void sbm_ideal_init(int num_cells, int read_latency) {
  int q;
  if (ideal) {
    for (q = 0; q < QUEUES; q++) free(ideal->queue[q].cells);
    free(ideal);
  }
  ideal = calloc(1, sizeof *ideal);
  if (!ideal) return;
  ideal->num_cells = num_cells;
  ideal->read_latency = read_latency;
  for (q = 0; q < QUEUES; q++) {
    ideal->queue[q].cells = calloc((size_t)num_cells, sizeof(int));
    if (!ideal->queue[q].cells) fail("out of memory");
  }
  sbm_ideal_reset();
}

void sbm_ideal_set_resv(int cls, int cells) {
  if (ideal && cls >= 0 && cls < CLASSES) ideal->resv[cls] = cells;
}

void sbm_ideal_tick(int cycle) {
  if (!ideal) return;
  while (ideal->frees_size > 0 && ideal->frees[ideal->frees_head].due <= cycle) {
    struct pending *entry = &ideal->frees[ideal->frees_head];
    ideal->free_cells += entry->cells;
    ideal->pending_cells -= entry->cells;
    ideal->frees_head = (ideal->frees_head + 1) % PENDING_SLOTS;
    ideal->frees_size--;
  }
}

static int held_back(void) {
  int total = 0;
  int q;
  for (q = 0; q < QUEUES; q++) total += max_int(0, ideal->resv[q % CLASSES] - ideal->len[q]);
  return total;
}

static int port_len(int port) {
  int total = 0;
  int c;
  for (c = 0; c < CLASSES; c++) total += ideal->len[port * CLASSES + c];
  return total;
}

static int offer(int q) {
  int resv = ideal->resv[q % CLASSES];
  if (resv == 0) return ideal->len[q];
  return max_int(0, min_int(ideal->len[q], ideal->len[q] - resv - (MAX_CELLS - 1)));
}

/* whole packets leave the tail until the claim is covered, the surplus is free at once */
static void evict(int q, int claim) {
  while (claim > 0 && ideal->queue[q].size > 0) {
    int cells = ring_pop_tail(&ideal->queue[q]);
    int use = min_int(cells, claim);
    claim -= use;
    ideal->len[q] -= cells;
    ideal->free_cells += cells - use;
    ideal->counts[SBM_IDEAL_EVICTIONS]++;
    ideal->counts[SBM_IDEAL_EVICTED_CELLS] += cells;
  }
  if (claim > 0) fail("claim of %d cells left on queue %d with no packet", claim, q);
}

int sbm_ideal_arrival(int cycle, int port, int cls, int length) {
  int cells = (length + CELL_BYTES - 1) / CELL_BYTES;
  int arrival = port * CLASSES + cls;
  int own;
  int vis;
  int deficit;
  int victim = 0;
  int best = -1;
  int total = 0;
  int rest;
  int p;
  int c;
  (void)cycle;
  if (!ideal) return DROP_MALFORMED;
  ideal->counts[SBM_IDEAL_ARRIVALS]++;
  if (length <= 0 || length > MAX_LENGTH) return DROP_MALFORMED;

  own = max_int(0, ideal->resv[cls] - ideal->len[arrival]);
  vis = min_int(max_int(ideal->free_cells - (held_back() - own), 0), ideal->free_cells);
  if (vis >= cells) {
    ideal->free_cells -= cells;
    ideal->len[arrival] += cells;
    ring_push_tail(&ideal->queue[arrival], cells);
    ideal->counts[SBM_IDEAL_ADMITTED_CELLS] += cells;
    return ADMIT;
  }

  /* victim port, ties to the lower index */
  deficit = cells - vis;
  for (p = 0; p < PORTS; p++) {
    int weight = port_len(p) + (p == port ? cells : 0);
    if (weight > best) {
      best = weight;
      victim = p;
    }
  }
  for (c = 0; c < CLASSES; c++)
    if (victim != port || c < cls) total += offer(victim * CLASSES + c);
  if (total < deficit) {
    ideal->counts[SBM_IDEAL_POLICY_DROPS]++;
    return DROP_POLICY;
  }

  rest = deficit;
  for (c = 0; c < CLASSES && rest > 0; c++) {
    int q = victim * CLASSES + c;
    int take;
    if (victim == port && c >= cls) break;
    take = min_int(offer(q), rest);
    if (take <= 0) continue;
    rest -= take;
    evict(q, take);
  }
  ideal->free_cells -= vis;
  ideal->len[arrival] += cells;
  ring_push_tail(&ideal->queue[arrival], cells);
  ideal->counts[SBM_IDEAL_ADMITTED_CELLS] += cells;
  ideal->counts[SBM_IDEAL_PUSHOUT_VERDICTS]++;
  return ADMIT_PUSHOUT;
}

int sbm_ideal_request(int cycle, int port, int cls) {
  int q = port * CLASSES + cls;
  int cells;
  struct pending *entry;
  if (!ideal) return 0;
  ideal->counts[SBM_IDEAL_REQUESTS]++;
  if (port < 0 || port >= PORTS || cls < 0 || cls >= CLASSES || ideal->queue[q].size == 0) return 0;
  if (ideal->frees_size >= PENDING_SLOTS) {
    fail("more than %d frees pending", PENDING_SLOTS);
    return 0;
  }
  cells = ring_pop_head(&ideal->queue[q]);
  ideal->len[q] -= cells;
  entry = &ideal->frees[(ideal->frees_head + ideal->frees_size) % PENDING_SLOTS];
  entry->due = cycle + ideal->read_latency;
  entry->cells = cells;
  ideal->frees_size++;
  ideal->pending_cells += cells;
  ideal->counts[SBM_IDEAL_DELIVERED]++;
  ideal->counts[SBM_IDEAL_DELIVERED_CELLS] += cells;
  return cells;
}

/* every cell is free, queued or being read */
int sbm_ideal_check(void) {
  int held = 0;
  int q;
  if (!ideal) return 1;
  for (q = 0; q < QUEUES; q++) {
    int stored = 0;
    int k;
    for (k = 0; k < ideal->queue[q].size; k++)
      stored += ideal->queue[q].cells[(ideal->queue[q].head + k) % ideal->num_cells];
    if (stored != ideal->len[q])
      fail("queue %d holds %d cells in packets, length %d", q, stored, ideal->len[q]);
    held += stored;
  }
  if (ideal->free_cells < 0) fail("free count %d below zero", ideal->free_cells);
  if (ideal->free_cells + held + ideal->pending_cells != ideal->num_cells)
    fail("free %d, queued %d and pending %d cells do not add up to %d", ideal->free_cells, held,
         ideal->pending_cells, ideal->num_cells);
  return ideal->error[0] != '\0';
}

const char *sbm_ideal_error(void) { return ideal ? ideal->error : "ideal model not initialized"; }

int sbm_ideal_count(int which) {
  if (!ideal) return 0;
  if (which == SBM_IDEAL_FREE_CELLS) return ideal->free_cells;
  if (which < 0 || which >= COUNTS) return 0;
  return ideal->counts[which];
}

int sbm_ideal_queue_len(int queue) {
  if (!ideal || queue < 0 || queue >= QUEUES) return 0;
  return ideal->len[queue];
}
