#include "sbm_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/sbm_regs.h"

#define PORTS SBM_PORTS
#define CLASSES SBM_CLASSES
#define QUEUES SBM_QUEUES
#define CELL_BYTES SBM_CELL_BYTES
#define MAX_LENGTH SBM_MAX_LEN
#define OVERSHOOT 71

#define FREE_WINDOW 64
#define SURPLUS_WINDOW 200
#define COMMIT_WINDOW 2048
#define START_WINDOW 256
#define RESV_WINDOW 4
#define VICTIM_WINDOW 16

/* A verdict may be shown up to eight cycles after its descriptor, and the
   decision can fall anywhere in that span, so every window is widened by it. */
#define DECISION_LAG 8

/* Evictions have no deadline. A claim still open after
   this many cycles is taken to sit elsewhere in the block and is released. */
#define CLAIM_TIMEOUT 2000
#define HISTORY 32

#define ADMIT SBM_VERDICT_ADMIT
#define ADMIT_PUSHOUT SBM_VERDICT_ADMIT_PUSHOUT
#define DROP_POLICY SBM_VERDICT_DROP_POLICY
#define DROP_THRESHOLD SBM_VERDICT_DROP_THRESHOLD
#define DROP_MALFORMED SBM_VERDICT_DROP_MALFORMED

#define IN_FLIGHT 1
#define COMMITTED 2

#define NONE (-1)

struct packet {
  int id;
  int queue;
  int cells;
  int state;
  int commit_cycle;
  int prev;
  int next;
  int chain;
};

/* one verdict's share of a queue's claim */
struct entry {
  int record;
  int amount;
  int next;
};

/* a push-out verdict, kept while its claims may still be evicted */
struct record {
  int port;
  int cls;
  int allowed;
  int potential;
  int exact_port;
  int exact_mask;
  int total;
  int live;
  int cycle;
  int active;
};

/* an eviction seen before the verdict whose claim it serves, or an empty response */
struct orphan {
  int cycle;
  int id;
  int queue;
  int cells;
};

struct event {
  int cycle;
  int queue;
  int cells;
};

struct deque {
  struct event *items;
  int capacity;
  int head;
  int count;
  int sum;
};

struct snapshot {
  int cycle;
  int len[QUEUES];
  int short_len[QUEUES];
  int resv[CLASSES];
  int alpha[CLASSES];
};

struct decision {
  int code;
  int vis;
  int port;
  int cls;
  int take[CLASSES];
  int mask;
};

struct model {
  int num_cells;
  int read_latency;
  int pushout;
  int cycle;

  int free_cells;
  int admitted;
  int reading;
  int resv[CLASSES];
  int alpha[CLASSES];

  int stored[QUEUES];
  int committed[QUEUES];
  int claim[QUEUES];
  int head[QUEUES];
  int tail[QUEUES];
  int claim_head[QUEUES];
  int claim_tail[QUEUES];
  int restored[QUEUES];

  int request[PORTS];
  int requests_tracked;

  struct packet *packets;
  int packet_capacity;
  int packet_free;
  int *buckets;
  int bucket_count;
  int packet_count;

  struct entry *entries;
  int entry_capacity;
  int entry_free;

  struct record *records;
  int record_count;
  int record_capacity;
  int *active;
  int active_count;
  int active_capacity;

  struct orphan *orphans;
  int orphan_count;
  int orphan_capacity;
  struct orphan *empties;
  int empty_count;
  int empty_capacity;
  int pending_error;

  struct deque frees;
  struct deque surpluses;
  struct deque departures;

  struct snapshot history[HISTORY];

  int counts[16];
  char error[768];
};

static struct model *model;

static const char *code_names[8] = {"ADMIT",          "ADMIT_PUSHOUT", "DROP_POLICY",
                                    "DROP_THRESHOLD", "DROP_MALFORMED", "CODE5",
                                    "CODE6",          "CODE7"};

static int min_int(int a, int b) { return a < b ? a : b; }

static int max_int(int a, int b) { return a > b ? a : b; }

static int clamp_int(int value, int low, int high) {
  if (high < low) high = low;
  return value < low ? low : (value > high ? high : value);
}

static void *grow(void *buffer, int *capacity, int minimum, size_t size) {
  int next = *capacity ? *capacity : 64;
  while (next < minimum) next *= 2;
  if (next == *capacity) return buffer;
  buffer = realloc(buffer, (size_t)next * size);
  if (!buffer) {
    fprintf(stderr, "sbm_model: out of memory\n");
    exit(2);
  }
  *capacity = next;
  return buffer;
}

static int fail(int cycle, int id, const char *format, ...) {
  va_list args;
  int length = snprintf(model->error, sizeof model->error, "cycle %d packet %d: ", cycle, id);
  va_start(args, format);
  vsnprintf(model->error + length, sizeof model->error - (size_t)length, format, args);
  va_end(args);
  model->counts[SBM_COUNT_ERRORS]++;
  return 1;
}

/* event windows */

static void deque_push(struct deque *queue, int cycle, int owner, int cells) {
  if (queue->count == queue->capacity) {
    int capacity = queue->capacity ? queue->capacity * 2 : 256;
    struct event *items = (struct event *)malloc(sizeof *items * (size_t)capacity);
    int k;
    if (!items) exit(2);
    for (k = 0; k < queue->count; k++) items[k] = queue->items[(queue->head + k) % queue->capacity];
    free(queue->items);
    queue->items = items;
    queue->capacity = capacity;
    queue->head = 0;
  }
  queue->items[(queue->head + queue->count) % queue->capacity].cycle = cycle;
  queue->items[(queue->head + queue->count) % queue->capacity].queue = owner;
  queue->items[(queue->head + queue->count) % queue->capacity].cells = cells;
  queue->count++;
  queue->sum += cells;
}

static void deque_prune(struct deque *queue, int oldest) {
  while (queue->count && queue->items[queue->head].cycle < oldest) {
    queue->sum -= queue->items[queue->head].cells;
    queue->head = (queue->head + 1) % queue->capacity;
    queue->count--;
  }
}

static int deque_since(const struct deque *queue, int oldest, int owner) {
  int sum = 0;
  int k;
  for (k = 0; k < queue->count; k++) {
    const struct event *item = &queue->items[(queue->head + k) % queue->capacity];
    if (item->cycle >= oldest && (owner == NONE || item->queue == owner)) sum += item->cells;
  }
  return sum;
}

/* packet table */

static int packet_find(int id) {
  int index = model->buckets[(unsigned)id & (unsigned)(model->bucket_count - 1)];
  while (index != NONE && model->packets[index].id != id) index = model->packets[index].chain;
  return index;
}

static void rehash(int bucket_count) {
  int k;
  free(model->buckets);
  model->buckets = (int *)malloc(sizeof(int) * (size_t)bucket_count);
  if (!model->buckets) exit(2);
  model->bucket_count = bucket_count;
  for (k = 0; k < bucket_count; k++) model->buckets[k] = NONE;
  for (k = 0; k < model->packet_capacity; k++) {
    struct packet *packet = &model->packets[k];
    if (packet->state) {
      int *slot = &model->buckets[(unsigned)packet->id & (unsigned)(bucket_count - 1)];
      packet->chain = *slot;
      *slot = k;
    }
  }
}

static int packet_add(int id, int queue, int cells) {
  int index;
  int *slot;
  if (model->packet_free == NONE) {
    int old = model->packet_capacity;
    int k;
    model->packets = (struct packet *)grow(model->packets, &model->packet_capacity, old + 1, sizeof *model->packets);
    for (k = model->packet_capacity - 1; k >= old; k--) {
      model->packets[k].state = 0;
      model->packets[k].chain = model->packet_free;
      model->packet_free = k;
    }
  }
  index = model->packet_free;
  model->packet_free = model->packets[index].chain;
  model->packets[index].id = id;
  model->packets[index].queue = queue;
  model->packets[index].cells = cells;
  model->packets[index].state = IN_FLIGHT;
  model->packets[index].commit_cycle = 0;
  model->packets[index].prev = NONE;
  model->packets[index].next = NONE;
  model->packet_count++;
  if (model->packet_count > model->bucket_count) {
    rehash(model->bucket_count * 4);
  } else {
    slot = &model->buckets[(unsigned)id & (unsigned)(model->bucket_count - 1)];
    model->packets[index].chain = *slot;
    *slot = index;
  }
  return index;
}

static void packet_remove(int index) {
  struct packet *packet = &model->packets[index];
  int *slot = &model->buckets[(unsigned)packet->id & (unsigned)(model->bucket_count - 1)];
  int queue = packet->queue;
  while (*slot != index) slot = &model->packets[*slot].chain;
  *slot = packet->chain;

  if (packet->state == COMMITTED) {
    if (packet->prev != NONE) model->packets[packet->prev].next = packet->next;
    else model->head[queue] = packet->next;
    if (packet->next != NONE) model->packets[packet->next].prev = packet->prev;
    else model->tail[queue] = packet->prev;
  }

  packet->state = 0;
  packet->chain = model->packet_free;
  model->packet_free = index;
  model->packet_count--;
}

/* live state */

static int queue_len(int queue) { return model->stored[queue] - model->claim[queue]; }

static int queue_elig(int queue) {
  return clamp_int(model->committed[queue] - model->claim[queue], 0, queue_len(queue));
}

static int port_len(int port) {
  int sum = 0;
  int c;
  for (c = 0; c < CLASSES; c++) sum += queue_len(port * CLASSES + c);
  return sum;
}

static int held_back(const int *len, const int *resv, int arrival) {
  int sum = 0;
  int q;
  for (q = 0; q < QUEUES; q++)
    if (q != arrival) sum += max_int(0, resv[q % CLASSES] - len[q]);
  return sum;
}

static int offer(int len, int elig, int resv) {
  if (resv == 0) return max_int(0, elig);
  return max_int(0, min_int(elig, len - resv - OVERSHOOT));
}

static int victim_port(const int *plen, int arrival_port, int cells) {
  int best = 0;
  int best_len = -1;
  int p;
  for (p = 0; p < PORTS; p++) {
    int len = plen[p] + (p == arrival_port ? cells : 0);
    if (len > best_len) {
      best = p;
      best_len = len;
    }
  }
  return best;
}

static int allowed_classes(int port, int arrival_port, int arrival_class) {
  return port != arrival_port ? 0xff : (1 << arrival_class) - 1;
}

static int threshold(int free_cells, int exponent) {
  if (free_cells < 0) free_cells = 0;
  return exponent >= 0 ? free_cells << exponent : free_cells >> -exponent;
}

static void live_lengths(int *len) {
  int q;
  for (q = 0; q < QUEUES; q++) len[q] = queue_len(q);
}

/* the policy on the live state, as it stands at the verdict */
static void decide_exact(int cells, int arrival, struct decision *decision) {
  int len[QUEUES];
  int plen[PORTS];
  int arrival_port = arrival / CLASSES;
  int arrival_class = arrival % CLASSES;
  int allowed;
  int rest;
  int sum = 0;
  int p;
  int c;

  memset(decision, 0, sizeof *decision);
  live_lengths(len);
  decision->vis = clamp_int(model->free_cells - held_back(len, model->resv, arrival), 0,
                            model->free_cells);

  if (!model->pushout) {
    int fits = len[arrival] + cells <= model->resv[arrival_class] ||
               len[arrival] + cells <= threshold(model->free_cells, model->alpha[arrival_class]);
    decision->code = (decision->vis >= cells && fits) ? ADMIT : DROP_THRESHOLD;
    return;
  }

  for (p = 0; p < PORTS; p++) plen[p] = port_len(p);
  decision->port = victim_port(plen, arrival_port, cells);
  allowed = allowed_classes(decision->port, arrival_port, arrival_class);
  rest = max_int(1, cells - decision->vis);
  decision->cls = NONE;
  for (c = 0; c < CLASSES; c++) {
    int q = decision->port * CLASSES + c;
    int take;
    if (!(allowed >> c & 1)) continue;
    take = min_int(offer(len[q], queue_elig(q), model->resv[c]), rest);
    if (take <= 0) continue;
    sum += take;
    rest -= take;
    decision->take[c] = take;
    decision->mask |= 1 << c;
    if (decision->cls == NONE) decision->cls = c;
  }

  if (decision->vis >= cells) decision->code = ADMIT;
  else if (rest > 0) decision->code = DROP_POLICY;
  else decision->code = ADMIT_PUSHOUT;
}

/* staleness bounds */

struct bounds {
  int vis_high;
  int vis_low;
  int free_low;
  int free_high;
  int resv_low[CLASSES];
  int resv_high[CLASSES];
  int alpha_low[CLASSES];
  int alpha_high[CLASSES];
  int pending[QUEUES];
  int ports;
};

static int in_window(const struct snapshot *snapshot, int window) {
  return snapshot->cycle != NONE && snapshot->cycle < model->cycle + 1 &&
         snapshot->cycle >= model->cycle - window;
}

/* cells of the head packet whose start the block may have applied already */
static int pending_head(int queue) {
  int port = queue / CLASSES;
  int head = model->head[queue];
  if (head == NONE) return 0;
  if (model->requests_tracked && model->request[port] != queue % CLASSES) return 0;
  return model->packets[head].cells;
}

static int recent_commits(int queue, int oldest) {
  int sum = 0;
  int index = model->tail[queue];
  while (index != NONE && model->packets[index].commit_cycle >= oldest) {
    sum += model->packets[index].cells;
    index = model->packets[index].prev;
  }
  return sum;
}

/* potential of a port, no more than its committed cells beyond its claims */
static int port_potential(int port) {
  int sum = 0;
  int room = 0;
  int c;
  int k;
  for (k = 0; k < model->active_count; k++)
    if (model->records[model->active[k]].port == port) sum += model->records[model->active[k]].potential;
  for (c = 0; c < CLASSES; c++)
    room += model->committed[port * CLASSES + c] - model->claim[port * CLASSES + c];
  for (k = 0; k < model->orphan_count; k++)
    if (model->orphans[k].queue / CLASSES == port) room += model->orphans[k].cells;
  return clamp_int(sum, 0, max_int(0, room));
}

static void compute_bounds(int arrival, struct bounds *bounds) {
  int len[QUEUES];
  int held;
  int held_low;
  int held_high;
  int free_low;
  int free_high = model->free_cells;
  int q;
  int c;
  int k;

  live_lengths(len);
  held = held_back(len, model->resv, arrival);
  held_low = held;
  held_high = held;
  for (c = 0; c < CLASSES; c++) {
    bounds->resv_low[c] = model->resv[c];
    bounds->resv_high[c] = model->resv[c];
    bounds->alpha_low[c] = model->alpha[c];
    bounds->alpha_high[c] = model->alpha[c];
  }

  for (k = 0; k < HISTORY; k++) {
    const struct snapshot *snapshot = &model->history[k];
    if (!in_window(snapshot, RESV_WINDOW + DECISION_LAG)) continue;
    held_low = min_int(held_low, held_back(snapshot->len, snapshot->resv, arrival));
    held_high = max_int(held_high, held_back(snapshot->short_len, snapshot->resv, arrival));
    for (c = 0; c < CLASSES; c++) {
      bounds->resv_low[c] = min_int(bounds->resv_low[c], snapshot->resv[c]);
      bounds->resv_high[c] = max_int(bounds->resv_high[c], snapshot->resv[c]);
      bounds->alpha_low[c] = min_int(bounds->alpha_low[c], snapshot->alpha[c]);
      bounds->alpha_high[c] = max_int(bounds->alpha_high[c], snapshot->alpha[c]);
    }
  }

  /* a queue may be longer in the block by what left it lately and by open claims */
  for (q = 0; q < QUEUES; q++) len[q] = model->stored[q];
  for (k = 0; k < model->departures.count; k++) {
    const struct event *item =
        &model->departures.items[(model->departures.head + k) % model->departures.capacity];
    if (item->cycle >= model->cycle - RESV_WINDOW - DECISION_LAG) len[item->queue] += item->cells;
  }
  held_low = min_int(held_low, held_back(len, bounds->resv_low, arrival));

  live_lengths(len);
  for (q = 0; q < QUEUES; q++) {
    bounds->pending[q] = pending_head(q);
    len[q] -= bounds->pending[q];
  }
  held_high = max_int(held_high, held_back(len, bounds->resv_high, arrival));

  free_low = model->free_cells -
             deque_since(&model->frees, model->cycle - FREE_WINDOW - DECISION_LAG, NONE) -
             deque_since(&model->surpluses, model->cycle - SURPLUS_WINDOW - DECISION_LAG, NONE);
  /* open claims may be gone from the block, and potential may be claimed there */
  for (q = 0; q < QUEUES; q++) free_low -= model->claim[q];
  for (k = 0; k < PORTS; k++) free_high += port_potential(k);

  free_low = max_int(0, free_low);
  bounds->free_low = free_low;
  bounds->free_high = free_high;
  bounds->vis_high = clamp_int(free_high - held_low, 0, free_high);
  bounds->vis_low = clamp_int(free_low - held_high, 0, free_low);
}

/* ports that can win against every other port with lengths in [low, high] */
static int winners(const int *low, const int *high, int arrival_port, int cells) {
  int mask = 0;
  int v;
  int p;
  for (v = 0; v < PORTS; v++) {
    int best = high[v] + (v == arrival_port ? cells : 0);
    int wins = 1;
    for (p = 0; p < PORTS && wins; p++) {
      int other = low[p] + (p == arrival_port ? cells : 0);
      if (p != v && (other > best || (other == best && p < v))) wins = 0;
    }
    if (wins) mask |= 1 << v;
  }
  return mask;
}

/*
  Victim ports the block may choose. A port may be longer in the block by
  what left it within the window and shorter by an open start and by claims
  that the model still holds as potential.
*/
static int legal_victim_ports(int arrival_port, int cells, const struct bounds *bounds) {
  int low[PORTS];
  int high[PORTS];
  int p;
  int c;
  int k;

  for (p = 0; p < PORTS; p++) {
    int largest = 0;
    int len = port_len(p);
    int restored = 0;
    for (c = 0; c < CLASSES; c++) {
      largest = max_int(largest, bounds->pending[p * CLASSES + c]);
      restored += model->restored[p * CLASSES + c];
    }
    high[p] = len;
    low[p] = len - largest - restored;
  }
  for (k = 0; k < model->departures.count; k++) {
    const struct event *item =
        &model->departures.items[(model->departures.head + k) % model->departures.capacity];
    if (item->cycle >= model->cycle - VICTIM_WINDOW - DECISION_LAG)
      high[item->queue / CLASSES] += item->cells;
  }
  for (p = 0; p < PORTS; p++) low[p] -= port_potential(p);
  return winners(low, high, arrival_port, cells);
}

/*
  Cells that the block may have claimed from a queue although the model put
  the claim elsewhere: the potential and the other classes' share of every
  open push-out on the port that allows the queue's class.
*/
static int unplaced_claim(int queue) {
  int port = queue / CLASSES;
  int cls = queue % CLASSES;
  int sum = 0;
  int index;
  int k;
  for (k = 0; k < model->active_count; k++) {
    const struct record *record = &model->records[model->active[k]];
    if (record->port == port && (record->allowed >> cls & 1)) sum += record->potential + record->total;
  }
  for (index = model->claim_head[queue]; index != NONE; index = model->entries[index].next) {
    const struct record *record = &model->records[model->entries[index].record];
    if (record->port == port && (record->allowed >> cls & 1)) sum -= model->entries[index].amount;
  }
  return max_int(0, sum);
}

/*
  Largest and smallest offers of one port over the reachable states. Claims
  are open for a few cycles only, so the largest offer ignores them.
*/
static void port_offers(int port, const struct bounds *bounds, int *high, int *low) {
  int c;
  for (c = 0; c < CLASSES; c++) {
    int q = port * CLASSES + c;
    int late = deque_since(&model->departures, model->cycle - DECISION_LAG, q);
    int len_high = model->stored[q] + late;
    int elig_high = min_int(len_high, model->committed[q] + late);
    int unplaced = unplaced_claim(q) + model->restored[q];
    int len_low = queue_len(q) - bounds->pending[q] - unplaced;
    int seen = model->committed[q] - recent_commits(q, model->cycle - COMMIT_WINDOW - DECISION_LAG);
    int elig_low = seen - model->claim[q] - unplaced - (seen > 0 ? bounds->pending[q] : 0);
    elig_low = clamp_int(elig_low, 0, max_int(0, len_low));
    high[c] = offer(len_high, elig_high, bounds->resv_low[c]);
    low[c] = offer(len_low, elig_low, bounds->resv_high[c]);
  }
}

static void format_ports(char *text, size_t size, int mask) {
  int length = 0;
  int p;
  text[0] = 0;
  for (p = 0; p < PORTS; p++)
    if (mask >> p & 1)
      length += snprintf(text + length, size - (size_t)length, "%s%d", length ? "," : "", p);
}

/* claims */

static int entry_new(int record, int amount) {
  int index;
  if (model->entry_free == NONE) {
    int old = model->entry_capacity;
    int k;
    model->entries = (struct entry *)grow(model->entries, &model->entry_capacity, old + 1, sizeof *model->entries);
    for (k = model->entry_capacity - 1; k >= old; k--) {
      model->entries[k].next = model->entry_free;
      model->entry_free = k;
    }
  }
  index = model->entry_free;
  model->entry_free = model->entries[index].next;
  model->entries[index].record = record;
  model->entries[index].amount = amount;
  model->entries[index].next = NONE;
  model->records[record].live++;
  model->records[record].total += amount;
  return index;
}

static void claim_add(int queue, int record, int amount) {
  int index;
  if (amount <= 0) return;
  index = entry_new(record, amount);
  if (model->claim_tail[queue] != NONE) model->entries[model->claim_tail[queue]].next = index;
  else model->claim_head[queue] = index;
  model->claim_tail[queue] = index;
  model->claim[queue] += amount;
}

/* drop emptied entries of a queue's claim list */
static void claim_compact(int queue) {
  int *link = &model->claim_head[queue];
  model->claim_tail[queue] = NONE;
  while (*link != NONE) {
    int index = *link;
    struct entry *entry = &model->entries[index];
    if (entry->amount > 0) {
      model->claim_tail[queue] = index;
      link = &entry->next;
      continue;
    }
    model->records[entry->record].live--;
    *link = entry->next;
    entry->next = model->entry_free;
    model->entry_free = index;
  }
}

/* oldest claims are covered first; returns whether any was an inversion */
static void record_activate(int index);

/*
  An eviction that covers the rest of a queue's claim may overshoot a smaller
  claim in the block, which then sits on another class. All but one cell of
  what it covers stays drawable as potential for that reason.
*/
static int claim_use(int queue, int amount) {
  int inversion = 0;
  int index = model->claim_head[queue];
  int port = queue / CLASSES;
  int cls = queue % CLASSES;
  int covers_rest = amount >= model->claim[queue];
  model->claim[queue] -= amount;
  while (amount > 0 && index != NONE) {
    struct entry *entry = &model->entries[index];
    struct record *record = &model->records[entry->record];
    int used = min_int(entry->amount, amount);
    if (used > 0 && (record->exact_port != port || !(record->exact_mask >> cls & 1))) inversion = 1;
    entry->amount -= used;
    record->total -= used;
    amount -= used;
    if (covers_rest && used > 0) {
      record->potential += amount == 0 ? used - 1 : used;
      record_activate(entry->record);
    }
    index = entry->next;
  }
  claim_compact(queue);
  return inversion;
}

static void record_activate(int index) {
  if (model->records[index].active) return;
  model->active =
      (int *)grow(model->active, &model->active_capacity, model->active_count + 1, sizeof(int));
  model->active[model->active_count++] = index;
  model->records[index].active = 1;
}

/* the named class took at least one cell, which stays */
static int movable(int index, int cls) {
  const struct entry *entry = &model->entries[index];
  return entry->amount - (model->records[entry->record].cls == cls ? 1 : 0);
}

/*
  The block may have split a claim over the classes differently from the
  model when its elig lagged. An eviction on a queue the model holds no claim
  for moves the same verdict's claim over from the port's other queues.
*/
static int claim_move(int queue, int cells) {
  int port = queue / CLASSES;
  int cls = queue % CLASSES;
  int best = NONE;
  int moved = 0;
  int c;
  for (c = 0; c < CLASSES; c++) {
    int index;
    if (c == cls) continue;
    for (index = model->claim_head[port * CLASSES + c]; index != NONE; index = model->entries[index].next) {
      const struct record *record = &model->records[model->entries[index].record];
      if (record->port == port && (record->allowed >> cls & 1) && movable(index, c) > 0 &&
          (best == NONE || model->entries[index].record < best))
        best = model->entries[index].record;
    }
  }
  if (best == NONE) return 0;
  for (c = 0; c < CLASSES && moved < cells; c++) {
    int other = port * CLASSES + c;
    int index;
    if (c == cls) continue;
    for (index = model->claim_head[other]; index != NONE && moved < cells; index = model->entries[index].next) {
      struct entry *entry = &model->entries[index];
      int amount;
      if (entry->record != best) continue;
      amount = min_int(movable(index, c), cells - moved);
      if (amount <= 0) continue;
      entry->amount -= amount;
      model->records[best].total -= amount;
      model->claim[other] -= amount;
      moved += amount;
    }
    claim_compact(other);
  }
  claim_add(queue, best, moved);
  return moved;
}

static int class_count(int mask) {
  int count = 0;
  for (; mask; mask &= mask - 1) count++;
  return count;
}

/* draws go to the push-out that fits the fewest classes, then to the oldest */
static int narrower(int index, int other) {
  int classes = class_count(model->records[index].allowed);
  int other_classes = class_count(model->records[other].allowed);
  return classes < other_classes || (classes == other_classes && index < other);
}

/*
  Draws are matched to push-outs greedily, so a class may find the potential
  it fits already taken by another class. Then any potential of the port is
  drawn, as long as an open push-out there allows the class.
*/
static int draw_elsewhere(int port, int cls) {
  int fits = 0;
  int best = NONE;
  int k;
  for (k = 0; k < model->active_count; k++) {
    const struct record *record = &model->records[model->active[k]];
    if (record->port != port) continue;
    if (record->allowed >> cls & 1) fits = 1;
    if (record->potential > 0 && (best == NONE || model->active[k] < best)) best = model->active[k];
  }
  return fits ? best : NONE;
}

/*
  The block's deficit is larger than the model's when it had not yet counted
  recent frees. The difference is held as potential claim and becomes real
  when the block evicts for it.
*/
static int claim_draw(int queue, int cells) {
  int port = queue / CLASSES;
  int cls = queue % CLASSES;
  int best = NONE;
  int amount;
  int k;
  for (k = 0; k < model->active_count; k++) {
    const struct record *record = &model->records[model->active[k]];
    if (record->port == port && (record->allowed >> cls & 1) && record->potential > 0 &&
        (best == NONE || narrower(model->active[k], best)))
      best = model->active[k];
  }
  if (best == NONE) best = draw_elsewhere(port, cls);
  if (best == NONE) return 0;
  amount = min_int(cells, model->records[best].potential);
  model->records[best].potential -= amount;
  model->free_cells += amount;
  claim_add(queue, best, amount);
  return amount;
}

/* return a claim that a dequeue start contradicts to its verdict's potential */
static void claim_release(int queue, int amount) {
  int index;
  int last = NONE;
  while (amount > 0 && model->claim_head[queue] != NONE) {
    for (index = model->claim_head[queue]; index != NONE; index = model->entries[index].next)
      if (model->entries[index].amount > 0) last = index;
    if (last == NONE) break;
    {
      struct entry *entry = &model->entries[last];
      int released = min_int(entry->amount, amount);
      struct record *record = &model->records[entry->record];
      entry->amount -= released;
      record->total -= released;
      amount -= released;
      model->claim[queue] -= released;
      model->free_cells -= released;
      record->potential += released;
      record_activate(entry->record);
    }
    claim_compact(queue);
    last = NONE;
  }
}

static void record_release(int index) {
  struct record *record = &model->records[index];
  int c;
  for (c = 0; c < CLASSES; c++) {
    int queue = record->port * CLASSES + c;
    int entry;
    for (entry = model->claim_head[queue]; entry != NONE; entry = model->entries[entry].next) {
      int amount = model->entries[entry].amount;
      if (model->entries[entry].record != index) continue;
      model->entries[entry].amount = 0;
      record->total -= amount;
      record->potential += amount;
      model->claim[queue] -= amount;
      model->free_cells -= amount;
    }
    claim_compact(queue);
  }
}

/* evicted cells beyond the claim are surplus */
static void eviction_apply(int queue, int cells, int use) {
  int surplus = cells - use;
  model->stored[queue] -= cells;
  model->committed[queue] -= cells;
  model->admitted -= cells;
  model->free_cells += surplus;
  if (surplus) deque_push(&model->surpluses, model->cycle, queue, surplus);
}

/* returns whether an inversion was counted, or -1 when no claim covers the eviction */
static int eviction_claim(int queue, int cells) {
  int use;
  int inversion;
  if (model->claim[queue] == 0 && !claim_move(queue, 1)) claim_draw(queue, 1);
  if (model->claim[queue] == 0) return -1;
  use = min_int(cells, model->claim[queue]);
  inversion = claim_use(queue, use);
  if (inversion) model->counts[SBM_COUNT_INVERSIONS]++;
  eviction_apply(queue, cells, use);
  return inversion;
}

static void orphan_add(int cycle, int id, int queue, int cells) {
  struct orphan *orphan;
  model->orphans = (struct orphan *)grow(model->orphans, &model->orphan_capacity, model->orphan_count + 1,
                        sizeof *model->orphans);
  orphan = &model->orphans[model->orphan_count++];
  orphan->cycle = cycle;
  orphan->id = id;
  orphan->queue = queue;
  orphan->cells = cells;
  eviction_apply(queue, cells, 0);
}

static void orphan_undo(const struct orphan *orphan) {
  deque_push(&model->surpluses, orphan->cycle, orphan->queue, -orphan->cells);
  model->stored[orphan->queue] += orphan->cells;
  model->committed[orphan->queue] += orphan->cells;
  model->admitted += orphan->cells;
  model->free_cells -= orphan->cells;
}

/* put orphaned packets back so that a push-out verdict sees the state it was decided on */
static void orphans_restore(void) {
  int k;
  for (k = 0; k < model->orphan_count; k++) {
    orphan_undo(&model->orphans[k]);
    model->restored[model->orphans[k].queue] += model->orphans[k].cells;
  }
}

/* orphans on queues that the verdict has just claimed are covered by it */
static void orphans_settle(void) {
  int count = model->orphan_count;
  int kept = 0;
  int k;
  for (k = 0; k < count; k++) {
    struct orphan orphan = model->orphans[k];
    model->restored[orphan.queue] = 0;
    if (model->claim[orphan.queue] > 0) {
      eviction_claim(orphan.queue, orphan.cells);
    } else {
      model->orphans[kept++] = orphan;
      eviction_apply(orphan.queue, orphan.cells, 0);
    }
  }
  model->orphan_count = kept;
}

/* with no verdict left to come, an orphan takes a misplaced or potential claim */
static void orphans_expire(int cycle) {
  int k;
  for (k = 0; k < model->orphan_count; k++) {
    struct orphan orphan = model->orphans[k];
    if (orphan.cycle >= cycle - DECISION_LAG) continue;
    model->orphans[k--] = model->orphans[--model->orphan_count];
    orphan_undo(&orphan);
    if (eviction_claim(orphan.queue, orphan.cells) >= 0) continue;
    eviction_apply(orphan.queue, orphan.cells, 0);
    fail(orphan.cycle, orphan.id,
         "expected no eviction, queue %d has no outstanding claim, seen %d cells", orphan.queue,
         orphan.cells);
    model->pending_error = 1;
  }
}

/* a claim on the port or a push-out since the response may hold the head back */
static int empty_excused(int queue, int first_record) {
  int port = queue / CLASSES;
  int cls = queue % CLASSES;
  int c;
  int k;
  for (c = 0; c < CLASSES; c++)
    if (model->claim[port * CLASSES + c] > 0) return 1;
  for (k = 0; k < model->active_count; k++) {
    const struct record *record = &model->records[model->active[k]];
    if (record->port == port && record->potential > 0 && (record->allowed >> cls & 1)) return 1;
  }
  for (k = first_record; k < model->record_count; k++)
    if (model->records[k].port == port && (model->records[k].allowed >> cls & 1)) return 1;
  return 0;
}

static void empties_expire(int cycle) {
  int k;
  for (k = 0; k < model->empty_count; k++) {
    struct orphan empty = model->empties[k];
    if (empty.cycle >= cycle - DECISION_LAG) continue;
    model->empties[k--] = model->empties[--model->empty_count];
    if (packet_find(empty.id) == NONE || empty_excused(empty.queue, empty.cells)) continue;
    fail(empty.cycle, empty.id, "expected a start of queue %d (head committed by %d),"
         " seen an empty response", empty.queue, model->packets[packet_find(empty.id)].commit_cycle);
    model->pending_error = 1;
  }
}

/* an error found at a tick is returned by the next event */
static int take_pending(int cycle) {
  model->cycle = cycle;
  orphans_expire(cycle);
  empties_expire(cycle);
  if (!model->pending_error) return 0;
  model->pending_error = 0;
  return 1;
}

/* configuration */

static void clear_state(void) {
  int k;
  model->cycle = 0;
  model->free_cells = model->num_cells;
  model->admitted = 0;
  model->reading = 0;
  for (k = 0; k < CLASSES; k++) {
    model->resv[k] = 0;
    model->alpha[k] = 0;
  }
  for (k = 0; k < QUEUES; k++) {
    model->stored[k] = 0;
    model->committed[k] = 0;
    model->claim[k] = 0;
    model->head[k] = NONE;
    model->tail[k] = NONE;
    model->claim_head[k] = NONE;
    model->claim_tail[k] = NONE;
    model->restored[k] = 0;
  }
  for (k = 0; k < PORTS; k++) model->request[k] = NONE;
  model->requests_tracked = 0;

  free(model->packets);
  model->packets = NULL;
  model->packet_capacity = 0;
  model->packet_free = NONE;
  model->packet_count = 0;
  free(model->buckets);
  model->buckets = NULL;
  rehash(1024);

  free(model->entries);
  model->entries = NULL;
  model->entry_capacity = 0;
  model->entry_free = NONE;
  free(model->records);
  model->records = NULL;
  model->record_count = 0;
  model->record_capacity = 0;
  free(model->active);
  model->active = NULL;
  model->active_count = 0;
  model->active_capacity = 0;

  free(model->orphans);
  model->orphans = NULL;
  model->orphan_count = 0;
  model->orphan_capacity = 0;
  free(model->empties);
  model->empties = NULL;
  model->empty_count = 0;
  model->empty_capacity = 0;
  model->pending_error = 0;

  free(model->frees.items);
  free(model->surpluses.items);
  free(model->departures.items);
  memset(&model->frees, 0, sizeof model->frees);
  memset(&model->surpluses, 0, sizeof model->surpluses);
  memset(&model->departures, 0, sizeof model->departures);
  for (k = 0; k < HISTORY; k++) model->history[k].cycle = NONE;
  model->error[0] = 0;
}

void sbm_model_init(int num_cells, int read_latency, int pushout) {
  if (model) {
    model->num_cells = 0;
    clear_state();
    free(model->buckets);
    free(model);
  }
  model = (struct model *)calloc(1, sizeof *model);
  if (!model) exit(2);
  model->num_cells = num_cells;
  model->read_latency = read_latency;
  model->pushout = pushout != 0;
  clear_state();
}

void sbm_model_reset(void) {
  if (model) clear_state();
}

void sbm_model_set_resv(int cls, int cells) {
  if (model && cls >= 0 && cls < CLASSES) model->resv[cls] = cells;
}

void sbm_model_set_alpha(int cls, int exponent) {
  if (model && cls >= 0 && cls < CLASSES) model->alpha[cls] = clamp_int(exponent, SBM_ALPHA_MIN, SBM_ALPHA_MAX);
}

/*
  The block's claim on a queue never exceeds the queue's committed cells, and
  a claim only shrinks after its verdict. So a verdict's potential is cut to
  what its allowed queues still hold beyond its placed claims, counting
  evictions that still wait for their verdict.
*/
static void potential_limit(struct record *record) {
  int room = -record->total;
  int c;
  int k;
  for (c = 0; c < CLASSES; c++)
    if (record->allowed >> c & 1) room += model->committed[record->port * CLASSES + c];
  for (k = 0; k < model->orphan_count; k++)
    if (model->orphans[k].queue / CLASSES == record->port &&
        (record->allowed >> (model->orphans[k].queue % CLASSES) & 1))
      room += model->orphans[k].cells;
  record->potential = clamp_int(record->potential, 0, max_int(0, room));
}

void sbm_model_tick(int cycle) {
  struct snapshot *snapshot;
  int k;
  if (!model) return;
  model->cycle = cycle;
  orphans_expire(cycle);
  empties_expire(cycle);
  deque_prune(&model->frees, cycle - FREE_WINDOW - DECISION_LAG);
  deque_prune(&model->surpluses, cycle - SURPLUS_WINDOW - DECISION_LAG);
  deque_prune(&model->departures, cycle - VICTIM_WINDOW - DECISION_LAG);

  for (k = 0; k < model->active_count; k++) {
    struct record *record = &model->records[model->active[k]];
    if (record->live > 0 && cycle - record->cycle > CLAIM_TIMEOUT) record_release(model->active[k]);
    potential_limit(record);
    if (record->live == 0 && record->potential == 0) {
      record->active = 0;
      model->active[k--] = model->active[--model->active_count];
    }
  }

  snapshot = &model->history[((unsigned)cycle) % HISTORY];
  snapshot->cycle = cycle;
  live_lengths(snapshot->len);
  /* the block may have applied a start that the ports show later */
  for (k = 0; k < QUEUES; k++) snapshot->short_len[k] = snapshot->len[k] - pending_head(k);
  memcpy(snapshot->resv, model->resv, sizeof snapshot->resv);
  memcpy(snapshot->alpha, model->alpha, sizeof snapshot->alpha);
}

/* verdicts */

static int check_pushout(int cycle, int id, int cells, int arrival, int code, int port, int cls,
                         const struct decision *exact, const struct bounds *bounds, int *ports) {
  int arrival_port = arrival / CLASSES;
  int arrival_class = arrival % CLASSES;
  int high[CLASSES];
  int low[CLASSES];
  char legal[32];
  int c;
  int p;

  *ports = legal_victim_ports(arrival_port, cells, bounds);
  format_ports(legal, sizeof legal, *ports);

  if (code == ADMIT) {
    model->counts[SBM_COUNT_CHECKS]++;
    if (bounds->vis_high < cells)
      return fail(cycle, id, "expected %s, legal vis %d..%d < n %d, seen ADMIT (over-admission)",
                  code_names[exact->code], bounds->vis_low, bounds->vis_high, cells);
    return 0;
  }

  model->counts[SBM_COUNT_CHECKS]++;
  if (bounds->vis_low >= cells)
    return fail(cycle, id, "expected ADMIT, legal vis %d..%d >= n %d, seen %s", bounds->vis_low,
                bounds->vis_high, cells, code_names[code]);

  if (code == DROP_POLICY) {
    int need = cells - bounds->vis_low;
    model->counts[SBM_COUNT_CHECKS]++;
    for (p = 0; p < PORTS; p++) {
      int allowed = allowed_classes(p, arrival_port, arrival_class);
      int sum = 0;
      if (!(*ports >> p & 1)) continue;
      port_offers(p, bounds, high, low);
      for (c = 0; c < CLASSES; c++)
        if (allowed >> c & 1) sum += low[c];
      if (sum < need) return 0;
    }
    return fail(cycle, id, "expected %s port %d class %d, legal ports {%s} offer every deficit up to %d,"
                " seen DROP_POLICY",
                code_names[exact->code], exact->port, exact->cls, legal, need);
  }

  /* ADMIT_PUSHOUT */
  {
    int allowed = allowed_classes(port, arrival_port, arrival_class);
    int need = cells - min_int(bounds->vis_high, cells - 1);
    int sum = 0;
    model->counts[SBM_COUNT_CHECKS] += 4;
    if (!(*ports >> port & 1))
      return fail(cycle, id, "expected %s port %d class %d, legal ports {%s},"
                  " seen ADMIT_PUSHOUT port %d class %d",
                  code_names[exact->code], exact->port, exact->cls, legal, port, cls);
    if (!(allowed >> cls & 1))
      return fail(cycle, id, "expected %s port %d class %d, own port needs a class below %d,"
                  " seen ADMIT_PUSHOUT port %d class %d",
                  code_names[exact->code], exact->port, exact->cls, arrival_class, port, cls);
    port_offers(port, bounds, high, low);
    for (c = 0; c < cls; c++)
      if ((allowed >> c & 1) && low[c] > 0)
        return fail(cycle, id, "expected %s port %d class %d, class %d offers at least %d,"
                    " seen ADMIT_PUSHOUT port %d class %d",
                    code_names[exact->code], exact->port, exact->cls, c, low[c], port, cls);
    if (high[cls] <= 0)
      return fail(cycle, id, "expected %s port %d class %d, class %d offers nothing,"
                  " seen ADMIT_PUSHOUT port %d class %d",
                  code_names[exact->code], exact->port, exact->cls, cls, port, cls);
    for (c = cls; c < CLASSES; c++)
      if (allowed >> c & 1) sum += high[c];
    if (sum < need)
      return fail(cycle, id, "expected %s port %d class %d, offers at most %d for deficit %d,"
                  " seen ADMIT_PUSHOUT port %d class %d",
                  code_names[exact->code], exact->port, exact->cls, sum, need, port, cls);
  }
  return 0;
}

static int check_threshold(int cycle, int id, int cells, int arrival, int code,
                           const struct decision *exact, const struct bounds *bounds) {
  int cls = arrival % CLASSES;
  int len = queue_len(arrival);
  int len_low = len - bounds->pending[arrival];
  int high = threshold(bounds->free_high, bounds->alpha_high[cls]);
  int low = threshold(bounds->free_low, bounds->alpha_low[cls]);
  model->counts[SBM_COUNT_CHECKS]++;
  if (code == ADMIT) {
    if (bounds->vis_high < cells)
      return fail(cycle, id, "expected %s, legal vis %d..%d < n %d, seen ADMIT (over-admission)",
                  code_names[exact->code], bounds->vis_low, bounds->vis_high, cells);
    if (len_low + cells > bounds->resv_high[cls] && len_low + cells > high)
      return fail(cycle, id, "expected %s, len %d + n %d above resv %d and threshold %d,"
                  " seen ADMIT",
                  code_names[exact->code], len_low, cells, bounds->resv_high[cls], high);
    return 0;
  }
  if (bounds->vis_low >= cells && (len + cells <= bounds->resv_low[cls] || len + cells <= low))
    return fail(cycle, id, "expected ADMIT, vis %d..%d, len %d + n %d within resv %d or threshold %d..%d,"
                " seen DROP_THRESHOLD",
                bounds->vis_low, bounds->vis_high, len, cells, bounds->resv_low[cls], low, high);
  return 0;
}

static void apply_pushout(int cells, int arrival, int port, int cls,
                          const struct decision *exact, const struct bounds *bounds) {
  int allowed = allowed_classes(port, arrival / CLASSES, arrival % CLASSES);
  int firm = clamp_int(cells - bounds->vis_high, 1, cells);
  int rest = firm;
  int taken = 0;
  int index;
  struct record *record;
  int c;

  model->records = (struct record *)grow(model->records, &model->record_capacity, model->record_count + 1,
                        sizeof *model->records);
  index = model->record_count++;
  record = &model->records[index];
  record->port = port;
  record->cls = cls;
  record->allowed = allowed & ~((1 << cls) - 1);
  record->potential = max_int(0, cells - bounds->vis_low - firm);
  record->exact_port = exact->port;
  record->exact_mask = exact->mask;
  record->live = 0;
  record->total = 0;
  record->cycle = model->cycle;
  record->active = 0;
  record_activate(index);

  for (c = cls; c < CLASSES && rest > 0; c++) {
    int q = port * CLASSES + c;
    int take;
    if (!(allowed >> c & 1)) continue;
    take = min_int(offer(queue_len(q), queue_elig(q), model->resv[c]), rest);
    if (take <= 0) continue;
    claim_add(q, index, take);
    rest -= take;
    taken += take;
  }

  /* the block found offers the model does not see, so the rest goes where cells are */
  for (c = cls; c < CLASSES && rest > 0; c++) {
    int q = port * CLASSES + c;
    int take;
    if (!(allowed >> c & 1)) continue;
    take = min_int(max_int(0, model->committed[q] - model->claim[q]), rest);
    if (take <= 0) continue;
    claim_add(q, index, take);
    rest -= take;
    taken += take;
  }
  model->free_cells -= cells - taken;
}

static int verdict_event(int cycle, int pipe, int packet_id, int port, int cls, int length, int code,
                         int victim_port_seen, int victim_class_seen) {
  int cells = (length + CELL_BYTES - 1) / CELL_BYTES;
  int arrival = (port & 7) * CLASSES + (cls & 7);
  int malformed = length <= 0 || length > MAX_LENGTH;
  struct decision exact;
  struct bounds bounds;
  int ports = 0;
  int error = 0;

  (void)pipe;
  model->cycle = cycle;
  model->counts[SBM_COUNT_VERDICTS]++;
  if (code == ADMIT_PUSHOUT) model->counts[SBM_COUNT_PUSHOUT_VERDICTS]++;

  model->counts[SBM_COUNT_CHECKS] += 2;
  if (code < 0 || code > DROP_MALFORMED)
    return fail(cycle, packet_id, "expected a code 0..4, seen %d", code);
  if (code != ADMIT_PUSHOUT && (victim_port_seen || victim_class_seen))
    error = fail(cycle, packet_id, "expected victim 0/0 with %s, seen %d/%d", code_names[code],
                 victim_port_seen, victim_class_seen);

  model->counts[SBM_COUNT_CHECKS]++;
  if (malformed) {
    if (code != DROP_MALFORMED) {
      model->counts[SBM_COUNT_VERDICT_DEVIATIONS]++;
      return fail(cycle, packet_id, "expected DROP_MALFORMED for length %d, seen %s", length,
                  code_names[code]);
    }
    return error;
  }
  if (code == DROP_MALFORMED)
    return fail(cycle, packet_id, "length %d is well formed, seen DROP_MALFORMED", length);

  model->counts[SBM_COUNT_CHECKS]++;
  if (model->pushout ? code == DROP_THRESHOLD : (code == ADMIT_PUSHOUT || code == DROP_POLICY))
    error = fail(cycle, packet_id, "%s is not a code of the %s build", code_names[code],
                 model->pushout ? "push-out" : "drop-tail");

  decide_exact(cells, arrival, &exact);
  compute_bounds(arrival, &bounds);
  if (code != exact.code) model->counts[SBM_COUNT_VERDICT_DEVIATIONS]++;
  if (code == ADMIT_PUSHOUT && victim_port_seen != exact.port)
    model->counts[SBM_COUNT_PORT_DEVIATIONS]++;

  if (!error) {
    if (model->pushout)
      error = check_pushout(cycle, packet_id, cells, arrival, code, victim_port_seen & 7,
                            victim_class_seen & 7, &exact, &bounds, &ports);
    else
      error = check_threshold(cycle, packet_id, cells, arrival, code, &exact, &bounds);
  }

  /* follow the block */
  if (code == ADMIT || code == ADMIT_PUSHOUT) {
    if (packet_find(packet_id) != NONE)
      return fail(cycle, packet_id, "packet id is already admitted");
    packet_add(packet_id, arrival, cells);
    model->stored[arrival] += cells;
    model->admitted += cells;
    if (code == ADMIT || !model->pushout)
      model->free_cells -= cells;
    else
      apply_pushout(cells, arrival, victim_port_seen & 7, victim_class_seen & 7, &exact, &bounds);
  }
  return error;
}

int sbm_model_verdict(int cycle, int pipe, int packet_id, int port, int cls, int length, int code,
                      int victim_port_seen, int victim_class_seen) {
  int pending;
  int restored;
  int error;
  if (!model) return 1;
  pending = take_pending(cycle);
  restored = code == ADMIT_PUSHOUT && model->pushout && model->orphan_count;
  if (restored) orphans_restore();
  error = verdict_event(cycle, pipe, packet_id, port, cls, length, code, victim_port_seen, victim_class_seen);
  if (restored) orphans_settle();
  return pending | error;
}

/* port events */

static int commit_event(int cycle, int packet_id) {
  int index;
  struct packet *packet;
  model->cycle = cycle;
  model->counts[SBM_COUNT_CHECKS]++;
  index = packet_find(packet_id);
  if (index == NONE) return fail(cycle, packet_id, "expected an admitted packet, seen a commit");
  packet = &model->packets[index];
  if (packet->state != IN_FLIGHT)
    return fail(cycle, packet_id, "expected a packet in flight, seen a second commit");
  packet->state = COMMITTED;
  packet->commit_cycle = cycle;
  packet->prev = model->tail[packet->queue];
  packet->next = NONE;
  if (packet->prev != NONE) model->packets[packet->prev].next = index;
  else model->head[packet->queue] = index;
  model->tail[packet->queue] = index;
  model->committed[packet->queue] += packet->cells;
  return 0;
}

int sbm_model_commit(int cycle, int packet_id) {
  int pending;
  if (!model) return 1;
  pending = take_pending(cycle);
  return commit_event(cycle, packet_id) | pending;
}

static int request_event(int cycle, int port, int cls) {
  model->cycle = cycle;
  model->requests_tracked = 1;
  if (port < 0 || port >= PORTS || cls < 0 || cls >= CLASSES)
    return fail(cycle, 0, "expected a dequeue request for port 0..7 class 0..7,"
                " seen %d/%d", port, cls);
  model->request[port] = cls;
  return 0;
}

int sbm_model_request(int cycle, int port, int cls) {
  int pending;
  if (!model) return 1;
  pending = take_pending(cycle);
  return request_event(cycle, port, cls) | pending;
}

static int start_event(int cycle, int packet_id) {
  int index;
  int queue;
  int cells;
  int unclaimed;
  struct packet *packet;
  model->cycle = cycle;
  model->counts[SBM_COUNT_CHECKS] += 2;
  index = packet_find(packet_id);
  if (index == NONE) return fail(cycle, packet_id, "expected a queued packet,"
                                 " seen a dequeue start");
  packet = &model->packets[index];
  queue = packet->queue;
  cells = packet->cells;
  model->request[queue / CLASSES] = NONE;
  if (packet->state != COMMITTED)
    return fail(cycle, packet_id, "expected a committed packet, seen a dequeue start in flight");
  if (model->head[queue] != index)
    return fail(cycle, packet_id, "expected packet %d at the head of queue %d, seen a later one",
                model->packets[model->head[queue]].id, queue);

  unclaimed = max_int(0, model->committed[queue] - model->claim[queue]);
  if (cells > unclaimed) claim_release(queue, min_int(cells - unclaimed, model->claim[queue]));

  model->stored[queue] -= cells;
  model->committed[queue] -= cells;
  model->reading += cells;
  deque_push(&model->departures, cycle, queue, cells);
  packet_remove(index);
  return 0;
}

int sbm_model_start(int cycle, int packet_id) {
  int pending;
  if (!model) return 1;
  pending = take_pending(cycle);
  return start_event(cycle, packet_id) | pending;
}

int sbm_model_evict(int cycle, int packet_id, int queue, int cells) {
  int index;
  int later;
  int error;
  struct packet *packet;
  if (!model) return 1;
  error = take_pending(cycle);
  model->counts[SBM_COUNT_EVICTIONS]++;
  model->counts[SBM_COUNT_CHECKS] += 4;
  if (!model->pushout) return fail(cycle, packet_id, "expected no eviction in the drop-tail build,"
                                   " seen one");
  index = packet_find(packet_id);
  if (index == NONE) return fail(cycle, packet_id, "expected a queued packet, seen an eviction");
  packet = &model->packets[index];
  if (packet->state != COMMITTED)
    return fail(cycle, packet_id, "expected a committed packet, seen an eviction in flight");
  if (packet->queue != queue || packet->cells != cells)
    return fail(cycle, packet_id, "expected queue %d with %d cells, seen eviction from %d with %d",
                packet->queue, packet->cells, queue, cells);

  for (later = packet->next; later != NONE; later = model->packets[later].next)
    if (model->packets[later].commit_cycle < cycle - COMMIT_WINDOW - DECISION_LAG) {
      error |= fail(cycle, packet_id, "expected packet %d at the tail of queue %d,"
                    " seen an earlier one (packet %d committed by %d, %d cycles ago)",
                    model->packets[model->tail[queue]].id, queue, model->packets[later].id,
                    model->packets[later].commit_cycle, cycle - model->packets[later].commit_cycle);
      break;
    }

  deque_push(&model->departures, cycle, queue, cells);
  if (model->claim[queue] > 0) eviction_claim(queue, cells);
  else orphan_add(cycle, packet_id, queue, cells);
  packet_remove(index);
  return error;
}

static int empty_event(int cycle, int queue, int offered) {
  int head;
  int port = queue / CLASSES;
  model->cycle = cycle;
  model->counts[SBM_COUNT_CHECKS]++;
  if (queue < 0 || queue >= QUEUES) return fail(cycle, 0, "expected queue 0..63, seen %d", queue);
  model->request[port] = NONE;
  head = model->head[queue];
  if (head == NONE) return 0;
  if (model->packets[head].commit_cycle >= offered - COMMIT_WINDOW - START_WINDOW - DECISION_LAG) return 0;

  if (empty_excused(queue, model->record_count)) return 0;

  /* the claim that holds the head back may belong to a verdict not yet shown */
  model->empties = (struct orphan *)grow(model->empties, &model->empty_capacity, model->empty_count + 1,
                        sizeof *model->empties);
  model->empties[model->empty_count].cycle = cycle;
  model->empties[model->empty_count].id = model->packets[head].id;
  model->empties[model->empty_count].queue = queue;
  model->empties[model->empty_count].cells = model->record_count;
  model->empty_count++;
  return 0;
}

int sbm_model_empty_offered(int cycle, int queue, int offered) {
  int pending;
  if (!model) return 1;
  pending = take_pending(cycle);
  return empty_event(cycle, queue, min_int(offered, cycle)) | pending;
}

int sbm_model_empty(int cycle, int queue) { return sbm_model_empty_offered(cycle, queue, cycle); }

static int free_event(int cycle, int cells) {
  model->cycle = cycle;
  model->counts[SBM_COUNT_CHECKS]++;
  if (cells <= 0 || cells > model->reading)
    return fail(cycle, 0, "expected a free of at most %d cells being read, seen %d", model->reading,
                cells);
  model->reading -= cells;
  model->admitted -= cells;
  model->free_cells += cells;
  deque_push(&model->frees, cycle, NONE, cells);
  return 0;
}

int sbm_model_free(int cycle, int cells) {
  int pending;
  if (!model) return 1;
  pending = take_pending(cycle);
  return free_event(cycle, cells) | pending;
}

/* statistics */

int sbm_model_queue_len(int queue) {
  if (!model || queue < 0 || queue >= QUEUES) return 0;
  return queue_len(queue);
}

int sbm_model_claim(int queue) {
  if (!model || queue < 0 || queue >= QUEUES) return 0;
  return model->claim[queue];
}

int sbm_model_count(int which) {
  int sum = 0;
  int q;
  if (!model) return 0;
  switch (which) {
    case SBM_COUNT_FREE_CELLS:
      return model->free_cells;
    case SBM_COUNT_EXACT_ADMITTED_CELLS:
      return model->admitted;
    case SBM_COUNT_CLAIMS:
      for (q = 0; q < QUEUES; q++) sum += model->claim[q];
      return sum;
    default:
      if (which < 0 || which >= 16) return 0;
      return model->counts[which];
  }
}

const char *sbm_model_error(void) { return model ? model->error : "model not initialized"; }
