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
#define WINDOW SBM_MODEL_WINDOW_PACKETS
#define TRACK SBM_MODEL_WINDOW_TRACK
#define OVERSHOOT 71
#define PIPES 4

#define VERDICT_LATENCY 4
#define DECISION_DELAY 2
#define COMMIT_DELAY 2
#define FREE_DELAY 2
#define REPORT_DELAY 2
#define REG_DELAY 2
#define RESV_LAG 4
#define START_BEAT 2
#define START_WINDOW 2048
#define DEQ_REQUESTS 4
/* held requests and ended ones whose start the model has yet to decide */
#define DEQ_RECORDS 16
#define SEQ_MASK 0xffff

#define HISTORY 32
#define BUCKETS 64
#define COUNTS 32

#define ADMIT SBM_VERDICT_ADMIT
#define ADMIT_PUSHOUT SBM_VERDICT_ADMIT_PUSHOUT
#define DROP_POLICY SBM_VERDICT_DROP_POLICY
#define DROP_THRESHOLD SBM_VERDICT_DROP_THRESHOLD
#define DROP_MALFORMED SBM_VERDICT_DROP_MALFORMED

#define NONE (-1)

/* packet states */
#define WAITING 1
#define IN_FLIGHT 2
#define QUEUED 3
#define NAMED 4
#define BEYOND 5
#define EVICTED 6
#define STARTED 7

/* delayed state events, each applied at the end of decision cycle
   seen + delay - 1 so that decisions from seen + delay see it */
#define EVENT_COMMIT 1
#define EVENT_FREE 2
#define EVENT_REPORT 3

struct packet {
  int id;
  int state;
  int pipe;
  int queue;
  int cells;
  int length;
  int descriptor_cycle;
  int verdict_seen;
  int verdict_cycle;
  int code;
  int victim_port;
  int victim_class;
  int decided;
  int addresses;
  int first_cell;
  int commit_cycle;
  int in_window;
  int in_track;
  int refilled;
  int claim_verdict;
  int covered;
  int delivered;
  int exact_mark;
  int claim_serial;
  int credit_left;
  int prev;
  int next;
  int chain;
};

struct event {
  int cycle;
  int kind;
  int pipe;
  int packet;
  int value;
};

struct bucket {
  struct event *items;
  int count;
  int capacity;
};

/* a packet that a claim names or covers, in verdict order */
struct claimed {
  int index;
  int id;
  int verdict;
  int serial;
};

struct held_eviction {
  int cycle;
  int lane;
  int queue;
  int first_cell;
  int cells;
};

/* a request a port holds, from its handshake to its last beat's handshake */
struct request {
  int cycle;       /* s, the handshake */
  int cls;
  int start;       /* g, NONE until m_deq_start shows it */
  int decided;     /* the start has been applied in decision cycle g */
  int expected;    /* packet id of the start, NONE for an empty response */
  int beat_cycle;  /* first cycle of the first beat, NONE until seen */
  int seen;        /* packet id of the first beat, NONE for empty */
  int ended;       /* the cycle of its last beat's handshake, NONE before */
  int elig;        /* elig, X and cells_below of the queue in S(g-1) */
  int beyond;
  int below;
};

/* requests in request order, the oldest one not ended is being answered */
struct port_state {
  struct request held[DEQ_RECORDS];
  int count;
  int last_start;  /* g of the latest start since reset */
  int last_end;    /* last beat handshake of the latest response since reset */
  int response;    /* packet of the response in progress */
  int beats;       /* its beats not yet handshaked */
};

struct setting {
  int cycle;
  int cls;
  int value;
};

struct snapshot {
  int cycle;
  int free_cells;
  int len[QUEUES];
  int resv[CLASSES];
};

struct model {
  int num_cells;
  int read_latency;
  int pushout;
  int last;

  struct sbm_decide_state state;
  int track[QUEUES][TRACK];
  int track_count[QUEUES];
  /* unreported straddlers of each queue in the decision order of their claims */
  int *straddlers[QUEUES];
  int straddler_count[QUEUES];
  int straddler_capacity[QUEUES];
  int head[QUEUES];
  int tail[QUEUES];
  int pressed_cycle[QUEUES];
  int started_cycle[QUEUES];
  int lane_cycle[PIPES];

  struct packet *packets;
  int packet_capacity;
  int packet_free;
  int *hash;
  int hash_size;
  int packet_count;

  int *arrivals;
  int arrival_count;
  int arrival_capacity;
  int last_descriptor[PIPES];
  int *waiting[PIPES];
  int waiting_head[PIPES];
  int waiting_count[PIPES];
  int waiting_capacity[PIPES];


  struct bucket buckets[BUCKETS];
  struct held_eviction *evictions;
  int eviction_count;
  int eviction_capacity;
  int evict_window;
  struct claimed *claimed;
  int claimed_head;
  int claimed_count;
  int claimed_capacity;
  struct port_state ports[PORTS];

  struct setting *settings;
  int setting_count;
  int setting_capacity;
  int alpha_now[CLASSES];
  int reading;

  struct snapshot history[HISTORY];

  /* uncovered straddler cells before their reports, in all and per queue,
     and the part of them that exact LQD would already have spent */
  int pending_surplus;
  int pending_queue[QUEUES];
  int pending_spent;
  int decision_serial;
  int first_decision;
  int last_decision;

  int counts[COUNTS];
  int errors_since_tick;
  char error[1024];
};

static struct model *model;

static const char *code_names[8] = {"ADMIT", "ADMIT_PUSHOUT", "DROP_POLICY", "DROP_THRESHOLD",
                                    "DROP_MALFORMED", "CODE5", "CODE6", "CODE7"};

static char decide_error[256];

static int min_int(int a, int b) { return a < b ? a : b; }

static int max_int(int a, int b) { return a > b ? a : b; }

/*
  A claim merges every entry whose count is not below its own: those claims
  are served before it, so its count decides the start rule until it is paid.
  The counts therefore rise from the oldest entry, which holds the smallest.
  A claim that finds four smaller entries joins the newest one.
*/
static void region_front(struct sbm_decide_queue *queue) {
  while (queue->region_count > 0 && queue->region_owed[0] == 0) {
    memmove(&queue->region_owed[0], &queue->region_owed[1], sizeof(int) * (size_t)(queue->region_count - 1));
    memmove(&queue->region_below[0], &queue->region_below[1], sizeof(int) * (size_t)(queue->region_count - 1));
    queue->region_count--;
  }
  queue->cells_below = queue->region_count > 0 ? queue->region_below[0] : 0;
}

void sbm_model_region_claim(struct sbm_decide_queue *queue, int cells, int below) {
  int kept = 0;
  int merged = cells;
  int entry;
  while (kept < queue->region_count && queue->region_below[kept] < below) kept++;
  if (kept == SBM_MODEL_REGION_ENTRIES) {
    queue->region_owed[kept - 1] += cells;
  } else {
    for (entry = kept; entry < queue->region_count; entry++) merged += queue->region_owed[entry];
    queue->region_owed[kept] = merged;
    queue->region_below[kept] = below;
    queue->region_count = kept + 1;
  }
  region_front(queue);
}

void sbm_model_region_start(struct sbm_decide_queue *queue, int cells) {
  int entry;
  for (entry = 0; entry < queue->region_count; entry++) queue->region_below[entry] -= cells;
  region_front(queue);
}

void sbm_model_region_pay(struct sbm_decide_queue *queue, int cells) {
  int entry;
  for (entry = 0; entry < queue->region_count && cells > 0; entry++) {
    int part = min_int(queue->region_owed[entry], cells);
    queue->region_owed[entry] -= part;
    cells -= part;
  }
  region_front(queue);
}

void sbm_model_region_surplus(struct sbm_decide_queue *queue, int cells) {
  int entry;
  for (entry = 0; entry < queue->region_count; entry++)
    queue->region_below[entry] = max_int(0, queue->region_below[entry] - cells);
  region_front(queue);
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

/* the first error of a tick is kept, later ones are counted */
static void fail(int cycle, const char *format, ...) {
  va_list args;
  model->counts[SBM_COUNT_ERRORS]++;
  if (model->errors_since_tick++) return;
  {
    int length = snprintf(model->error, sizeof model->error, "cycle %d: ", cycle);
    va_start(args, format);
    vsnprintf(model->error + length, sizeof model->error - (size_t)length, format, args);
    va_end(args);
  }
}

static void check(int condition, int cycle, const char *format, ...) {
  va_list args;
  model->counts[SBM_COUNT_CHECKS]++;
  if (condition) return;
  model->counts[SBM_COUNT_ERRORS]++;
  if (model->errors_since_tick++) return;
  {
    int length = snprintf(model->error, sizeof model->error, "cycle %d: ", cycle);
    va_start(args, format);
    vsnprintf(model->error + length, sizeof model->error - (size_t)length, format, args);
    va_end(args);
  }
}

/* decision on an explicit state */

static int cells_of(int length) {
  if (length <= 0 || length > MAX_LENGTH) return 0;
  return (length + CELL_BYTES - 1) / CELL_BYTES;
}

static int window_cells(const struct sbm_decide_queue *queue) {
  int sum = 0;
  int k;
  for (k = 0; k < queue->window_count; k++) sum += queue->window[k].cells;
  return sum;
}

static int threshold(int free_cells, int exponent) {
  if (free_cells < 0) free_cells = 0;
  return exponent >= 0 ? free_cells << exponent : free_cells >> -exponent;
}

static int class_offer(const struct sbm_decide_queue *queue, int resv) {
  int offer;
  if (resv == 0) offer = queue->elig;
  else offer = max_int(0, min_int(queue->elig, queue->len - resv - OVERSHOOT));
  return max_int(0, offer);
}

static int decide_invalid(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(decide_error, sizeof decide_error, format, args);
  va_end(args);
  return -1;
}

static int state_valid(const struct sbm_decide_state *state, const struct sbm_decide_arrival *arrival) {
  int q;
  int c;
  if (arrival->port < 0 || arrival->port >= PORTS || arrival->cls < 0 || arrival->cls >= CLASSES)
    return decide_invalid("arrival port %d class %d out of range", arrival->port, arrival->cls);
  if (state->free_cells < 0) return decide_invalid("negative free count %d", state->free_cells);
  for (c = 0; c < CLASSES; c++)
    if (state->resv[c] < 0 || state->lag_resv[c] < 0 || state->alpha[c] < -4 || state->alpha[c] > 4)
      return decide_invalid("class %d settings out of range", c);
  for (q = 0; q < QUEUES; q++) {
    const struct sbm_decide_queue *queue = &state->queue[q];
    int k;
    if (queue->window_count < 0 || queue->window_count > WINDOW)
      return decide_invalid("queue %d window count %d", q, queue->window_count);
    for (k = 0; k < queue->window_count; k++)
      if (queue->window[k].cells < 1 || queue->window[k].cells > MAX_LENGTH / CELL_BYTES)
        return decide_invalid("queue %d window entry %d of %d cells", q, k, queue->window[k].cells);
    if (queue->elig < window_cells(queue) || queue->len < queue->elig || queue->lag_len < 0)
      return decide_invalid("queue %d counts out of order (len %d elig %d window %d)", q, queue->len,
                            queue->elig, window_cells(queue));
    if (queue->beyond < 0 || (queue->beyond > 0 && (queue->cells_below < 0 ||
                                                     queue->cells_below > queue->elig - window_cells(queue))))
      return decide_invalid("queue %d region (beyond %d below %d) out of range", q, queue->beyond,
                            queue->cells_below);
  }
  return 0;
}

/* the decision, applied to the state in place, leaving result->next alone */
static int decide_core(struct sbm_decide_state *state, const struct sbm_decide_arrival *arrival,
                       struct sbm_decide_result *result) {
  int n = cells_of(arrival->length);
  int target = arrival->port * CLASSES + arrival->cls;
  int held = 0;
  int own;
  int plen[PORTS];
  int offer[CLASSES];
  int ideal_offer[CLASSES];
  int allowed;
  int offered = 0;
  int ideal_offered = 0;
  int victim = 0;
  int rest;
  int taken_total = 0;
  int q;
  int p;
  int c;

  result->code = DROP_MALFORMED;
  result->victim_port = 0;
  result->victim_class = 0;
  result->cells = n;
  result->visible = 0;
  result->deficit = 0;
  result->surplus = 0;
  result->beyond_decision = 0;
  memset(result->claim, 0, sizeof result->claim);
  result->ideal_code = DROP_MALFORMED;
  result->ideal_victim_port = 0;
  result->ideal_victim_class = 0;
  if (n == 0) return result->code;

  for (q = 0; q < QUEUES; q++) held += max_int(0, state->lag_resv[q % CLASSES] - state->queue[q].lag_len);
  own = max_int(0, state->lag_resv[arrival->cls] - state->queue[target].lag_len);
  result->visible = state->free_cells - (held - own);
  if (result->visible < 0) result->visible = 0;
  if (result->visible > state->free_cells) result->visible = state->free_cells;

  if (!state->pushout) {
    int len = state->queue[target].len;
    int fits = len + n <= state->resv[arrival->cls] ||
               len + n <= threshold(state->free_cells, state->alpha[arrival->cls]);
    result->code = result->visible >= n && fits ? ADMIT : DROP_THRESHOLD;
    result->ideal_code = result->code;
    if (result->code == ADMIT) {
      state->free_cells -= n;
      state->queue[target].len += n;
    }
    return result->code;
  }

  if (result->visible >= n) {
    result->code = ADMIT;
    result->ideal_code = ADMIT;
    state->free_cells -= n;
    state->queue[target].len += n;
    return result->code;
  }

  /* victim port and class offers */
  result->deficit = n - result->visible;
  for (p = 0; p < PORTS; p++) {
    plen[p] = (p == arrival->port) ? n : 0;
    for (c = 0; c < CLASSES; c++) plen[p] += state->queue[p * CLASSES + c].len;
    if (plen[p] > plen[victim]) victim = p;
  }
  allowed = victim != arrival->port ? 0xff : (1 << arrival->cls) - 1;
  for (c = 0; c < CLASSES; c++) {
    const struct sbm_decide_queue *queue = &state->queue[victim * CLASSES + c];
    offer[c] = (allowed >> c & 1) ? class_offer(queue, state->resv[c]) : 0;
    ideal_offer[c] = offer[c];
    offered += offer[c];
    ideal_offered += ideal_offer[c];
  }

  /* exact LQD on the unadjusted state, for the victim deviation count */
  if (ideal_offered >= result->deficit) {
    result->ideal_code = ADMIT_PUSHOUT;
    result->ideal_victim_port = victim;
    for (c = 0; c < CLASSES && ideal_offer[c] == 0; c++) continue;
    result->ideal_victim_class = c;
  } else {
    result->ideal_code = DROP_POLICY;
  }

  if (offered < result->deficit) {
    result->code = DROP_POLICY;
    return result->code;
  }

  /* claims, lowest class first */
  result->code = ADMIT_PUSHOUT;
  result->victim_port = victim;
  result->victim_class = NONE;
  rest = result->deficit;
  for (c = 0; c < CLASSES && rest > 0; c++) {
    struct sbm_decide_queue *queue = &state->queue[victim * CLASSES + c];
    struct sbm_decide_claim *claim = &result->claim[c];
    if (!(allowed >> c & 1)) continue;
    while (rest > 0 && claim->taken < offer[c] && queue->window_count > 0) {
      const struct sbm_decide_packet *top = &queue->window[--queue->window_count];
      if (claim->named == 0) claim->first_cell = top->first_cell;
      claim->named++;
      claim->named_cells += top->cells;
      claim->taken += top->cells;
      rest = max_int(0, rest - top->cells);
    }
    if (rest > 0 && claim->taken < offer[c]) {
      int beyond = min_int(rest, offer[c] - claim->taken);
      claim->beyond = beyond;
      claim->taken += beyond;
      rest -= beyond;
      queue->beyond += beyond;
      result->beyond_decision = 1;
    }
    if (claim->taken == 0) continue;
    claim->seq = queue->commit_seq;
    queue->len -= claim->taken;
    queue->elig -= claim->taken;
    if (claim->beyond > 0) sbm_model_region_claim(queue, claim->beyond, queue->elig);
    taken_total += claim->taken;
    if (result->victim_class == NONE) result->victim_class = c;
  }
  result->surplus = taken_total - result->deficit;
  state->free_cells += result->surplus - result->visible;
  state->queue[target].len += n;
  return result->code;
}

int sbm_model_decide(const struct sbm_decide_state *state, const struct sbm_decide_arrival *arrival,
                     struct sbm_decide_result *result) {
  decide_error[0] = 0;
  if (!state || !arrival || !result) return decide_invalid("null argument");
  if (state_valid(state, arrival)) {
    if (model) snprintf(model->error, sizeof model->error, "sbm_model_decide: %s", decide_error);
    return -1;
  }
  if (&result->next != state) result->next = *state;
  return decide_core(&result->next, arrival, result);
}

/* packet table */

static unsigned hash_of(int id) { return ((unsigned)id * 2654435761u) & (unsigned)(model->hash_size - 1); }

static int packet_find(int id) {
  int index = model->hash[hash_of(id)];
  while (index != NONE && model->packets[index].id != id) index = model->packets[index].chain;
  return index;
}

static void rehash(int size) {
  int k;
  free(model->hash);
  model->hash = (int *)malloc(sizeof(int) * (size_t)size);
  if (!model->hash) exit(2);
  model->hash_size = size;
  for (k = 0; k < size; k++) model->hash[k] = NONE;
  for (k = 0; k < model->packet_capacity; k++) {
    struct packet *packet = &model->packets[k];
    if (packet->state) {
      int *slot = &model->hash[hash_of(packet->id)];
      packet->chain = *slot;
      *slot = k;
    }
  }
}

static int packet_add(int id) {
  int index;
  int *slot;
  if (model->packet_free == NONE) {
    int old = model->packet_capacity;
    int k;
    model->packets = (struct packet *)grow(model->packets, &model->packet_capacity, old + 1,
                                           sizeof *model->packets);
    for (k = model->packet_capacity - 1; k >= old; k--) {
      model->packets[k].state = 0;
      model->packets[k].chain = model->packet_free;
      model->packet_free = k;
    }
  }
  index = model->packet_free;
  model->packet_free = model->packets[index].chain;
  memset(&model->packets[index], 0, sizeof model->packets[index]);
  model->packets[index].id = id;
  model->packets[index].state = WAITING;
  model->packets[index].prev = NONE;
  model->packets[index].next = NONE;
  model->packet_count++;
  if (model->packet_count > model->hash_size) {
    rehash(model->hash_size * 4);
  } else {
    slot = &model->hash[hash_of(id)];
    model->packets[index].chain = *slot;
    *slot = index;
  }
  return index;
}

static void list_remove(int index) {
  struct packet *packet = &model->packets[index];
  int queue = packet->queue;
  if (packet->prev != NONE) model->packets[packet->prev].next = packet->next;
  else model->head[queue] = packet->next;
  if (packet->next != NONE) model->packets[packet->next].prev = packet->prev;
  else model->tail[queue] = packet->prev;
  packet->prev = NONE;
  packet->next = NONE;
}

static void packet_remove(int index) {
  struct packet *packet = &model->packets[index];
  int *slot = &model->hash[hash_of(packet->id)];
  while (*slot != index) slot = &model->packets[*slot].chain;
  *slot = packet->chain;
  packet->state = 0;
  packet->chain = model->packet_free;
  model->packet_free = index;
  model->packet_count--;
}

/* delayed events */

static void event_add(int cycle, int kind, int pipe, int packet, int value) {
  struct bucket *bucket = &model->buckets[(unsigned)cycle % BUCKETS];
  struct event *event;
  bucket->items = (struct event *)grow(bucket->items, &bucket->capacity, bucket->count + 1, sizeof *bucket->items);
  event = &bucket->items[bucket->count++];
  event->cycle = cycle;
  event->kind = kind;
  event->pipe = pipe;
  event->packet = packet;
  event->value = value;
}

/* eviction deadline */

static void claimed_add(int index) {
  struct claimed *entry;
  if (model->claimed_head > 0 && model->claimed_head + model->claimed_count >= model->claimed_capacity) {
    memmove(model->claimed, model->claimed + model->claimed_head, sizeof *model->claimed * (size_t)model->claimed_count);
    model->claimed_head = 0;
  }
  model->claimed = (struct claimed *)grow(model->claimed, &model->claimed_capacity,
                                          model->claimed_head + model->claimed_count + 1, sizeof *model->claimed);
  entry = &model->claimed[model->claimed_head + model->claimed_count++];
  entry->index = index;
  entry->id = model->packets[index].id;
  entry->verdict = model->packets[index].claim_verdict;
  entry->serial = model->packets[index].claim_serial;
}

/*
  Entries are in verdict order, so only the oldest one still without its
  event can be late. The check runs before the events of the cycle are
  matched, so an event in cycle verdict + window is the last in time. A late
  packet is reported once and leaves the list.
*/
static void deadline_check(int cycle) {
  while (model->claimed_count > 0) {
    const struct claimed *entry = &model->claimed[model->claimed_head];
    const struct packet *packet = &model->packets[entry->index];
    if (packet->id == entry->id && (packet->state == NAMED || packet->state == BEYOND)) {
      if (model->evict_window <= 0 || cycle <= entry->verdict + model->evict_window) return;
      fail(cycle,
           "packet %d of queue %d (cell %d, %d cells), claimed with the verdict of cycle %d, has no eviction "
           "event by cycle %d (EVICT_WINDOW %d)",
           packet->id, packet->queue, packet->first_cell, packet->cells, entry->verdict,
           entry->verdict + model->evict_window, model->evict_window);
    }
    model->claimed_head++;
    model->claimed_count--;
  }
}

/* state history, for U and own and for register reads */

static struct snapshot *snapshot_at(int cycle) {
  struct snapshot *snapshot = &model->history[(unsigned)cycle % HISTORY];
  return snapshot->cycle == cycle ? snapshot : NULL;
}

static void snapshot_take(int cycle) {
  struct snapshot *snapshot = &model->history[(unsigned)cycle % HISTORY];
  int q;
  snapshot->cycle = cycle;
  snapshot->free_cells = model->state.free_cells;
  for (q = 0; q < QUEUES; q++) snapshot->len[q] = model->state.queue[q].len;
  memcpy(snapshot->resv, model->state.resv, sizeof snapshot->resv);
}

/* register writes take effect from decision cycle w + REG_DELAY */
static void settings_apply(int cycle) {
  int kept = 0;
  int k;
  for (k = 0; k < model->setting_count; k++) {
    struct setting *setting = &model->settings[k];
    if (setting->cycle + REG_DELAY <= cycle) {
      if (setting->cls >= CLASSES) model->alpha_now[setting->cls - CLASSES] = setting->value;
      else model->state.resv[setting->cls] = setting->value;
    } else {
      model->settings[kept++] = *setting;
    }
  }
  model->setting_count = kept;
  memcpy(model->state.alpha, model->alpha_now, sizeof model->alpha_now);
}

static void lag_apply(int cycle) {
  const struct snapshot *snapshot = snapshot_at(cycle - RESV_LAG);
  int q;
  for (q = 0; q < QUEUES; q++) model->state.queue[q].lag_len = snapshot ? snapshot->len[q] : 0;
  if (snapshot) memcpy(model->state.lag_resv, snapshot->resv, sizeof snapshot->resv);
  else memset(model->state.lag_resv, 0, sizeof model->state.lag_resv);
}

/* tracked list and window of one queue */

/*
  The window is the top of the tracked list in every state. Within a decision
  cycle pops shrink it without a refill, and window_load restores it at the
  end of the cycle, when entries from below may move in.
*/
static int window_load(int queue, int refill) {
  struct sbm_decide_queue *state = &model->state.queue[queue];
  int count = model->track_count[queue];
  int bottom = count > WINDOW ? count - WINDOW : 0;
  int entered = 0;
  int k;
  for (k = 0; k < bottom; k++) model->packets[model->track[queue][k]].in_window = 0;
  for (k = bottom; k < count; k++) {
    struct packet *packet = &model->packets[model->track[queue][k]];
    if (!packet->in_window) {
      entered++;
      if (refill) packet->refilled = 1;
      packet->in_window = 1;
    }
    state->window[k - bottom].first_cell = packet->first_cell;
    state->window[k - bottom].cells = packet->cells;
  }
  state->window_count = count - bottom;
  return entered;
}

/* a commit goes on top, and the 33rd entry leaves for good */
static void track_push(int queue, int index) {
  int *track = model->track[queue];
  if (model->track_count[queue] == TRACK) {
    model->packets[track[0]].in_track = 0;
    model->packets[track[0]].in_window = 0;
    memmove(&track[0], &track[1], sizeof(int) * (TRACK - 1));
    model->track_count[queue]--;
  }
  track[model->track_count[queue]++] = index;
  model->packets[index].in_track = 1;
  model->packets[index].in_window = 1;
}

static int track_remove_bottom(int queue, int index) {
  int *track = model->track[queue];
  if (model->track_count[queue] == 0 || track[0] != index) return 1;
  memmove(&track[0], &track[1], sizeof(int) * (TRACK - 1));
  model->track_count[queue]--;
  model->packets[index].in_track = 0;
  model->packets[index].in_window = 0;
  return 0;
}

/* starts */

/*
  The head is the oldest packet that is not named. Packets that a claim
  evicts beyond a window stay eligible until their reports, and the start
  rule's count of cells below keeps them from starting.
*/
static int queue_head(int queue) {
  int index;
  for (index = model->head[queue]; index != NONE; index = model->packets[index].next)
    if (model->packets[index].state != NAMED) return index;
  return NONE;
}

/* ended requests leave once their starts are decided */
static void requests_drop(struct port_state *state) {
  int kept = 0;
  int k;
  for (k = 0; k < state->count; k++)
    if (!(state->held[k].ended != NONE && state->held[k].decided)) state->held[kept++] = state->held[k];
  state->count = kept;
}

/* the oldest request whose response has not ended, NULL for none */
static struct request *request_answered(struct port_state *state) {
  int k;
  for (k = 0; k < state->count; k++)
    if (state->held[k].ended == NONE) return &state->held[k];
  return NULL;
}

/* held at the end of the cycle before, so a response that ends in this cycle still counts */
static int requests_held(const struct port_state *state, int cycle) {
  int held = 0;
  int k;
  for (k = 0; k < state->count; k++) held += state->held[k].ended == NONE || state->held[k].ended == cycle;
  return held;
}

/* the first beat against the start's decision, once both are known */
static void response_compare(int cycle, int port, const struct request *request) {
  check(request->seen == request->expected, cycle,
        "port %d class %d request of cycle %d started in %d: response is packet %d, expected %s %d "
        "(elig %d, beyond %d, below %d)", port, request->cls, request->cycle, request->start, request->seen,
        request->expected == NONE ? "empty" : "packet", request->expected, request->elig, request->beyond,
        request->below);
}

static void start_apply(int cycle, int port, struct request *request) {
  int queue = port * CLASSES + request->cls;
  struct sbm_decide_queue *counts = &model->state.queue[queue];
  int head = queue_head(queue);
  int expected = NONE;

  if (head != NONE && counts->elig > 0) {
    const struct packet *packet = &model->packets[head];
    if (counts->beyond == 0 || packet->cells <= counts->cells_below) expected = head;
    if (expected != NONE && packet->state != QUEUED)
      fail(cycle, "model: the start rule lets packet %d of queue %d start, which a claim evicts", packet->id, queue);
  }
  request->decided = 1;
  request->expected = expected == NONE ? NONE : model->packets[expected].id;
  request->elig = counts->elig;
  request->beyond = counts->beyond;
  request->below = counts->cells_below;
  if (request->beat_cycle != NONE) response_compare(cycle, port, request);

  if (model->pressed_cycle[queue] >= cycle - 1) model->counts[SBM_COUNT_START_CLAIM_MEETINGS]++;
  model->started_cycle[queue] = cycle;
  if (expected == NONE) {
    model->counts[SBM_COUNT_EMPTY_RESPONSES]++;
    return;
  }

  {
    struct packet *packet = &model->packets[expected];
    counts->len -= packet->cells;
    counts->elig -= packet->cells;
    if (counts->beyond > 0) sbm_model_region_start(counts, packet->cells);
    if (packet->in_track && track_remove_bottom(queue, expected))
      fail(cycle, "model: started packet %d is tracked but not the bottom entry", packet->id);
    if (window_load(queue, 0))
      fail(cycle, "model: queue %d window grew at a start", queue);
    list_remove(expected);
    packet->state = STARTED;
    model->counts[SBM_COUNT_STARTS]++;
    model->reading += packet->cells;
    if (packet->delivered) packet_remove(expected);
  }
}

/* a packet named or covered by the decision being made */
static void eviction_tally(const struct packet *packet) {
  model->counts[SBM_COUNT_CLAIMED_PACKETS]++;
  if (packet->exact_mark != model->decision_serial) model->counts[SBM_COUNT_INVERSIONS]++;
}

/* the beyond part of a claim, newest eligible packets outside the window first */
static void beyond_mark(int cycle, int queue, int cells) {
  int remaining = cells;
  int index;
  for (index = model->tail[queue]; index != NONE && remaining > 0; index = model->packets[index].prev) {
    struct packet *packet = &model->packets[index];
    if (packet->state != QUEUED) continue;
    if (packet->in_window) {
      fail(cycle, "model: queue %d window not empty under a beyond claim", queue);
      return;
    }
    packet->state = BEYOND;
    packet->claim_verdict = cycle + VERDICT_LATENCY - DECISION_DELAY;
    packet->claim_serial = model->decision_serial;
    packet->covered = min_int(packet->cells, remaining);
    claimed_add(index);
    eviction_tally(packet);
    remaining -= packet->covered;
    if (remaining == 0 && packet->covered < packet->cells) {
      int *count = &model->straddler_count[queue];
      packet->credit_left = packet->cells - packet->covered;
      model->pending_surplus += packet->credit_left;
      model->pending_queue[queue] += packet->credit_left;
      model->straddlers[queue] = (int *)grow(model->straddlers[queue], &model->straddler_capacity[queue],
                                             *count + 1, sizeof(int));
      model->straddlers[queue][(*count)++] = index;
    }
  }
  if (remaining > 0) fail(cycle, "model: queue %d has %d beyond cells that no packet holds", queue, remaining);
}

/*
  The uncovered cells of the queue's unreported straddlers go first to later
  claims, each straddler's in the decision order of the claims. A claim's
  walk then covers its beyond cells less this credit.
*/
static int beyond_credit(int queue, int cells) {
  int credit = 0;
  int k;
  for (k = 0; k < model->straddler_count[queue] && credit < cells; k++) {
    struct packet *straddler = &model->packets[model->straddlers[queue][k]];
    int give = min_int(straddler->credit_left, cells - credit);
    straddler->credit_left -= give;
    credit += give;
  }
  model->pending_surplus -= credit;
  model->pending_queue[queue] -= credit;
  model->pending_spent = max_int(0, model->pending_spent - credit);
  return credit;
}

/* arrivals of one decision cycle */

/* queues an arrival could claim from, for the start and claim meeting count */
static int victim_before(const struct sbm_decide_arrival *arrival) {
  int n = cells_of(arrival->length);
  int victim = 0;
  int best = -1;
  int p;
  int c;
  for (p = 0; p < PORTS; p++) {
    int len = p == arrival->port ? n : 0;
    for (c = 0; c < CLASSES; c++) len += model->state.queue[p * CLASSES + c].len;
    if (len > best) {
      best = len;
      victim = p;
    }
  }
  return victim;
}

static void press(int cycle, const struct sbm_decide_arrival *arrival, int victim) {
  int c;
  for (c = 0; c < CLASSES; c++) {
    int queue = victim * CLASSES + c;
    if (victim == arrival->port && c >= arrival->cls) continue;
    if (model->started_cycle[queue] >= cycle - 1) model->counts[SBM_COUNT_START_CLAIM_MEETINGS]++;
    model->pressed_cycle[queue] = cycle;
  }
}

/* reservations held back from an arrival, U less its own share */
static int held_back(const struct sbm_decide_state *state, const struct sbm_decide_arrival *arrival) {
  int target = arrival->port * CLASSES + arrival->cls;
  int held = 0;
  int q;
  for (q = 0; q < QUEUES; q++) held += max_int(0, state->lag_resv[q % CLASSES] - state->queue[q].lag_len);
  return held - max_int(0, state->lag_resv[arrival->cls] - state->queue[target].lag_len);
}

/*
  Exact LQD takes packets whole and frees their surplus at once, so a
  straddler's uncovered cells are free from its claim and not from its
  report. The exact decision sees the state with those cells free and gone
  from their queues, less the cells that earlier exact decisions would have
  used, and sees every eligible packet. It marks the packets it would evict
  with the decision's serial number and returns its code.
*/
static int exact_decide(int cycle, const struct sbm_decide_arrival *arrival, int hidden, int *exact_free_used) {
  int n = cells_of(arrival->length);
  int spare = max_int(0, model->pending_surplus - model->pending_spent);
  int free_exact = model->state.free_cells + spare;
  int visible = free_exact - hidden;
  int plen[PORTS];
  int offer[CLASSES];
  int victim = 0;
  int best = -1;
  int allowed;
  int offered = 0;
  int rest;
  int p;
  int c;

  *exact_free_used = 0;
  if (visible > free_exact) visible = free_exact;
  if (visible < 0) visible = 0;
  if (visible >= n) {
    *exact_free_used = n;
    return ADMIT;
  }

  for (p = 0; p < PORTS; p++) {
    plen[p] = (p == arrival->port) ? n : 0;
    for (c = 0; c < CLASSES; c++) {
      int q = p * CLASSES + c;
      plen[p] += model->state.queue[q].len - model->pending_queue[q];
    }
    if (plen[p] > best) {
      best = plen[p];
      victim = p;
    }
  }
  allowed = victim != arrival->port ? 0xff : (1 << arrival->cls) - 1;
  for (c = 0; c < CLASSES; c++) {
    int q = victim * CLASSES + c;
    struct sbm_decide_queue queue = model->state.queue[q];
    queue.len -= model->pending_queue[q];
    queue.elig -= model->pending_queue[q];
    offer[c] = (allowed >> c & 1) ? class_offer(&queue, model->state.resv[c]) : 0;
    offered += offer[c];
  }
  if (offered < n - visible) return DROP_POLICY;

  /* whole packets from the tail of the lowest class upward */
  rest = n - visible;
  for (c = 0; c < CLASSES && rest > 0; c++) {
    int q = victim * CLASSES + c;
    int taken = 0;
    int index;
    for (index = model->tail[q]; index != NONE && rest > 0 && taken < offer[c];
         index = model->packets[index].prev) {
      struct packet *packet = &model->packets[index];
      if (packet->state != QUEUED) continue;
      packet->exact_mark = model->decision_serial;
      taken += packet->cells;
      rest = max_int(0, rest - packet->cells);
    }
  }
  if (rest > 0) fail(cycle, "model: exact LQD finds %d cells short of its offers on port %d", rest, victim);
  *exact_free_used = visible;
  return ADMIT_PUSHOUT;
}

static void decide_packet(int cycle, int index, int *surplus_before) {
  struct packet *packet;
  struct sbm_decide_arrival arrival;
  struct sbm_decide_result result;
  int window_before[CLASSES];
  int victim;
  int port;
  int hidden;
  int exact_code = ADMIT;
  int exact_free_used = 0;
  int c;

  packet = &model->packets[index];
  arrival.port = packet->queue / CLASSES;
  arrival.cls = packet->queue % CLASSES;
  arrival.length = packet->length;
  port = 0;
  for (c = 0; c < CLASSES; c++) window_before[c] = 0;
  victim = victim_before(&arrival);
  hidden = held_back(&model->state, &arrival);
  model->decision_serial++;
  if (model->state.pushout && cells_of(arrival.length) > 0)
    exact_code = exact_decide(cycle, &arrival, hidden, &exact_free_used);
  if (model->state.pushout) {
    /* the victim port is not known yet, so keep every window count */
    static int counts_before[QUEUES];
    int q;
    for (q = 0; q < QUEUES; q++) counts_before[q] = model->state.queue[q].window_count;
    decide_core(&model->state, &arrival, &result);
    port = result.victim_port;
    for (c = 0; c < CLASSES; c++) window_before[c] = counts_before[port * CLASSES + c];
  } else {
    decide_core(&model->state, &arrival, &result);
  }
  packet = &model->packets[index];
  packet->decided = 1;

  model->counts[SBM_COUNT_VERDICTS]++;
  if (model->first_decision < 0) model->first_decision = cycle;
  model->last_decision = cycle;
  if (model->state.pushout && result.deficit > 0) press(cycle, &arrival, victim);
  if (model->state.pushout && result.cells > 0) {
    int block_free_used = 0;
    int spare = max_int(0, model->pending_surplus - model->pending_spent);
    if (result.code == ADMIT || result.code == ADMIT_PUSHOUT) block_free_used = min_int(result.cells, result.visible);
    model->pending_spent += min_int(spare, max_int(0, exact_free_used - block_free_used));
    if (result.code == ADMIT_PUSHOUT && exact_code == ADMIT) model->counts[SBM_COUNT_SURPLUS_EVICTIONS]++;
    if (result.code == DROP_POLICY && exact_code != DROP_POLICY) model->counts[SBM_COUNT_DEVIATING_DROPS]++;
  }
  if (result.visible > 0 && *surplus_before > 0 && result.code != DROP_MALFORMED)
    model->counts[SBM_COUNT_SURPLUS_REUSE]++;
  if (result.code == ADMIT || result.code == ADMIT_PUSHOUT) model->counts[SBM_COUNT_ADMITTED_CELLS] += result.cells;
  if (result.code == DROP_POLICY) model->counts[SBM_COUNT_POLICY_DROPS]++;
  if (result.code == DROP_POLICY && result.ideal_code == ADMIT_PUSHOUT) model->counts[SBM_COUNT_DROP_DEVIATIONS]++;

  if (result.code == ADMIT_PUSHOUT) {
    model->counts[SBM_COUNT_PUSHOUT_VERDICTS]++;
    if (result.ideal_victim_port != result.victim_port) model->counts[SBM_COUNT_PORT_DEVIATIONS]++;
    if (result.ideal_victim_port != result.victim_port || result.ideal_victim_class != result.victim_class)
      model->counts[SBM_COUNT_VICTIM_DEVIATIONS]++;
    if (result.beyond_decision) model->counts[SBM_COUNT_BEYOND_DECISIONS]++;
    *surplus_before += result.surplus;
    for (c = 0; c < CLASSES; c++) {
      const struct sbm_decide_claim *taken = &result.claim[c];
      int queue = port * CLASSES + c;
      int k;
      int *track = model->track[queue];
      if (taken->taken == 0) continue;
      if (model->track_count[queue] < window_before[c] ||
          model->state.queue[queue].window_count != window_before[c] - taken->named) {
        fail(cycle, "model: queue %d holds %d tracked entries for a window of %d", queue,
             model->track_count[queue], window_before[c]);
        continue;
      }

      /* popped entries leave the tracked list, no refill within the cycle */
      for (k = 0; k < taken->named; k++) {
        int popped = track[--model->track_count[queue]];
        struct packet *named = &model->packets[popped];
        named->state = NAMED;
        named->in_window = 0;
        named->in_track = 0;
        named->claim_verdict = cycle + VERDICT_LATENCY - DECISION_DELAY;
        named->covered = named->cells;
        named->claim_serial = model->decision_serial;
        if (named->refilled) model->counts[SBM_COUNT_REFILLED_CLAIMS]++;
        eviction_tally(named);
        claimed_add(popped);
      }

      /* entries below the window lie in or under the new region */
      if (taken->beyond > 0) {
        while (model->track_count[queue] > 0) {
          struct packet *below = &model->packets[track[--model->track_count[queue]]];
          below->in_track = 0;
          below->in_window = 0;
        }
        beyond_mark(cycle, queue, taken->beyond - beyond_credit(queue, taken->beyond));
      }
    }
  }

  /* compare with the verdict seen */
  packet = &model->packets[index];
  packet->cells = result.cells;
  if (!packet->verdict_seen) {
    check(0, cycle, "packet %d (pipe %d, descriptor cycle %d) has no verdict in cycle %d, expected %s",
          packet->id, packet->pipe, packet->descriptor_cycle, packet->descriptor_cycle + VERDICT_LATENCY,
          code_names[result.code & 7]);
  } else {
    check(packet->code == result.code && packet->victim_port == result.victim_port &&
              packet->victim_class == result.victim_class,
          cycle,
          "packet %d (pipe %d, port %d class %d, %d cells, vis %d, d %d): verdict %s port %d class %d, "
          "expected %s port %d class %d",
          packet->id, packet->pipe, arrival.port, arrival.cls, result.cells, result.visible, result.deficit,
          code_names[packet->code & 7], packet->victim_port, packet->victim_class, code_names[result.code & 7],
          result.victim_port, result.victim_class);
  }

  if (result.code == ADMIT || result.code == ADMIT_PUSHOUT) {
    packet->state = IN_FLIGHT;
  } else {
    check(packet->addresses == 0, cycle, "packet %d is dropped but received %d addresses", packet->id,
          packet->addresses);
    if (packet->addresses == 0) packet_remove(index);
  }
}

static int compare_arrivals(const void *left, const void *right) {
  const struct packet *a = &model->packets[*(const int *)left];
  const struct packet *b = &model->packets[*(const int *)right];
  if (a->descriptor_cycle != b->descriptor_cycle) return a->descriptor_cycle - b->descriptor_cycle;
  return a->pipe - b->pipe;
}

static void arrivals_decide(int cycle) {
  int taken = 0;
  int surplus = 0;
  int k;
  while (taken < model->arrival_count &&
         model->packets[model->arrivals[taken]].descriptor_cycle + DECISION_DELAY <= cycle)
    taken++;
  if (taken > 1) qsort(model->arrivals, (size_t)taken, sizeof(int), compare_arrivals);
  for (k = 0; k < taken; k++) {
    int index = model->arrivals[k];
    if (model->packets[index].descriptor_cycle + DECISION_DELAY != cycle) {
      fail(cycle, "model: packet %d decided late", model->packets[index].id);
      continue;
    }
    decide_packet(cycle, index, &surplus);
  }
  if (taken == 0) return;
  memmove(model->arrivals, model->arrivals + taken, sizeof(int) * (size_t)(model->arrival_count - taken));
  model->arrival_count -= taken;
}

/* delayed state events of one decision cycle */

static int compare_events(const void *left, const void *right) {
  const struct event *a = (const struct event *)left;
  const struct event *b = (const struct event *)right;
  if (a->kind != b->kind) return a->kind - b->kind;
  return a->pipe - b->pipe;
}

static void commit_apply(int cycle, int index) {
  struct packet *packet = &model->packets[index];
  struct sbm_decide_queue *queue = &model->state.queue[packet->queue];
  if (!packet->decided || packet->state != IN_FLIGHT) {
    fail(cycle, "packet %d commits without an admission", packet->id);
    return;
  }
  packet->state = QUEUED;
  packet->prev = model->tail[packet->queue];
  packet->next = NONE;
  if (packet->prev != NONE) model->packets[packet->prev].next = index;
  else model->head[packet->queue] = index;
  model->tail[packet->queue] = index;
  queue->elig += packet->cells;
  queue->commit_seq = (queue->commit_seq + 1) & SEQ_MASK;
  track_push(packet->queue, index);
  model->counts[SBM_COUNT_COMMITS]++;
}

/*
  A straddler's uncovered cells that later claims took as credit lower X(q);
  the rest is surplus.
*/
static void report_apply(int cycle, int index) {
  struct packet *packet = &model->packets[index];
  struct sbm_decide_queue *queue = &model->state.queue[packet->queue];
  int uncovered = packet->cells - packet->covered;
  int surplus = uncovered > 0 ? packet->credit_left : 0;
  int credited = uncovered - surplus;
  if (queue->beyond < packet->covered + credited) {
    fail(cycle, "model: queue %d covers %d and credits %d cells of %d outstanding", packet->queue, packet->covered,
         credited, queue->beyond);
    return;
  }
  queue->beyond -= packet->covered + credited;
  sbm_model_region_pay(queue, packet->covered + credited);
  if (uncovered > 0) {
    int *straddlers = model->straddlers[packet->queue];
    int *count = &model->straddler_count[packet->queue];
    int k;
    for (k = 0; k < *count && straddlers[k] != index; k++) continue;
    if (k == *count) fail(cycle, "model: straddler %d of queue %d is not listed", packet->id, packet->queue);
    else memmove(&straddlers[k], &straddlers[k + 1], sizeof(int) * (size_t)(--*count - k));
  }
  if (surplus > 0) {
    model->pending_surplus -= surplus;
    model->pending_queue[packet->queue] -= surplus;
    if (model->pending_spent > model->pending_surplus) model->pending_spent = model->pending_surplus;
    queue->len -= surplus;
    queue->elig -= surplus;
    sbm_model_region_surplus(queue, surplus);
    model->state.free_cells += surplus;
  }
  if (queue->beyond == 0 && queue->region_count != 0)
    fail(cycle, "model: queue %d region entries left with nothing outstanding", packet->queue);
  list_remove(index);
  packet_remove(index);
}

static void events_apply(int cycle) {
  struct bucket *bucket = &model->buckets[(unsigned)cycle % BUCKETS];
  int kept = 0;
  int due = 0;
  int k;
  for (k = 0; k < bucket->count; k++)
    if (bucket->items[k].cycle == cycle) {
      struct event swap = bucket->items[due];
      bucket->items[due++] = bucket->items[k];
      bucket->items[k] = swap;
    }
  if (due > 1) qsort(bucket->items, (size_t)due, sizeof *bucket->items, compare_events);
  for (k = 0; k < due; k++) {
    const struct event *event = &bucket->items[k];
    switch (event->kind) {
      case EVENT_COMMIT:
        commit_apply(cycle, event->packet);
        break;
      case EVENT_FREE:
        model->state.free_cells += event->value;
        model->reading -= event->value;
        break;
      case EVENT_REPORT:
        report_apply(cycle, event->packet);
        break;
    }
  }
  for (k = due; k < bucket->count; k++)
    if (bucket->items[k].cycle > cycle) bucket->items[kept++] = bucket->items[k];
  bucket->count = kept;
}

/* one decision cycle: starts, arrivals, then what enters S(cycle) */
static void cycle_process(int cycle) {
  int p;
  settings_apply(cycle);
  lag_apply(cycle);
  for (p = 0; p < PORTS; p++) {
    struct port_state *state = &model->ports[p];
    int k;
    for (k = 0; k < state->count; k++)
      if (state->held[k].start != NONE && state->held[k].start == cycle && !state->held[k].decided)
        start_apply(cycle, p, &state->held[k]);
    requests_drop(state);
  }
  arrivals_decide(cycle);
  events_apply(cycle);
  for (p = 0; p < QUEUES; p++) window_load(p, 1);
  snapshot_take(cycle);
  model->last = cycle;

  /* every cell is free, counted in a queue or being read */
  {
    int total = model->state.free_cells + model->reading;
    int q;
    for (q = 0; q < QUEUES; q++) total += model->state.queue[q].len;
    if (total != model->num_cells)
      fail(cycle, "model: F %d, queued and read cells add up to %d of %d", model->state.free_cells, total,
           model->num_cells);
  }
}

/* evictions seen at the ports */

static void eviction_match(const struct held_eviction *eviction) {
  int cycle = eviction->cycle;
  int index;
  int k;
  struct packet *packet = NULL;
  if (!model->pushout) {
    fail(cycle, "eviction on lane %d in the DT build", eviction->lane);
    return;
  }
  if (eviction->queue >= 0 && eviction->queue < QUEUES)
    for (index = model->head[eviction->queue]; index != NONE; index = model->packets[index].next)
      if (model->packets[index].first_cell == eviction->first_cell) {
        packet = &model->packets[index];
        break;
      }
  if (!packet) {
    check(0, cycle, "lane %d evicts queue %d cell %d (%d cells), which is no queued packet", eviction->lane,
          eviction->queue, eviction->first_cell, eviction->cells);
    return;
  }
  check(packet->state == NAMED || packet->state == BEYOND, cycle,
        "lane %d evicts packet %d of queue %d (cell %d), which no claim %s", eviction->lane, packet->id,
        eviction->queue, eviction->first_cell, packet->state == EVICTED ? "left to evict" : "takes");
  if (packet->state != NAMED && packet->state != BEYOND) return;
  check(packet->cells == eviction->cells, cycle, "lane %d evicts packet %d with %d cells, it has %d",
        eviction->lane, packet->id, eviction->cells, packet->cells);
  check(cycle > packet->claim_verdict, cycle, "packet %d evicted before or with its claim's verdict in cycle %d",
        packet->id, packet->claim_verdict);

  /* claims of one queue are served in decision order */
  for (k = model->claimed_head; k < model->claimed_head + model->claimed_count; k++) {
    const struct claimed *entry = &model->claimed[k];
    const struct packet *older = &model->packets[entry->index];
    if (entry->serial >= packet->claim_serial) break;
    if (older->id == entry->id && older->queue == packet->queue && (older->state == NAMED || older->state == BEYOND)) {
      fail(cycle, "lane %d evicts packet %d of queue %d before packet %d of an earlier claim (verdict in cycle %d)",
           eviction->lane, packet->id, packet->queue, older->id, entry->verdict);
      break;
    }
  }
  model->counts[SBM_COUNT_EVICTIONS]++;
  if (packet->state == NAMED) {
    model->counts[SBM_COUNT_NAMED_EVICTIONS]++;
    list_remove(index);
    packet_remove(index);
  } else {
    model->counts[SBM_COUNT_BEYOND_EVICTIONS]++;
    packet->state = EVICTED;
    event_add(cycle + REPORT_DELAY - 1, EVENT_REPORT, 0, index, 0);
  }
}

static void evictions_match(int cycle) {
  int kept = 0;
  int k;
  for (k = 0; k < model->eviction_count; k++) {
    if (model->evictions[k].cycle <= cycle) eviction_match(&model->evictions[k]);
    else model->evictions[kept++] = model->evictions[k];
  }
  model->eviction_count = kept;
}

/* API */

void sbm_model_reset(void) {
  int k;
  if (!model) return;
  memset(model->counts, 0, sizeof model->counts);
  model->pending_surplus = 0;
  memset(model->pending_queue, 0, sizeof model->pending_queue);
  model->pending_spent = 0;
  model->decision_serial = 0;
  model->first_decision = -1;
  model->last_decision = -1;
  memset(&model->state, 0, sizeof model->state);
  model->state.pushout = model->pushout;
  model->state.free_cells = model->num_cells;
  memset(model->alpha_now, 0, sizeof model->alpha_now);
  model->reading = 0;
  for (k = 0; k < QUEUES; k++) {
    model->head[k] = NONE;
    model->tail[k] = NONE;
    model->track_count[k] = 0;
    model->straddler_count[k] = 0;
    model->pressed_cycle[k] = -1000;
    model->started_cycle[k] = -1000;
  }
  for (k = 0; k < model->packet_capacity; k++) model->packets[k].state = 0;
  model->packet_free = NONE;
  for (k = model->packet_capacity - 1; k >= 0; k--) {
    model->packets[k].chain = model->packet_free;
    model->packet_free = k;
  }
  for (k = 0; k < model->hash_size; k++) model->hash[k] = NONE;
  model->packet_count = 0;
  model->arrival_count = 0;
  for (k = 0; k < PIPES; k++) {
    model->waiting_head[k] = 0;
    model->waiting_count[k] = 0;
  }
  for (k = 0; k < PIPES; k++) {
    model->last_descriptor[k] = NONE - 1000;
    model->lane_cycle[k] = NONE - 1000;
  }
  for (k = 0; k < BUCKETS; k++) model->buckets[k].count = 0;
  model->eviction_count = 0;
  model->claimed_head = 0;
  model->claimed_count = 0;
  memset(model->ports, 0, sizeof model->ports);
  for (k = 0; k < PORTS; k++) {
    model->ports[k].last_start = NONE - 1000;
    model->ports[k].last_end = NONE;
    model->ports[k].response = NONE;
  }
  model->setting_count = 0;
  for (k = 0; k < HISTORY; k++) model->history[k].cycle = NONE - 1000;
  model->last = NONE - 1000;
}

void sbm_model_init(int num_cells, int read_latency, int pushout) {
  if (!model) {
    model = (struct model *)calloc(1, sizeof *model);
    if (!model) exit(2);
    model->hash_size = 1024;
    model->hash = (int *)malloc(sizeof(int) * (size_t)model->hash_size);
    if (!model->hash) exit(2);
  }
  model->num_cells = num_cells;
  model->read_latency = read_latency;
  model->pushout = pushout ? 1 : 0;
  model->evict_window = 0;
  model->errors_since_tick = 0;
  model->error[0] = 0;
  sbm_model_reset();
}

static void setting_add(int cycle, int cls, int value) {
  model->settings = (struct setting *)grow(model->settings, &model->setting_capacity, model->setting_count + 1,
                                           sizeof *model->settings);
  model->settings[model->setting_count].cycle = cycle;
  model->settings[model->setting_count].cls = cls;
  model->settings[model->setting_count].value = value;
  model->setting_count++;
}

void sbm_model_set_evict_window(int cycles) {
  if (model) model->evict_window = cycles;
}

void sbm_model_set_resv(int cycle, int cls, int cells) {
  if (!model || cls < 0 || cls >= CLASSES) return;
  setting_add(cycle, cls, cells);
}

void sbm_model_set_alpha(int cycle, int cls, int exponent) {
  if (!model || cls < 0 || cls >= CLASSES) return;
  setting_add(cycle, CLASSES + cls, exponent);
}

void sbm_model_descriptor(int cycle, int pipe, int id, int port, int cls, int length) {
  int index;
  struct packet *packet;
  if (!model) return;
  if (pipe < 0 || pipe >= PIPES || port < 0 || port >= PORTS || cls < 0 || cls >= CLASSES) {
    fail(cycle, "descriptor %d with pipe %d port %d class %d out of range", id, pipe, port, cls);
    return;
  }
  if (packet_find(id) != NONE) {
    fail(cycle, "descriptor id %d is still live", id);
    return;
  }
  if (cycle + DECISION_DELAY <= model->last) {
    fail(cycle, "descriptor %d reported after its decision cycle was processed", id);
    return;
  }
  index = packet_add(id);
  packet = &model->packets[index];
  packet->pipe = pipe;
  packet->queue = port * CLASSES + cls;
  packet->length = length;
  packet->cells = cells_of(length);
  packet->descriptor_cycle = cycle;
  packet->commit_cycle = NONE;

  model->arrivals = (int *)grow(model->arrivals, &model->arrival_capacity, model->arrival_count + 1, sizeof(int));
  model->arrivals[model->arrival_count++] = index;

  if (model->waiting_head[pipe] > 0 && model->waiting_head[pipe] + model->waiting_count[pipe] >= model->waiting_capacity[pipe]) {
    memmove(model->waiting[pipe], model->waiting[pipe] + model->waiting_head[pipe],
            sizeof(int) * (size_t)model->waiting_count[pipe]);
    model->waiting_head[pipe] = 0;
  }
  model->waiting[pipe] = (int *)grow(model->waiting[pipe], &model->waiting_capacity[pipe],
                                     model->waiting_head[pipe] + model->waiting_count[pipe] + 1, sizeof(int));
  check(model->last_descriptor[pipe] < cycle, cycle, "pipe %d has two descriptors in one cycle", pipe);
  model->last_descriptor[pipe] = cycle;
  model->waiting[pipe][model->waiting_head[pipe] + model->waiting_count[pipe]++] = id;
}

void sbm_model_verdict(int cycle, int pipe, int id, int code, int victim_port, int victim_class) {
  int expected;
  int index;
  struct packet *packet;
  if (!model) return;
  if (pipe < 0 || pipe >= PIPES || model->waiting_count[pipe] == 0) {
    fail(cycle, "verdict for packet %d on pipe %d without a descriptor", id, pipe);
    return;
  }
  expected = model->waiting[pipe][model->waiting_head[pipe]];
  model->waiting_head[pipe]++;
  model->waiting_count[pipe]--;
  index = packet_find(expected);
  if (expected != id) {
    fail(cycle, "verdict on pipe %d names packet %d, the next descriptor is %d", pipe, id, expected);
    return;
  }
  if (index == NONE) return;
  packet = &model->packets[index];
  check(cycle == packet->descriptor_cycle + VERDICT_LATENCY, cycle,
        "verdict of packet %d (descriptor cycle %d) is not in cycle %d", id, packet->descriptor_cycle,
        packet->descriptor_cycle + VERDICT_LATENCY);
  packet->verdict_seen = 1;
  packet->verdict_cycle = cycle;
  packet->code = code;
  packet->victim_port = victim_port;
  packet->victim_class = victim_class;
}

void sbm_model_address(int cycle, int id, int cell, int last) {
  int index;
  struct packet *packet;
  if (!model) return;
  index = packet_find(id);
  if (index == NONE) {
    fail(cycle, "address %d for unknown packet %d", cell, id);
    return;
  }
  packet = &model->packets[index];
  check(cycle >= packet->descriptor_cycle + VERDICT_LATENCY, cycle,
        "packet %d receives an address before its verdict cycle %d", id,
        packet->descriptor_cycle + VERDICT_LATENCY);
  check(!packet->verdict_seen || packet->code == ADMIT || packet->code == ADMIT_PUSHOUT, cycle,
        "packet %d with verdict %s receives an address", id, code_names[packet->code & 7]);
  check(packet->commit_cycle == NONE, cycle, "packet %d receives an address after its last", id);
  if (packet->addresses == 0) packet->first_cell = cell;
  packet->addresses++;
  check(packet->addresses <= packet->cells, cycle, "packet %d receives %d addresses for %d cells", id,
        packet->addresses, packet->cells);
  if (!last) return;
  check(packet->addresses == packet->cells, cycle, "packet %d ends after %d of %d addresses", id,
        packet->addresses, packet->cells);
  packet->commit_cycle = cycle;
  event_add(cycle + COMMIT_DELAY - 1, EVENT_COMMIT, packet->pipe, index, 0);
}

void sbm_model_request(int cycle, int port, int cls) {
  struct port_state *state;
  struct request *request;
  if (!model) return;
  if (port < 0 || port >= PORTS || cls < 0 || cls >= CLASSES) {
    fail(cycle, "request on port %d class %d out of range", port, cls);
    return;
  }
  state = &model->ports[port];
  if (requests_held(state, cycle) >= DEQ_REQUESTS || state->count >= DEQ_RECORDS) {
    fail(cycle, "port %d takes a request while it holds %d", port, requests_held(state, cycle));
    return;
  }
  request = &state->held[state->count++];
  request->cycle = cycle;
  request->cls = cls;
  request->start = NONE;
  request->decided = 0;
  request->expected = NONE;
  request->beat_cycle = NONE;
  request->seen = NONE;
  request->ended = NONE;
}

/* the window counts from the request's turn, the later of s + 2 and the port's last start + 1 */
static int start_limit(const struct port_state *state, const struct request *request) {
  int turn = request->cycle + DECISION_DELAY;
  if (state->last_start + 1 > turn) turn = state->last_start + 1;
  return turn + START_WINDOW;
}

/* m_deq_start in cycle g + 1 starts the oldest request not yet started */
void sbm_model_start(int cycle, int port) {
  struct port_state *state;
  struct request *request = NULL;
  int start = cycle - 1;
  int k;
  if (!model) return;
  if (port < 0 || port >= PORTS) {
    fail(cycle, "start on port %d out of range", port);
    return;
  }
  state = &model->ports[port];
  for (k = 0; k < state->count; k++) {
    if (state->held[k].start == NONE) {
      request = &state->held[k];
      break;
    }
  }
  if (!request) {
    fail(cycle, "port %d start in cycle %d without a request waiting to start", port, start);
    return;
  }
  check(start >= request->cycle + DECISION_DELAY && start <= start_limit(state, request), cycle,
        "port %d start in cycle %d of the request of cycle %d, outside cycles %d to %d", port, start,
        request->cycle, request->cycle + DECISION_DELAY, start_limit(state, request));
  check(start > state->last_start, cycle, "port %d start in cycle %d after a start in cycle %d", port, start,
        state->last_start);
  request->start = start;
  state->last_start = start;
}

/* the first beat of a response must come in max(g + 2, l + 1) */
static int first_beat_due(const struct port_state *state, const struct request *request) {
  int due = request->start + START_BEAT;
  if (state->last_end != NONE) due = max_int(due, state->last_end + 1);
  return due;
}

void sbm_model_first_beat(int cycle, int port, int id) {
  struct port_state *state;
  struct request *request;
  if (!model) return;
  if (port < 0 || port >= PORTS) {
    fail(cycle, "first beat on port %d out of range", port);
    return;
  }
  state = &model->ports[port];
  request = request_answered(state);
  if (!request || request->beat_cycle != NONE) {
    fail(cycle, "port %d first beat without a request waiting for its response", port);
    return;
  }
  if (request->start == NONE) {
    fail(cycle, "port %d first beat of the request of cycle %d, which has not started", port, request->cycle);
    return;
  }
  check(cycle == first_beat_due(state, request), cycle,
        "port %d first beat in cycle %d, expected %d (start %d, last beat of the response before %d)", port,
        cycle, first_beat_due(state, request), request->start, state->last_end);
  request->beat_cycle = cycle;
  request->seen = id;
  if (request->decided) response_compare(cycle, port, request);
  state->response = id;
  state->beats = 0;
  if (id != NONE) {
    int index = packet_find(id);
    state->beats = index == NONE ? 0 : model->packets[index].cells;
  }
}

static void response_end(int cycle, struct port_state *state) {
  struct request *request = request_answered(state);
  if (request) request->ended = cycle;
  state->last_end = cycle;
  state->response = NONE;
  state->beats = 0;
}

void sbm_model_beat(int cycle, int port, int id) {
  struct port_state *state;
  if (!model) return;
  if (port < 0 || port >= PORTS) {
    fail(cycle, "beat on port %d out of range", port);
    return;
  }
  state = &model->ports[port];
  if (!request_answered(state) || request_answered(state)->beat_cycle == NONE) {
    fail(cycle, "port %d beat handshake without a response", port);
    return;
  }

  /* the one beat of an empty response */
  if (id == NONE) {
    check(state->response == NONE, cycle, "port %d empty beat in the response of packet %d", port,
          state->response);
    response_end(cycle, state);
    return;
  }

  check(id == state->response && state->beats > 0, cycle,
        "port %d beat of packet %d, the response is %d with %d beats left", port, id, state->response, state->beats);
  if (state->beats > 0) state->beats--;
  event_add(cycle + model->read_latency + FREE_DELAY - 1, EVENT_FREE, 0, NONE, 1);
  if (state->beats == 0) {
    int index = packet_find(id);
    if (index != NONE && model->packets[index].state == STARTED) packet_remove(index);
    else if (index != NONE) model->packets[index].delivered = 1;
    response_end(cycle, state);
  }
}

void sbm_model_evict(int cycle, int lane, int queue, int first_cell, int cells) {
  struct held_eviction *eviction;
  if (!model) return;
  if (lane < 0 || lane >= PIPES) {
    fail(cycle, "eviction on lane %d", lane);
    return;
  }
  check(model->lane_cycle[lane] != cycle, cycle, "lane %d carries two evictions in one cycle", lane);
  model->lane_cycle[lane] = cycle;
  model->evictions = (struct held_eviction *)grow(model->evictions, &model->eviction_capacity,
                                                  model->eviction_count + 1, sizeof *model->evictions);
  eviction = &model->evictions[model->eviction_count++];
  eviction->cycle = cycle;
  eviction->lane = lane;
  eviction->queue = queue;
  eviction->first_cell = first_cell;
  eviction->cells = cells;
}

int sbm_model_tick(int cycle) {
  int target = cycle - DECISION_DELAY;
  int p;
  if (!model) return 1;
  if (model->last < target - BUCKETS / 2) model->last = target - 1;
  while (model->last < target) cycle_process(model->last + 1);
  deadline_check(cycle);
  evictions_match(cycle);

  /* a start shows a cycle after it, and the oldest response's first beat is due exactly */
  for (p = 0; p < PORTS; p++) {
    struct port_state *state = &model->ports[p];
    int k;
    for (k = 0; k < state->count; k++) {
      struct request *request = &state->held[k];
      if (request->start != NONE) continue;
      if (cycle - 1 > start_limit(state, request)) {
        check(0, cycle, "port %d request of cycle %d not started by cycle %d", p, request->cycle,
              start_limit(state, request));
        request->start = start_limit(state, request);
      }
      break;
    }
    {
      struct request *request = request_answered(state);
      if (request && request->start != NONE && request->beat_cycle == NONE &&
          cycle >= first_beat_due(state, request)) {
        check(0, cycle, "port %d request of cycle %d started in %d has no first beat in cycle %d", p,
              request->cycle, request->start, first_beat_due(state, request));
        response_end(cycle, state);
      }
    }
  }
  {
    int errors = model->errors_since_tick;
    model->errors_since_tick = 0;
    return errors != 0;
  }
}

static double share(int part, int whole) { return whole == 0 ? 0.0 : 100.0 * part / whole; }

/* inversions since reset over the push-out verdicts, and the deviations by kind */
static void inversion_report(void) {
  int pushouts = model->counts[SBM_COUNT_PUSHOUT_VERDICTS];
  int inverted = model->counts[SBM_COUNT_INVERSIONS];
  int victim = model->counts[SBM_COUNT_VICTIM_DEVIATIONS];
  int surplus = model->counts[SBM_COUNT_SURPLUS_EVICTIONS];
  int drops = model->counts[SBM_COUNT_DEVIATING_DROPS];
  int span = sbm_model_count(SBM_COUNT_DECISION_CYCLES);
  printf("RATIO inversions %0.4f %% of %d push-outs: %d of %d evicted packets not evicted by exact LQD; victim "
         "deviation %d (%0.4f %%), surplus eviction %d (%0.4f %%), deviating drop %d (%0.4f %%) of %d policy drops\n",
         share(inverted, pushouts), pushouts, inverted, model->counts[SBM_COUNT_CLAIMED_PACKETS], victim,
         share(victim, pushouts), surplus, share(surplus, pushouts), drops, share(drops, pushouts),
         model->counts[SBM_COUNT_POLICY_DROPS]);
  printf("RATIO decisions_per_cycle %0.4f, %d verdicts over decision cycles %d to %d\n",
         span == 0 ? 0.0 : (double)model->counts[SBM_COUNT_VERDICTS] / span, model->counts[SBM_COUNT_VERDICTS],
         model->first_decision, model->last_decision);
  fflush(stdout);
}

int sbm_model_finish(int cycle) {
  int missing = 0;
  int shown = 0;
  char text[512];
  int length = 0;
  int k;
  if (!model) return 1;
  deadline_check(cycle);
  evictions_match(cycle);
  text[0] = 0;
  for (k = 0; k < model->packet_capacity; k++) {
    const struct packet *packet = &model->packets[k];
    if (packet->state != NAMED && packet->state != BEYOND) continue;
    missing++;
    if (shown++ < 8 && length < (int)sizeof text - 64)
      length += snprintf(text + length, sizeof text - (size_t)length, " %d (queue %d cell %d)", packet->id,
                         packet->queue, packet->first_cell);
  }
  model->counts[SBM_COUNT_PENDING_EVICTIONS] = missing;
  if (missing) fail(cycle, "%d expected evictions never seen:%s", missing, text);
  if (model->pushout) inversion_report();
  {
    int errors = model->errors_since_tick;
    model->errors_since_tick = 0;
    return errors != 0;
  }
}

const char *sbm_model_error(void) {
  if (!model) return decide_error;
  return model->error;
}

int sbm_model_count(int which) {
  int sum = 0;
  int k;
  if (!model || which < 0 || which >= COUNTS) return 0;
  if (which == SBM_COUNT_FREE_CELLS) return model->state.free_cells;
  if (which == SBM_COUNT_DECISION_CYCLES)
    return model->first_decision < 0 ? 0 : model->last_decision - model->first_decision + 1;
  if (which == SBM_COUNT_PENDING_EVICTIONS) {
    for (k = 0; k < model->packet_capacity; k++)
      if (model->packets[k].state == NAMED || model->packets[k].state == BEYOND) sum++;
    return sum;
  }
  return model->counts[which];
}

int sbm_model_queue_len(int queue) {
  if (!model || queue < 0 || queue >= QUEUES) return 0;
  return model->state.queue[queue].len;
}

int sbm_model_queue_elig(int queue) {
  if (!model || queue < 0 || queue >= QUEUES) return 0;
  return model->state.queue[queue].elig;
}

int sbm_model_queue_beyond(int queue) {
  if (!model || queue < 0 || queue >= QUEUES) return 0;
  return model->state.queue[queue].beyond;
}

int sbm_model_queue_window(int queue) {
  if (!model || queue < 0 || queue >= QUEUES) return 0;
  return model->state.queue[queue].window_count;
}

int sbm_model_queue_tracked(int queue) {
  if (!model || queue < 0 || queue >= QUEUES) return 0;
  return model->track_count[queue];
}

int sbm_model_port_len(int port) {
  int sum = 0;
  int c;
  if (!model || port < 0 || port >= PORTS) return 0;
  for (c = 0; c < CLASSES; c++) sum += model->state.queue[port * CLASSES + c].len;
  return sum;
}

int sbm_model_free(void) { return model ? model->state.free_cells : 0; }

int sbm_model_cycle(void) { return model && model->last >= 0 ? model->last : NONE; }

int sbm_model_history(int which, int index, int cycle) {
  const struct snapshot *snapshot;
  int sum = 0;
  int c;
  if (!model) return NONE;
  snapshot = snapshot_at(cycle);
  if (!snapshot) return NONE;
  switch (which) {
    case SBM_HISTORY_FREE:
      return snapshot->free_cells;
    case SBM_HISTORY_QUEUE_LEN:
      return index >= 0 && index < QUEUES ? snapshot->len[index] : NONE;
    case SBM_HISTORY_PORT_LEN:
      if (index < 0 || index >= PORTS) return NONE;
      for (c = 0; c < CLASSES; c++) sum += snapshot->len[index * CLASSES + c];
      return sum;
  }
  return NONE;
}
