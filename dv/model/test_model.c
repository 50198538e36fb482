#include "sbm_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define ADMIT 0
#define ADMIT_PUSHOUT 1
#define DROP_POLICY 2
#define DROP_THRESHOLD 3
#define DROP_MALFORMED 4

#define READ_LATENCY 4
#define MAX_IDS 4096

static int passed;
static int failed;

static void expect(int condition, const char *name) {
  if (condition) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s (model: %s)\n", name, sbm_model_error());
}

static void expect_value(int seen, int wanted, const char *name) {
  if (seen == wanted) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s: %d, expected %d (model: %s)\n", name, seen, wanted, sbm_model_error());
}

/* directed harness, the calls of cycle now go before its tick */

static int now;
static int next_id;
static int next_cell;
static int errors;
static int first_cell_of[MAX_IDS];
static int cells_of_id[MAX_IDS];
static int queue_of[MAX_IDS];

static void tick_to(int cycle) {
  while (now < cycle) errors += sbm_model_tick(now++);
}

static void begin(int num_cells, int pushout) {
  sbm_model_init(num_cells, READ_LATENCY, pushout);
  now = 10;
  next_id = 1;
  next_cell = 0;
  errors = 0;
  tick_to(12);
}

static int descriptor(int pipe, int port, int cls, int cells) {
  int id = next_id++;
  sbm_model_descriptor(now, pipe, id, port, cls, cells * 128);
  cells_of_id[id] = cells;
  queue_of[id] = port * 8 + cls;
  return id;
}

static void verdict(int pipe, int id, int code, int victim_port, int victim_class) {
  sbm_model_verdict(now, pipe, id, code, victim_port, victim_class);
}

static void deliver(int id) {
  int k;
  first_cell_of[id] = next_cell;
  for (k = 0; k < cells_of_id[id]; k++) sbm_model_address(now, id, next_cell++, k == cells_of_id[id] - 1);
}

/* admitted and committed in cycle now + 4, visible to decisions from now + 6 */
static void load(int count, const int *ports, const int *classes, const int *cells, int *ids) {
  int k;
  for (k = 0; k < count; k += 4) {
    int pipe;
    int group[4];
    for (pipe = 0; pipe < 4 && k + pipe < count; pipe++)
      group[pipe] = descriptor(pipe, ports[k + pipe], classes[k + pipe], cells[k + pipe]);
    tick_to(now + 4);
    for (pipe = 0; pipe < 4 && k + pipe < count; pipe++) {
      verdict(pipe, group[pipe], ADMIT, 0, 0);
      deliver(group[pipe]);
      if (ids) ids[k + pipe] = group[pipe];
    }
    tick_to(now + 1);
  }
  tick_to(now + 3);
}

static int load_one(int port, int cls, int cells) {
  int id;
  load(1, &port, &cls, &cells, &id);
  return id;
}

static void evict(int lane, int id) { sbm_model_evict(now, lane, queue_of[id], first_cell_of[id], cells_of_id[id]); }

/* m_deq_start of a start in now - 2, then the first beat in now, taken at once when empty */
static void first_beat(int port, int id) {
  sbm_model_start(now - 1, port);
  sbm_model_first_beat(now, port, id);
  if (id < 0) sbm_model_beat(now, port, -1);
}

/* a request in cycle now answered with its first beat in cycle now + delay */
static void dequeue(int port, int cls, int delay, int id) {
  int k;
  sbm_model_request(now, port, cls);
  tick_to(now + delay);
  first_beat(port, id);
  if (id < 0) return;
  for (k = 0; k < cells_of_id[id]; k++) {
    sbm_model_beat(now, port, id);
    tick_to(now + 1);
  }
}

static int finish(void) {
  tick_to(now + 12);
  return sbm_model_finish(now) + errors;
}

/* decision function */

static void fill_window(struct sbm_decide_queue *queue, int count, int cells, int first) {
  int k;
  for (k = 0; k < count; k++) {
    queue->window[k].first_cell = first + k * 100;
    queue->window[k].cells = cells;
  }
  queue->window_count = count;
}

static void test_decide(void) {
  static struct sbm_decide_state state;
  static struct sbm_decide_result result;
  static struct sbm_decide_result chained;
  struct sbm_decide_arrival arrival;
  struct sbm_decide_queue *victim = &state.queue[1 * 8 + 0];

  memset(&state, 0, sizeof state);
  state.pushout = 1;
  state.free_cells = 3;
  victim->len = victim->elig = 40;
  fill_window(victim, 4, 5, 1000);
  victim->commit_seq = 77;
  arrival.port = 0;
  arrival.cls = 7;
  arrival.length = 9 * 128;
  expect_value(sbm_model_decide(&state, &arrival, &result), ADMIT_PUSHOUT, "decide: push-out");
  expect_value(result.victim_port, 1, "decide: victim port");
  expect_value(result.deficit, 6, "decide: deficit");
  expect_value(result.claim[0].named, 2, "decide: two packets named");
  expect_value(result.claim[0].first_cell, 1300, "decide: newest named first");
  expect_value(result.claim[0].seq, 77, "decide: claim sequence");
  expect_value(result.surplus, 4, "decide: surplus");
  expect_value(result.next.free_cells, 4, "decide: free count takes the surplus");
  expect_value(result.next.queue[8].window_count, 2, "decide: window popped from the top");
  expect_value(result.next.queue[8].elig, 30, "decide: elig falls by named cells");
  expect_value(result.next.queue[7].len, 9, "decide: arrival counted");

  /* the surplus serves the next arrival of the cycle */
  arrival.length = 4 * 128;
  expect_value(sbm_model_decide(&result.next, &arrival, &chained), ADMIT, "decide: chained admit in surplus");
  expect_value(chained.next.free_cells, 0, "decide: chained free count");

  /* beyond the window */
  memset(&state, 0, sizeof state);
  state.pushout = 1;
  victim->len = victim->elig = 30;
  fill_window(victim, 3, 1, 0);
  arrival.length = 10 * 128;
  expect_value(sbm_model_decide(&state, &arrival, &result), ADMIT_PUSHOUT, "decide: beyond push-out");
  expect_value(result.claim[0].named, 3, "decide: window exhausted");
  expect_value(result.claim[0].beyond, 7, "decide: beyond cells");
  expect(result.beyond_decision, "decide: beyond decision flagged");
  expect_value(result.next.queue[8].beyond, 7, "decide: X(q)");
  expect_value(result.next.queue[8].cells_below, 20, "decide: cells below the region");
  expect_value(result.surplus, 0, "decide: no surplus beyond the window");

  /* with X(q) > 0 the class still offers every eligible cell, and a second claim goes beyond */
  state = result.next;
  fill_window(&state.queue[8], 2, 1, 500);
  state.queue[8].elig += 2;
  state.queue[8].len += 2;
  arrival.length = 3 * 128;
  expect_value(sbm_model_decide(&state, &arrival, &result), ADMIT_PUSHOUT, "decide: an open region does not limit the offer");
  expect_value(result.claim[0].named, 2, "decide: the window is named first");
  expect_value(result.claim[0].beyond, 1, "decide: a second beyond claim");
  expect_value(result.next.queue[8].beyond, 8, "decide: X(q) sums the claims");
  expect_value(result.next.queue[8].cells_below, 19, "decide: cells below, the smaller of the two");
  arrival.length = 2 * 128;
  expect_value(sbm_model_decide(&state, &arrival, &result), ADMIT_PUSHOUT, "decide: window still offers");
  expect_value(result.claim[0].beyond, 0, "decide: no beyond cells when the window covers");
  expect_value(result.next.queue[8].cells_below, 20, "decide: cells below unchanged");

  /* A4, B4, C4: C taken beyond, A and B started, 40 one-cell packets above,
     a second claim takes D24 under the named D25..D40, then C is evicted */
  {
    struct sbm_decide_queue queue;
    memset(&queue, 0, sizeof queue);
    sbm_model_region_claim(&queue, 4, 8);
    sbm_model_region_start(&queue, 4);
    sbm_model_region_start(&queue, 4);
    expect_value(queue.cells_below, 0, "region: A and B started");
    sbm_model_region_claim(&queue, 1, 23);
    expect_value(queue.region_count, 2, "region: a claim with more cells under it adds an entry");
    expect_value(queue.cells_below, 0, "region: the oldest entry decides");
    sbm_model_region_pay(&queue, 4);
    expect_value(queue.region_count, 1, "region: the paid entry leaves");
    expect_value(queue.cells_below, 23, "region: D1..D23 lie under the second claim");
    sbm_model_region_claim(&queue, 2, 20);
    expect_value(queue.region_count, 1, "region: a claim with fewer cells under it merges the entry");
    expect_value(queue.region_owed[0], 3, "region: merged entry owes both claims' cells");
    expect_value(queue.cells_below, 20, "region: merged count");
    sbm_model_region_claim(&queue, 1, 30);
    sbm_model_region_claim(&queue, 1, 31);
    sbm_model_region_claim(&queue, 1, 32);
    sbm_model_region_claim(&queue, 1, 33);
    expect_value(queue.region_count, 4, "region: four entries at most");
    expect_value(queue.region_owed[3], 2, "region: a fifth group joins the newest");
    expect_value(queue.region_below[3], 32, "region: the newest keeps its smaller count");
    sbm_model_region_surplus(&queue, 25);
    expect_value(queue.cells_below, 0, "region: surplus lowers every count to no less than 0");
    expect_value(queue.region_below[1], 5, "region: surplus lowers the later counts");
    sbm_model_region_pay(&queue, 6);
    expect_value(queue.region_count, 1, "region: payments go oldest first");
    expect_value(queue.region_owed[0], 1, "region: the rest stays on the newest");
  }

  /* reservation, U and own from the lagged lengths */
  memset(&state, 0, sizeof state);
  state.pushout = 1;
  state.free_cells = 10;
  state.lag_resv[2] = 4;
  state.resv[2] = 4;
  arrival.port = 3;
  arrival.cls = 2;
  arrival.length = 10 * 128;
  expect_value(sbm_model_decide(&state, &arrival, &result), DROP_POLICY, "decide: held-back reservations");
  expect_value(result.visible, 0, "decide: vis clamps at zero");
  state.queue[3 * 8 + 2].lag_len = 0;
  state.lag_resv[2] = 0;
  expect_value(sbm_model_decide(&state, &arrival, &result), ADMIT, "decide: no reservation");

  /* DT */
  memset(&state, 0, sizeof state);
  state.free_cells = 16;
  state.alpha[1] = -1;
  arrival.port = 0;
  arrival.cls = 1;
  arrival.length = 8 * 128;
  expect_value(sbm_model_decide(&state, &arrival, &result), ADMIT, "decide: DT admits at alpha F");
  arrival.length = 9 * 128;
  expect_value(sbm_model_decide(&state, &arrival, &result), DROP_THRESHOLD, "decide: DT threshold");
  arrival.length = 0;
  expect_value(sbm_model_decide(&state, &arrival, &result), DROP_MALFORMED, "decide: malformed");

  /* inconsistent state */
  memset(&state, 0, sizeof state);
  state.queue[5].window_count = 1;
  state.queue[5].window[0].cells = 3;
  arrival.length = 128;
  expect_value(sbm_model_decide(&state, &arrival, &result), -1, "decide: window above elig refused");
}

/* arrival 0 evicts a 72-cell packet, arrivals 1 to 3 fit in its surplus */
static void test_surplus_reuse(int break_it) {
  static const int ports[5] = {1, 1, 2, 2, 2};
  static const int classes[5] = {0, 0, 0, 0, 0};
  static const int cells[5] = {72, 72, 72, 20, 20};
  int ids[5];
  int a[4];
  int k;
  begin(256, 1);
  load(5, ports, classes, cells, ids);
  expect_value(sbm_model_free(), 0, "surplus reuse: buffer full");
  for (k = 0; k < 4; k++) a[k] = descriptor(k, 3, 0, k == 0 ? 2 : 20);
  tick_to(now + 4);
  verdict(0, a[0], ADMIT_PUSHOUT, 1, 0);
  for (k = 1; k < 4; k++) verdict(k, a[k], break_it && k == 3 ? ADMIT_PUSHOUT : ADMIT, break_it && k == 3 ? 1 : 0, 0);
  tick_to(now + 1);
  evict(2, ids[1]);
  if (break_it) {
    expect(finish() != 0, "surplus reuse: a push-out for arrival 3 is rejected");
    return;
  }
  expect_value(finish(), 0, "surplus reuse: verdicts and eviction accepted");
  expect_value(sbm_model_free(), 10, "surplus reuse: free count after four arrivals");
  expect_value(sbm_model_queue_len(8), 72, "surplus reuse: victim queue");
  expect_value(sbm_model_count(SBM_COUNT_SURPLUS_REUSE), 3, "surplus reuse: counted");
}

/* equal port lengths, each decision changes the longest port */
static void test_equal_ports(int wrong_port) {
  int ports[16];
  int classes[16];
  int cells[16];
  int a[4];
  int k;
  begin(256, 1);
  for (k = 0; k < 16; k++) {
    ports[k] = k % 4;
    classes[k] = 0;
    cells[k] = 16;
  }
  load(16, ports, classes, cells, NULL);
  a[0] = descriptor(0, 5, 0, 1);
  a[1] = descriptor(1, 5, 0, 17);
  a[2] = descriptor(2, 5, 0, 17);
  a[3] = descriptor(3, 0, 1, 17);
  tick_to(now + 4);
  verdict(0, a[0], ADMIT_PUSHOUT, 0, 0);
  verdict(1, a[1], ADMIT_PUSHOUT, wrong_port ? 2 : 1, 0);
  verdict(2, a[2], ADMIT_PUSHOUT, 2, 0);
  verdict(3, a[3], ADMIT_PUSHOUT, 0, 0);
  tick_to(now + 1);
  if (wrong_port) {
    expect(errors != 0, "equal ports: a tie to the higher index is rejected");
    return;
  }
  evict(0, 13);
  evict(1, 14);
  evict(2, 15);
  evict(3, 9);
  expect_value(finish(), 0, "equal ports: ties to the lower index after in-cycle changes");
  expect_value(sbm_model_free(), 12, "equal ports: free count");
  expect_value(sbm_model_port_len(0), 32 + 17, "equal ports: own port counted with the arrival");
}

/* start and claim meet on a one-packet queue, the arrival decided in g + order */
static void test_start_claim(int order) {
  static const int ports[4] = {1, 1, 1, 1};
  static const int classes[4] = {0, 1, 1, 1};
  static const int cells[4] = {72, 72, 72, 40};
  int ids[4];
  int arrival;
  int request;
  begin(256, 1);
  load(4, ports, classes, cells, ids);

  /* request in s, start in g = s + 2, the arrival's descriptor in s + order */
  request = now + 2;
  if (order < 0) {
    tick_to(request + order);
    arrival = descriptor(0, 1, 1, 1);
    tick_to(request);
    sbm_model_request(now, 1, 0);
  } else {
    tick_to(request);
    sbm_model_request(now, 1, 0);
    tick_to(request + order);
    arrival = descriptor(0, 1, 1, 1);
  }
  tick_to(request + order + 4);
  if (order >= 0) verdict(0, arrival, DROP_POLICY, 0, 0);
  else verdict(0, arrival, ADMIT_PUSHOUT, 1, 0);
  tick_to(request + 4);
  first_beat(1, order < 0 ? -1 : ids[0]);
  if (order < 0) evict(0, ids[0]);
  expect_value(finish(), 0, order == 0 ? "start and claim in one cycle, the start wins"
                                       : order > 0 ? "start then claim, the arrival is dropped"
                                                   : "claim then start, the response is empty");
  expect_value(sbm_model_count(SBM_COUNT_START_CLAIM_MEETINGS) > 0, 1, "start and claim meeting counted");
}

/* the straddler's surplus counts from S(e + 1), a 1-cell window above a 10-cell head */
static void test_beyond(int variant) {
  int ports[40];
  int classes[40];
  int cells[40];
  int ids[40];
  int count = 0;
  int jumbo;
  int probe;
  int second;
  int k;
  int e;
  begin(256, 1);
  ports[count] = 1, classes[count] = 0, cells[count++] = 10;
  ports[count] = 1, classes[count] = 0, cells[count++] = 6;
  for (k = 0; k < 16; k++) ports[count] = 1, classes[count] = 0, cells[count++] = 1;
  ports[count] = 1, classes[count] = 1, cells[count++] = 72;
  ports[count] = 1, classes[count] = 1, cells[count++] = 72;
  ports[count] = 1, classes[count] = 1, cells[count++] = 72;
  ports[count] = 1, classes[count] = 1, cells[count++] = 8;
  load(count, ports, classes, cells, ids);
  expect_value(sbm_model_free(), 0, "beyond: buffer full");
  expect_value(sbm_model_queue_window(8), 16, "beyond: window full");

  /* 24 cells: 16 named, 8 beyond, M covers 6 and the head straddles with 8 */
  jumbo = descriptor(0, 0, 0, 24);
  tick_to(now + 4);
  verdict(0, jumbo, ADMIT_PUSHOUT, 1, 0);
  tick_to(now + 1);
  expect_value(sbm_model_queue_beyond(8), 8, "beyond: X(q)");
  expect_value(sbm_model_count(SBM_COUNT_BEYOND_DECISIONS), 1, "beyond: decision counted");
  for (k = 2; k < 18; k++) {
    evict(k % 4, ids[k]);
    if (k % 4 == 1) tick_to(now + 1);
  }

  /* the head cannot start while it straddles */
  sbm_model_request(now, 1, 0);
  tick_to(now + 4);
  first_beat(1, variant == 1 ? ids[0] : -1);
  tick_to(now + 1);
  evict(0, ids[1]);
  tick_to(now + 1);

  /* the probe of e + 1 takes one uncovered cell of the straddler as credit, 7 are surplus in
     S(e + 1), and the arrival of e + 2 names the 8-cell packet */
  e = now + 1;
  probe = descriptor(0, 7, 7, 1);
  tick_to(e);
  evict(1, ids[0]);
  second = descriptor(1, 7, 7, 8);
  tick_to(e + 3);
  verdict(0, probe, variant == 2 ? ADMIT : ADMIT_PUSHOUT, variant == 2 ? 0 : 1, 0);
  tick_to(e + 4);
  verdict(1, second, ADMIT_PUSHOUT, 1, 1);
  tick_to(now + 1);
  evict(0, ids[count - 1]);
  if (variant) {
    expect(finish() != 0, variant == 1 ? "beyond: a start of the straddler is rejected"
                                       : "beyond: surplus seen before S(e + 1) is rejected");
    return;
  }
  expect_value(finish(), 0, "beyond: jumbo against one-cell victims, straddler surplus at its report");
  expect_value(sbm_model_history(SBM_HISTORY_FREE, 0, e), 0, "beyond: no surplus in S(e)");
  expect_value(sbm_model_history(SBM_HISTORY_FREE, 0, e + 1), 7, "beyond: surplus in S(e + 1)");
  expect_value(sbm_model_queue_beyond(8), 0, "beyond: region ended");
  expect_value(sbm_model_queue_len(8), 0, "beyond: victim queue empty");
  expect_value(sbm_model_count(SBM_COUNT_BEYOND_EVICTIONS), 2, "beyond: beyond evictions");
}

/* an evicted straddler stays the oldest eligible packet until S(e + 1) */
static void test_straddler_blocks(int wrong) {
  int ports[20];
  int classes[20];
  int cells[20];
  int ids[20];
  int count = 0;
  int small;
  int jumbo;
  int e;
  int k;
  begin(256, 1);
  ports[count] = 1, classes[count] = 0, cells[count++] = 10;
  for (k = 0; k < 16; k++) ports[count] = 1, classes[count] = 0, cells[count++] = 1;
  for (k = 0; k < 3; k++) ports[count] = 1, classes[count] = 1, cells[count++] = 72;
  load(count, ports, classes, cells, ids);
  expect_value(sbm_model_free(), 14, "straddler: free count");

  /* the small packet takes a free cell, the jumbo names 16 and claims 5 of the head */
  small = descriptor(0, 1, 0, 1);
  jumbo = descriptor(1, 0, 0, 34);
  tick_to(now + 4);
  verdict(0, small, ADMIT, 0, 0);
  verdict(1, jumbo, ADMIT_PUSHOUT, 1, 0);
  deliver(small);
  tick_to(now + 1);
  for (k = 1; k < 17; k++) {
    evict(k % 4, ids[k]);
    if (k % 4 == 0) tick_to(now + 1);
  }
  tick_to(now + 4);
  expect_value(sbm_model_queue_beyond(8), 5, "straddler: X(q)");
  expect_value(sbm_model_queue_window(8), 1, "straddler: the small packet is in the window");

  /* the head's event in e, a start in g = e + 1 still sees it */
  sbm_model_request(now, 1, 0);
  tick_to(now + 1);
  e = now;
  evict(0, ids[0]);
  tick_to(e + 3);
  first_beat(1, wrong ? small : -1);
  tick_to(now + 1);

  /* the region has ended in S(e + 1), the small packet starts */
  sbm_model_request(now, 1, 0);
  tick_to(now + 4);
  first_beat(1, small);
  sbm_model_beat(now, 1, small);
  if (wrong) {
    expect(finish() != 0, "straddler: a start above the region in e + 1 is rejected");
    return;
  }
  expect_value(finish(), 0, "straddler: an evicted straddler holds starts until its report");
  expect_value(sbm_model_queue_len(8), 0, "straddler: queue empty");
}

/*
  X(q) > 0 does not limit the offer: later claims on the queue go beyond its
  window again and take the 40-cell straddler's uncovered cells as credit.
  Exact LQD frees those 36 cells at the first claim, so it admits the later
  arrivals and evicts nothing: the 52-cell packet of port 2 and the two
  one-cell packets are inversions.
*/
static void test_region_limit(void) {
  int ports[20];
  int classes[20];
  int cells[20];
  int ids[21];
  int count = 0;
  int a;
  int b;
  int c;
  int k;
  begin(256, 1);
  ports[count] = 1, classes[count] = 0, cells[count++] = 40;
  for (k = 0; k < 16; k++) ports[count] = 1, classes[count] = 0, cells[count++] = 1;
  ports[count] = 1, classes[count] = 1, cells[count++] = 72;
  ports[count] = 1, classes[count] = 1, cells[count++] = 4;
  ports[count] = 2, classes[count] = 0, cells[count++] = 72;
  load(count, ports, classes, cells, ids);
  ports[0] = 2, classes[0] = 0, cells[0] = 52;
  load(1, ports, classes, cells, &ids[count]);
  expect_value(sbm_model_free(), 0, "region: buffer full");

  /* 20 cells: 16 named, 4 beyond from the 40-cell head */
  a = descriptor(0, 3, 0, 20);
  tick_to(now + 4);
  verdict(0, a, ADMIT_PUSHOUT, 1, 0);
  tick_to(now + 1);
  expect_value(sbm_model_queue_beyond(8), 4, "region: X(q)");
  expect_value(sbm_model_count(SBM_COUNT_CLAIMED_PACKETS), 17, "region: 16 named packets and the straddler");
  expect_value(sbm_model_count(SBM_COUNT_INVERSIONS), 0, "region: exact LQD takes the same packets");

  /* port 2 is longest now, and its 52-cell packet makes room for two 1-cell packets of queue 8 */
  b = descriptor(0, 1, 0, 1);
  c = descriptor(1, 1, 0, 1);
  tick_to(now + 4);
  verdict(0, b, ADMIT_PUSHOUT, 2, 0);
  verdict(1, c, ADMIT, 0, 0);
  deliver(b);
  deliver(c);
  tick_to(now + 4);
  expect_value(sbm_model_queue_window(8), 2, "region: window refilled by commits");
  expect_value(sbm_model_free(), 50, "region: free count");

  /* deficit 3: class 0 names its window of 2 and claims one more cell beyond it, as credit */
  a = descriptor(0, 3, 0, 53);
  tick_to(now + 4);
  verdict(0, a, ADMIT_PUSHOUT, 1, 0);
  tick_to(now + 1);
  expect_value(sbm_model_queue_beyond(8), 5, "region: a second beyond claim adds to X(q)");
  expect_value(sbm_model_count(SBM_COUNT_VICTIM_DEVIATIONS), 0, "region: no victim deviation");
  expect_value(sbm_model_count(SBM_COUNT_CLAIMED_PACKETS), 20, "region: the window's packets claimed");
  expect_value(sbm_model_count(SBM_COUNT_INVERSIONS), 3, "region: evictions that the straddler's free cells avoid");

  /* window empty: class 0 still offers the straddler's uncovered cells */
  a = descriptor(0, 3, 0, 4);
  tick_to(now + 4);
  verdict(0, a, ADMIT_PUSHOUT, 1, 0);
  tick_to(now + 1);
  expect_value(sbm_model_queue_beyond(8), 9, "region: a third beyond claim");
  expect_value(sbm_model_count(SBM_COUNT_CLAIMED_PACKETS), 20, "region: a claim covered by credit evicts nothing");
  expect_value(sbm_model_count(SBM_COUNT_VICTIM_DEVIATIONS), 0, "region: class 0 is the victim class");
  expect_value(errors, 0, "region: verdicts accepted");
}

/* a verdict must be exactly four cycles after its descriptor */
static void test_latency(void) {
  int id;
  begin(256, 1);
  id = descriptor(0, 0, 0, 1);
  tick_to(now + 3);
  verdict(0, id, ADMIT, 0, 0);
  tick_to(now + 2);
  expect(errors != 0, "latency: a verdict after 3 cycles is rejected");

  begin(256, 1);
  id = descriptor(2, 0, 0, 1);
  tick_to(now + 5);
  expect(errors != 0, "latency: a missing verdict is rejected");

  begin(256, 1);
  id = descriptor(2, 0, 0, 1);
  tick_to(now + 4);
  verdict(2, id, ADMIT, 0, 0);
  tick_to(now + 1);
  expect_value(errors, 0, "latency: a verdict after 4 cycles is accepted");
  id = descriptor(1, 0, 0, 0);
  tick_to(now + 4);
  verdict(1, id, DROP_MALFORMED, 0, 0);
  tick_to(now + 1);
  expect_value(errors, 0, "latency: malformed");
}

/* a commit in cycle c counts for starts of c + 2, not c + 1 */
static void test_commit_timing(int early) {
  int id;
  begin(256, 1);
  id = descriptor(0, 4, 3, 2);
  tick_to(now + 3);
  sbm_model_request(now, 4, 3);
  tick_to(now + 1);
  verdict(0, id, ADMIT, 0, 0);
  deliver(id);
  tick_to(now + (early ? 3 : 4));
  first_beat(4, id);
  sbm_model_beat(now, 4, id);
  tick_to(now + 1);
  sbm_model_beat(now, 4, id);
  if (early) {
    expect(finish() != 0, "commit timing: a start in c + 1 is rejected");
    return;
  }
  expect_value(finish(), 0, "commit timing: a start in c + 2 is accepted");
  expect_value(sbm_model_count(SBM_COUNT_STARTS), 1, "commit timing: started");
  expect_value(sbm_model_free(), 256, "commit timing: both cells free again");
}

/* frees count from h + READ_LATENCY + 1, RESV from w + 2 with U four cycles behind */
static void test_free_and_resv(void) {
  int id;
  int h;
  int w;
  int a;
  int b;
  begin(256, 1);
  id = load_one(0, 0, 3);
  sbm_model_request(now, 0, 0);
  tick_to(now + 4);
  first_beat(0, id);
  h = now;
  sbm_model_beat(now, 0, id);
  tick_to(now + 1);
  sbm_model_beat(now, 0, id);
  tick_to(now + 1);
  sbm_model_beat(now, 0, id);
  tick_to(now + 12);
  expect_value(sbm_model_history(SBM_HISTORY_FREE, 0, h + READ_LATENCY), 253, "free: not in S(h + RL)");
  expect_value(sbm_model_history(SBM_HISTORY_FREE, 0, h + READ_LATENCY + 1), 254, "free: in S(h + RL + 1)");

  /* 8 queues of class 2 hold back 8 x 20 cells from decision cycle w + 6 */
  tick_to(now + 12);
  expect_value(sbm_model_free(), 256, "free: every cell back");
  w = now;
  sbm_model_set_resv(w, 2, 20);
  tick_to(w + 3);
  a = descriptor(0, 0, 0, 72);
  tick_to(w + 4);
  b = descriptor(0, 0, 0, 72);
  tick_to(w + 7);
  verdict(0, a, ADMIT, 0, 0);
  deliver(a);
  tick_to(w + 8);
  verdict(0, b, DROP_POLICY, 0, 0);
  tick_to(now + 4);
  expect_value(errors, 0, "resv: written in w, held back from decision w + 6");
  expect_value(sbm_model_history(SBM_HISTORY_QUEUE_LEN, 0, w + 6), 72, "history: queue length");
  expect_value(sbm_model_history(SBM_HISTORY_PORT_LEN, 0, w + 4), 0, "history: port length before");
}

/* evictions are each expected exactly once, after the verdict */
static void test_eviction_checks(void) {
  static const int ports[4] = {1, 1, 2, 2};
  static const int classes[4] = {0, 0, 0, 0};
  static const int cells[4] = {72, 72, 72, 40};
  int ids[4];
  int a;
  int k;
  for (k = 0; k < 5; k++) {
    begin(256, 1);
    load(4, ports, classes, cells, ids);
    tick_to(now + 1);
    a = descriptor(0, 3, 0, 10);
    tick_to(now + 4);
    verdict(0, a, ADMIT_PUSHOUT, 1, 0);
    if (k == 0) evict(0, ids[1]);
    tick_to(now + 1);
    if (k == 1) evict(0, ids[0]);
    if (k == 2) {
      evict(0, ids[1]);
      evict(1, ids[1]);
    }
    if (k == 3) evict(0, ids[2]);
    if (k == 4) evict(0, ids[1]);
    if (k == 4) {
      expect_value(finish(), 0, "evictions: the named packet once");
      continue;
    }
    expect(finish() != 0, k == 0   ? "evictions: in the verdict's cycle rejected"
                          : k == 1 ? "evictions: a packet that is not named rejected"
                          : k == 2 ? "evictions: a packet twice rejected"
                                   : "evictions: another queue rejected, named one missing");
  }
}

/* every claimed packet has its event by the verdict plus the eviction window */
static void test_eviction_deadline(void) {
  static const int ports[4] = {1, 1, 2, 2};
  static const int classes[4] = {0, 0, 0, 0};
  static const int cells[4] = {72, 72, 72, 40};
  static const char *names[4] = {"deadline: event in verdict + window accepted",
                                 "deadline: event in verdict + window + 1 rejected",
                                 "deadline: no event by verdict + window + 1 rejected",
                                 "deadline: none without a window"};
  int window = 30;
  int ids[4];
  int a;
  int v;
  int k;
  for (k = 0; k < 4; k++) {
    begin(256, 1);
    if (k < 3) sbm_model_set_evict_window(window);
    load(4, ports, classes, cells, ids);
    tick_to(now + 1);
    a = descriptor(0, 3, 0, 10);
    tick_to(now + 4);
    v = now;
    verdict(0, a, ADMIT_PUSHOUT, 1, 0);
    if (k == 0 || k == 3) {
      tick_to(v + window);
      if (k == 3) tick_to(v + 4 * window);
      evict(0, ids[1]);
      expect_value(finish(), 0, names[k]);
    } else if (k == 1) {
      tick_to(v + window + 1);
      evict(0, ids[1]);
      expect(finish() != 0, names[k]);
    } else {
      tick_to(v + window + 2);
      expect(errors != 0, names[k]);
    }
  }
}

/* a response is the head at g = first beat - 2, within the start window */
static void test_start_checks(void) {
  int id;
  begin(256, 1);
  id = load_one(2, 5, 4);
  sbm_model_request(now, 2, 5);
  tick_to(now + 3);
  first_beat(2, id);
  tick_to(now + 3);
  expect(errors != 0, "start: first beat before s + 4 rejected");

  begin(256, 1);
  id = load_one(2, 5, 4);
  sbm_model_request(now, 2, 5);
  tick_to(now + 4);
  first_beat(2, -1);
  tick_to(now + 3);
  expect(errors != 0, "start: empty response with a packet to start rejected");

  begin(256, 1);
  id = load_one(2, 5, 4);
  sbm_model_request(now, 2, 5);
  tick_to(now + 2 + 2048 + 4);
  expect(errors != 0, "start: no response within the start window rejected");

  begin(256, 1);
  id = load_one(2, 5, 4);
  dequeue(2, 5, 2050, id);
  expect_value(finish(), 0, "start: response at g = s + 2048 accepted");
}

/*
  Four one-cell requests on port 3 in s to s + 3, started in s + 2 to s + 5.
  Response 1 is held back until s + 8, so response 2 follows in s + 9.
  Variants: 1 a fifth request while four are held, 2 response 2 a cycle
  late, 3 a second start in one cycle, 4 a reset that drops the requests.
*/
static void test_held_requests(int variant) {
  int ids[4];
  int s;
  int k;
  begin(256, 1);
  for (k = 0; k < 4; k++) ids[k] = load_one(3, 2, 1);
  s = now;
  for (k = 0; k < 4; k++) {
    sbm_model_request(now, 3, 2);
    if (k == 3) sbm_model_start(now, 3);
    tick_to(now + 1);
  }
  if (variant == 1) sbm_model_request(now, 3, 2);
  sbm_model_start(now, 3);
  sbm_model_first_beat(now, 3, ids[0]);
  sbm_model_beat(now, 3, ids[0]);
  if (variant == 3) sbm_model_start(now, 3);
  tick_to(now + 1);
  sbm_model_start(now, 3);
  sbm_model_first_beat(now, 3, ids[1]);
  tick_to(now + 1);
  if (variant != 3) sbm_model_start(now, 3);
  if (variant == 4) {
    sbm_model_reset();
    tick_to(s + 9);
    sbm_model_first_beat(now, 3, ids[2]);
    tick_to(now + 1);
    expect(errors != 0, "held requests: a first beat after a reset dropped the requests is rejected");
    return;
  }
  tick_to(s + 8);
  sbm_model_beat(now, 3, ids[1]);
  tick_to(now + (variant == 2 ? 2 : 1));
  sbm_model_first_beat(now, 3, ids[2]);
  sbm_model_beat(now, 3, ids[2]);
  tick_to(now + 1);
  sbm_model_first_beat(now, 3, ids[3]);
  sbm_model_beat(now, 3, ids[3]);
  if (variant == 1) {
    expect(finish() != 0, "held requests: a fifth request is rejected");
    return;
  }
  if (variant == 2) {
    expect(finish() != 0, "held requests: a first beat after l + 1 is rejected");
    return;
  }
  if (variant == 3) {
    expect(finish() != 0, "held requests: two starts in one cycle are rejected");
    return;
  }
  expect_value(finish(), 0, "held requests: four held, starts a cycle apart, first beats in max(g + 2, l + 1)");
  expect_value(sbm_model_count(SBM_COUNT_STARTS), 4, "held requests: four started");
}

/*
  Request B's start in g is decided on S(g - 1), however late its first beat
  comes: a packet committed in g is not its response, even when the first beat
  waits for a three-cell response ahead of it until g + 6.
*/
static void test_late_first_beat(int wrong) {
  int a;
  int b;
  int t;
  begin(256, 1);
  a = load_one(3, 2, 3);
  t = now;
  b = descriptor(0, 3, 5, 1);
  tick_to(t + 1);
  sbm_model_request(now, 3, 2);
  tick_to(t + 2);
  sbm_model_request(now, 3, 5);
  tick_to(t + 4);
  sbm_model_start(now, 3);
  verdict(0, b, ADMIT, 0, 0);
  deliver(b);
  tick_to(t + 5);
  sbm_model_start(now, 3);
  sbm_model_first_beat(now, 3, a);
  sbm_model_beat(now, 3, a);
  tick_to(t + 7);
  sbm_model_beat(now, 3, a);
  tick_to(t + 9);
  sbm_model_beat(now, 3, a);
  tick_to(t + 10);
  sbm_model_first_beat(now, 3, wrong ? b : -1);
  sbm_model_beat(now, 3, wrong ? b : -1);
  if (wrong) {
    expect(finish() != 0, "late first beat: a packet committed in g is rejected");
    return;
  }
  expect_value(finish(), 0, "late first beat: empty on S(g - 1), first beat in l + 1");
}

/* SBM-DT */
static void test_dt(void) {
  int a;
  int b;
  begin(256, 0);
  sbm_model_set_alpha(now, 0, -1);
  tick_to(now + 2);
  a = descriptor(0, 0, 0, 72);
  b = descriptor(1, 0, 0, 72);
  tick_to(now + 4);
  verdict(0, a, ADMIT, 0, 0);
  verdict(1, b, DROP_THRESHOLD, 0, 0);
  deliver(a);
  expect_value(finish(), 0, "DT: threshold at alpha 1/2");

  begin(256, 0);
  a = load_one(0, 0, 4);
  evict(0, a);
  expect(finish() != 0, "DT: an eviction is rejected");
}

/* reset forgets every packet and claim */
static void test_reset(void) {
  static const int ports[4] = {1, 2, 2, 2};
  static const int classes[4] = {0, 0, 0, 0};
  static const int cells[4] = {72, 72, 72, 40};
  int a;
  begin(256, 1);
  load(4, ports, classes, cells, NULL);
  a = descriptor(0, 3, 0, 8);
  tick_to(now + 4);
  verdict(0, a, ADMIT_PUSHOUT, 2, 0);
  tick_to(now + 1);
  sbm_model_reset();
  tick_to(now + 3);
  expect_value(sbm_model_free(), 256, "reset: free count");
  expect_value(sbm_model_port_len(2), 0, "reset: port length");
  a = descriptor(0, 3, 0, 8);
  tick_to(now + 4);
  verdict(0, a, ADMIT, 0, 0);
  expect_value(finish(), 0, "reset: claims forgotten, first arrival admitted");
}

/* window refill from the tracked list */

static void evict_list(const int *ids, int count) {
  int k;
  for (k = 0; k < count; k++) {
    evict(k % 4, ids[k]);
    if (k % 4 == 3) tick_to(now + 1);
  }
  tick_to(now + 1);
}

/* one arrival of port 3 class 7 and its verdict */
static int claim(int cells, int code, int victim_port, int victim_class) {
  int id = descriptor(0, 3, 7, cells);
  tick_to(now + 4);
  verdict(0, id, code, victim_port, victim_class);
  tick_to(now + 1);
  return id;
}

/* queue 8 of one-cell packets, then port 1 class 1 and port 2 fill 256 cells */
static int load_track(int count, int first_cells, int *ids) {
  int ports[48];
  int classes[48];
  int cells[48];
  int used = 0;
  int k;
  for (k = 0; k < count; k++) ports[k] = 1, classes[k] = 0, cells[k] = k ? 1 : first_cells;
  used = count - 1 + first_cells;
  for (k = count; k < count + 3; k++) ports[k] = 1, classes[k] = 1, cells[k] = 72;
  used += 216;
  ports[k] = 2, classes[k] = 0, cells[k] = 256 - used;
  load(count + 4, ports, classes, cells, ids);
  return count + 4;
}

/* the 33rd commit drops the oldest entry for good, pops are refilled in the next state */
static void test_track_refill(int variant) {
  int ids[48];
  int named[40];
  int k;
  begin(256, 1);
  load_track(33, 2, ids);
  expect_value(sbm_model_free(), 0, "track: buffer full");
  expect_value(sbm_model_queue_tracked(8), 32, "track: 33 commits leave 32 tracked");
  expect_value(sbm_model_queue_window(8), 16, "track: window full");

  claim(16, ADMIT_PUSHOUT, 1, 0);
  expect_value(sbm_model_queue_tracked(8), 16, "track: popped entries leave the list");
  expect_value(sbm_model_queue_window(8), 16, "track: window refilled in the next state");
  expect_value(sbm_model_count(SBM_COUNT_REFILLED_CLAIMS), 0, "track: no refilled claim yet");

  claim(16, ADMIT_PUSHOUT, 1, 0);
  expect_value(sbm_model_count(SBM_COUNT_REFILLED_CLAIMS), 16, "track: refilled entries named");
  expect_value(sbm_model_count(SBM_COUNT_BEYOND_DECISIONS), 0, "track: refill keeps the claim in the window");
  expect_value(sbm_model_queue_window(8), 0, "track: window empty after the tracked list");

  /* the dropped 2-cell packet is claimed beyond the window, its surplus waits for its report */
  claim(1, ADMIT_PUSHOUT, 1, variant == 1 ? 1 : 0);
  expect_value(sbm_model_count(SBM_COUNT_BEYOND_DECISIONS), 1, "track: the 33rd packet lies beyond");
  /* the next cell is the straddler's uncovered cell, taken as credit */
  claim(1, variant == 2 ? ADMIT : ADMIT_PUSHOUT, variant == 2 ? 0 : 1, 0);

  /* claims of one queue are served in decision order, newest packets first */
  for (k = 0; k < 33; k++) named[k] = ids[32 - k];
  evict_list(named, 16);
  evict_list(&named[16], 16);
  evict_list(&named[32], 1);
  if (variant) {
    expect(finish() != 0, variant == 1 ? "track: a block that never refills is rejected"
                                       : "track: a block that tracks 33 entries is rejected");
    return;
  }
  expect_value(finish(), 0, "track: fall-off at 33 and refill from the tracked list");
  expect_value(sbm_model_queue_len(8), 0, "track: queue 8 empty");
}

/* pops of one cycle are not refilled for later arrivals of the same cycle */
static void test_track_same_cycle(int variant) {
  int ids[48];
  int named[24];
  int a;
  int b;
  int k;
  begin(256, 1);
  load_track(20, 1, ids);
  expect_value(sbm_model_queue_tracked(8), 20, "same cycle: 20 tracked");

  a = descriptor(0, 3, 7, 16);
  b = descriptor(1, 3, 7, 2);
  tick_to(now + 4);
  verdict(0, a, ADMIT_PUSHOUT, 1, 0);
  verdict(1, b, ADMIT_PUSHOUT, 1, 0);
  tick_to(now + 1);
  expect_value(sbm_model_count(SBM_COUNT_BEYOND_DECISIONS), 1, "same cycle: second arrival beyond the window");
  expect_value(sbm_model_queue_beyond(8), 2, "same cycle: X(q)");
  expect_value(sbm_model_queue_tracked(8), 0, "same cycle: tracked entries dropped by the beyond claim");

  /* class 0 still offers its two eligible cells, and the claim goes beyond again */
  claim(1, ADMIT_PUSHOUT, 1, variant ? 1 : 0);
  expect_value(sbm_model_queue_beyond(8), 3, "same cycle: second beyond claim");
  for (k = 0; k < 19; k++) named[k] = ids[19 - k];
  evict_list(named, 16);
  evict_list(&named[16], 2);
  evict_list(&named[18], 1);
  if (variant) {
    expect(finish() != 0, "same cycle: a claim limited to the empty window is rejected");
    return;
  }
  expect_value(finish(), 0, "same cycle: refill at the end of the cycle only");
}

/* a beyond claim drops the tracked entries below the window for good */
static void test_track_beyond(int variant) {
  int ids[48];
  int named[24];
  int k;
  begin(256, 1);
  load_track(24, 1, ids);
  expect_value(sbm_model_queue_tracked(8), 24, "track beyond: 24 tracked");

  /* 16 named and 4 beyond, four packets stay under the region */
  claim(20, ADMIT_PUSHOUT, 1, 0);
  expect_value(sbm_model_queue_beyond(8), 4, "track beyond: X(q)");
  expect_value(sbm_model_queue_tracked(8), 0, "track beyond: tracked entries dropped");
  expect_value(sbm_model_queue_window(8), 0, "track beyond: window not refilled");

  /* the window stays empty, so the next cell of class 0 is claimed beyond it too */
  claim(1, ADMIT_PUSHOUT, 1, variant ? 1 : 0);
  expect_value(sbm_model_queue_beyond(8), 5, "track beyond: second beyond claim");
  for (k = 0; k < 21; k++) named[k] = ids[23 - k];
  evict_list(named, 20);
  evict_list(&named[20], 1);
  tick_to(now + 3);
  if (variant) {
    expect(finish() != 0, "track beyond: a claim limited to the empty window is rejected");
    return;
  }
  expect_value(sbm_model_queue_beyond(8), 0, "track beyond: region ended");
  expect_value(sbm_model_queue_elig(8), 3, "track beyond: three packets eligible");
  expect_value(sbm_model_queue_window(8), 0, "track beyond: they never return to the window");

  /* no free cell: 72 cells take the last 3 of class 0 beyond the window and a 72-cell packet of
     class 1, and the surplus of 3 admits the next arrival */
  claim(72, ADMIT_PUSHOUT, 1, 0);
  expect_value(sbm_model_count(SBM_COUNT_BEYOND_DECISIONS), 3, "track beyond: third beyond decision");
  claim(1, ADMIT, 0, 0);
  named[0] = ids[2];
  named[1] = ids[1];
  named[2] = ids[0];
  named[3] = ids[26];
  evict_list(named, 4);
  expect_value(finish(), 0, "track beyond: entries below the window dropped by the beyond claim");
}

/* a start of the bottom tracked entry removes it, the window stays */
static void test_track_start(int variant) {
  int ids[48];
  begin(256, 1);
  load_track(17, 1, ids);
  expect_value(sbm_model_queue_tracked(8), 17, "track start: 17 tracked");
  dequeue(1, 0, 4, variant ? ids[1] : ids[0]);
  tick_to(now + 2);
  expect_value(sbm_model_queue_tracked(8), 16, "track start: bottom entry removed");
  expect_value(sbm_model_queue_window(8), 16, "track start: window unchanged");
  claim(16, ADMIT_PUSHOUT, 1, 0);
  expect_value(sbm_model_queue_tracked(8), 0, "track start: list empty after the claim");
  expect_value(sbm_model_count(SBM_COUNT_REFILLED_CLAIMS), 0, "track start: nothing refilled");
  evict_list(&ids[1], 16);
  if (variant) {
    expect(finish() != 0, "track start: a start of a window packet is rejected");
    return;
  }
  expect_value(finish(), 0, "track start: the bottom tracked entry starts");
}

/* reset empties the tracked list */
static void test_track_reset(void) {
  static const int ports[3] = {1, 1, 1};
  static const int classes[3] = {0, 0, 0};
  static const int cells[3] = {1, 1, 1};
  int ids[48];
  begin(256, 1);
  load_track(24, 1, ids);
  sbm_model_reset();
  tick_to(now + 3);
  expect_value(sbm_model_queue_tracked(8), 0, "track reset: list empty");
  expect_value(sbm_model_queue_window(8), 0, "track reset: window empty");
  load(3, ports, classes, cells, NULL);
  expect_value(sbm_model_queue_tracked(8), 3, "track reset: new commits only");
  expect_value(finish(), 0, "track reset: no error");
}

/* random traffic from a block written from the specification */

enum {
  HONEST,
  VERDICT_LATE,
  COMMIT_EARLY,
  FREE_LATE,
  SURPLUS_EARLY,
  START_IGNORES_REGION,
  LAG_SHORT,
  SKIP_EVICTION,
  EXTRA_EVICTION,
  WINDOW_SMALL,
  RESV_EARLY,
  NO_REFILL,
  REFILL_IN_CYCLE,
  BEYOND_KEEPS_TRACK,
  MUTANTS
};

#define SIM_IDS 400000
#define SIM_CLAIMS 200000
#define P_FLIGHT 1
#define P_QUEUED 2
#define P_NAMED 3
#define P_GONE 4

struct sim_packet {
  int pipe;
  int queue;
  int cells;
  int length;
  int code;
  int descriptor_cycle;
  int victim;
  int delivered;
  int first_cell;
  int state;
  int seq;
  int walked;
  int covered;
  int in_window;
  int in_track;
  int refilled;
};

struct sim_claim {
  int queue;
  int seq;
  int verdict_cycle;
  int named[16];
  int count;
  int beyond;
  int credit;
  int next;
};

struct sim_later {
  int cycle;
  int kind;
  int value;
};

static struct {
  int mutant;
  int pushout;
  int hot;
  int num_cells;
  unsigned seed;
  int errors;
  int cycle;
  struct sbm_decide_state state;
  int track_id[64][32];
  int track_count[64];
  int list[64][4096];
  int list_count[64];
  int commits[64];
  int lag_len[16][64];
  int lag_resv[16][8];
  int resv_pending[8];
  int resv_cycle[8];
  int claim_head[64];
  int claim_tail[64];
  int busy[64];
  int pipe_fifo[4][64];
  int pipe_head[4];
  int pipe_count[4];
  int verdict_due[8][4];
  int request[8];
  int request_cycle[8];
  int start_cycle[8];
  int response[8];
  int beats_left[8];
  int beat_cycle[8];
  int last_beat[8];
  int pending_evict[256];
  int pending_covered[256];
  int evict_count;
  struct sim_later later[4096];
  int later_count;
  int free_history[64];
  int next_id;
  int next_cell;
  int claims;
  int evictions;
  int pushouts;
  int beyond;
  int starts;
  int blocked;
  int refilled;
  int mutated;
} sim;

static struct sim_packet packets[SIM_IDS];
static struct sim_claim claims[SIM_CLAIMS];

static unsigned sim_random(unsigned range) {
  sim.seed = sim.seed * 1103515245u + 12345u;
  return ((sim.seed >> 8) & 0xffffffu) % range;
}

static void later_add(int cycle, int kind, int value) {
  if (sim.later_count < 4096) {
    sim.later[sim.later_count].cycle = cycle;
    sim.later[sim.later_count].kind = kind;
    sim.later[sim.later_count].value = value;
    sim.later_count++;
  }
}

#define LATER_COMMIT 1
#define LATER_FREE 2
#define LATER_REPORT 3

static void list_drop(int queue, int id) {
  int k;
  for (k = 0; k < sim.list_count[queue]; k++)
    if (sim.list[queue][k] == id) {
      memmove(&sim.list[queue][k], &sim.list[queue][k + 1], sizeof(int) * (size_t)(sim.list_count[queue] - k - 1));
      sim.list_count[queue]--;
      return;
    }
}

/* the window is the top of the tracked list, loaded at the end of a cycle */
static void sim_load(int q, int refill) {
  struct sbm_decide_queue *queue = &sim.state.queue[q];
  int capacity = sim.mutant == WINDOW_SMALL && sim.mutated ? 15 : 16;
  int count = sim.track_count[q];
  int bottom = count > capacity ? count - capacity : 0;
  int k;
  for (k = 0; k < bottom; k++) packets[sim.track_id[q][k]].in_window = 0;
  for (k = bottom; k < count; k++) {
    struct sim_packet *packet = &packets[sim.track_id[q][k]];
    if (!packet->in_window && refill) packet->refilled = 1;
    packet->in_window = 1;
    queue->window[k - bottom].first_cell = packet->first_cell;
    queue->window[k - bottom].cells = packet->cells;
  }
  queue->window_count = count - bottom;
}

static void sim_commit(int id) {
  struct sbm_decide_queue *queue = &sim.state.queue[packets[id].queue];
  int q = packets[id].queue;
  int capacity = sim.mutant == NO_REFILL && sim.mutated ? 16 : 32;
  packets[id].state = P_QUEUED;
  packets[id].seq = sim.commits[q]++;
  sim.list[q][sim.list_count[q]++] = id;
  queue->elig += packets[id].cells;
  queue->commit_seq = sim.commits[q] & 0xffff;
  if (sim.track_count[q] >= capacity) {
    packets[sim.track_id[q][0]].in_track = 0;
    packets[sim.track_id[q][0]].in_window = 0;
    memmove(&sim.track_id[q][0], &sim.track_id[q][1], sizeof(int) * 31);
    sim.track_count[q]--;
  }
  sim.track_id[q][sim.track_count[q]++] = id;
  packets[id].in_track = 1;
  packets[id].in_window = 1;
}

/* a straddler's uncovered cells go to the claims of its queue not yet walked, the rest is surplus */
static void sim_report(int id) {
  int q = packets[id].queue;
  struct sbm_decide_queue *queue = &sim.state.queue[q];
  int uncovered = packets[id].cells - packets[id].covered;
  int surplus = uncovered;
  int next;
  for (next = sim.claim_head[q]; next && surplus > 0; next = claims[next].next) {
    int give = claims[next].beyond - claims[next].credit;
    if (give > surplus) give = surplus;
    claims[next].credit += give;
    surplus -= give;
  }
  queue->beyond -= packets[id].covered + uncovered - surplus;
  sbm_model_region_pay(queue, packets[id].covered + uncovered - surplus);
  queue->len -= surplus;
  queue->elig -= surplus;
  sbm_model_region_surplus(queue, surplus);
  sim.state.free_cells += surplus;
  sim.busy[q]--;
  list_drop(q, id);
}

/* what enters S(cycle) */
static void sim_later(int cycle) {
  int kept = 0;
  int k;
  int kind;
  for (kind = LATER_COMMIT; kind <= LATER_REPORT; kind++)
    for (k = 0; k < sim.later_count; k++) {
      struct sim_later *item = &sim.later[k];
      if (item->cycle != cycle || item->kind != kind) continue;
      if (kind == LATER_COMMIT) sim_commit(item->value);
      if (kind == LATER_FREE) sim.state.free_cells += item->value;
      if (kind == LATER_REPORT) sim_report(item->value);
    }
  for (k = 0; k < sim.later_count; k++)
    if (sim.later[k].cycle > cycle) sim.later[kept++] = sim.later[k];
  sim.later_count = kept;
}

/* head: oldest listed packet that no claim names; packets evicted beyond a
   window stay listed until their reports enter the state */
static int sim_head(int queue) {
  int k;
  for (k = 0; k < sim.list_count[queue]; k++) {
    int id = sim.list[queue][k];
    if (packets[id].state != P_NAMED) return id;
  }
  return -1;
}

static void sim_starts(int cycle) {
  int port;
  for (port = 0; port < 8; port++) {
    int queue;
    int head;
    struct sbm_decide_queue *counts;
    if (sim.request[port] < 0 || sim.start_cycle[port] >= 0) continue;
    if (cycle < sim.request_cycle[port] + 2) continue;
    if (cycle < sim.request_cycle[port] + 256 && sim_random(4) != 0) continue;
    queue = port * 8 + sim.request[port];
    counts = &sim.state.queue[queue];
    head = sim_head(queue);
    sim.start_cycle[port] = cycle;
    sim.response[port] = -1;
    if (head < 0 || counts->elig == 0) continue;
    if (counts->beyond > 0 && packets[head].cells > counts->cells_below) sim.blocked++;
    if (counts->beyond > 0 && packets[head].cells > counts->cells_below &&
        !(sim.mutant == START_IGNORES_REGION && sim.mutated))
      continue;
    if (packets[head].state != P_QUEUED || packets[head].walked) {
      if (sim.mutant == HONEST) {
        printf("sim: the start rule lets claimed packet %d of queue %d start\n", head, queue);
        sim.errors++;
      }
      continue;
    }
    sim.response[port] = head;
    sim.beats_left[port] = packets[head].cells;
    counts->len -= packets[head].cells;
    counts->elig -= packets[head].cells;
    if (counts->beyond > 0) sbm_model_region_start(counts, packets[head].cells);
    if (packets[head].in_track) {
      if (sim.track_id[queue][0] != head) {
        printf("sim: started packet %d is not the bottom tracked entry\n", head);
        sim.errors++;
      }
      memmove(&sim.track_id[queue][0], &sim.track_id[queue][1], sizeof(int) * 31);
      sim.track_count[queue]--;
      packets[head].in_track = 0;
      packets[head].in_window = 0;
      sim_load(queue, 0);
    }
    packets[head].state = P_GONE;
    list_drop(queue, head);
    sim.starts++;
  }
}

static void sim_decide(int cycle) {
  int pipe;
  for (pipe = 0; pipe < 4; pipe++) {
    struct sbm_decide_arrival arrival;
    static struct sbm_decide_result result;
    int before[64];
    int id = sim.verdict_due[(cycle + 2) & 7][pipe];
    int q;
    int c;
    if (id <= 0) continue;
    arrival.port = packets[id].queue / 8;
    arrival.cls = packets[id].queue % 8;
    arrival.length = packets[id].length;
    for (q = 0; q < 64; q++) before[q] = sim.state.queue[q].window_count;
    if (sbm_model_decide(&sim.state, &arrival, &result) < 0) {
      if (sim.mutant == HONEST) printf("sim: %s\n", sbm_model_error());
      sim.errors++;
      return;
    }
    sim.state = result.next;
    packets[id].code = result.code;
    packets[id].cells = result.cells;
    if (result.code == ADMIT || result.code == ADMIT_PUSHOUT) {
      packets[id].state = P_FLIGHT;
      sim.pipe_fifo[pipe][(sim.pipe_head[pipe] + sim.pipe_count[pipe]++) & 63] = id;
    }
    if (result.code != ADMIT_PUSHOUT) continue;
    sim.pushouts++;
    sim.beyond += result.beyond_decision;
    for (c = 0; c < 8; c++) {
      int queue = result.victim_port * 8 + c;
      struct sim_claim *claim;
      int k;
      if (result.claim[c].taken == 0) continue;
      if (sim.claims >= SIM_CLAIMS - 1) continue;
      claim = &claims[++sim.claims];
      claim->queue = queue;
      claim->seq = sim.commits[queue];
      claim->verdict_cycle = cycle + 2;
      claim->count = result.claim[c].named;
      claim->beyond = result.claim[c].beyond;
      claim->credit = 0;
      claim->next = 0;
      if (sim.track_count[queue] < before[queue]) {
        printf("sim: queue %d tracks %d entries for a window of %d\n", queue, sim.track_count[queue], before[queue]);
        sim.errors++;
      }
      for (k = 0; k < claim->count; k++) {
        int named = sim.track_id[queue][--sim.track_count[queue]];
        claim->named[k] = named;
        packets[named].state = P_NAMED;
        packets[named].in_window = 0;
        packets[named].in_track = 0;
        sim.refilled += packets[named].refilled;
      }
      if (claim->beyond > 0 && !(sim.mutant == BEYOND_KEEPS_TRACK && sim.mutated))
        while (sim.track_count[queue] > 0) {
          int below = sim.track_id[queue][--sim.track_count[queue]];
          packets[below].in_track = 0;
          packets[below].in_window = 0;
        }
      if (sim.claim_tail[queue]) claims[sim.claim_tail[queue]].next = sim.claims;
      else sim.claim_head[queue] = sim.claims;
      sim.claim_tail[queue] = sim.claims;
    }
    /* the packet also carries its verdict */
    packets[id].victim = result.victim_port * 8 + result.victim_class;
    if (sim.mutant == REFILL_IN_CYCLE && sim.mutated)
      for (q = 0; q < 64; q++) sim_load(q, 1);
  }
}

/* a claim's walk over the live list: named packets, then whole packets below */
static void sim_walk(int cycle, int queue) {
  struct sim_claim *claim = &claims[sim.claim_head[queue]];
  int remaining = claim->beyond - claim->credit;
  int named = 0;
  int k;
  if (claim->verdict_cycle >= cycle || sim.evict_count > 200 || sim.busy[queue] != 0) return;
  for (k = sim.list_count[queue] - 1; k >= 0; k--) {
    int id = sim.list[queue][k];
    if (packets[id].seq >= claim->seq || packets[id].walked) continue;
    if (named < claim->count) {
      if (id != claim->named[named]) {
        printf("sim: walk of queue %d finds packet %d, the claim names %d\n", queue, id, claim->named[named]);
        sim.errors++;
      }
      named++;
      packets[id].walked = 1;
      packets[id].covered = packets[id].cells;
      sim.busy[queue]++;
      sim.pending_evict[sim.evict_count] = id;
      sim.pending_covered[sim.evict_count++] = 0;
      continue;
    }
    if (remaining == 0) break;
    packets[id].walked = 1;
    packets[id].covered = remaining < packets[id].cells ? remaining : packets[id].cells;
    remaining -= packets[id].covered;
    sim.busy[queue]++;
    sim.pending_evict[sim.evict_count] = id;
    sim.pending_covered[sim.evict_count++] = 1;
  }
  if (sim.mutant == EXTRA_EVICTION && sim.mutated && remaining == 0 && claim->beyond > 0)
    for (; k >= 0; k--) {
      int id = sim.list[queue][k];
      if (packets[id].walked || packets[id].state != P_QUEUED) continue;
      packets[id].walked = 1;
      packets[id].covered = 0;
      sim.busy[queue]++;
      sim.pending_evict[sim.evict_count] = id;
      sim.pending_covered[sim.evict_count++] = 1;
      break;
    }
  sim.claim_head[queue] = claim->next;
  if (!claim->next) sim.claim_tail[queue] = 0;
}

static void sim_evictions(int cycle) {
  int queue;
  int lane;
  for (queue = 0; queue < 64; queue++)
    if (sim.claim_head[queue] && sim_random(3) == 0) sim_walk(cycle, queue);
  for (lane = 0; lane < 4 && sim.evict_count > 0; lane++) {
    int id = sim.pending_evict[0];
    int beyond = sim.pending_covered[0];
    memmove(&sim.pending_evict[0], &sim.pending_evict[1], sizeof(int) * (size_t)(sim.evict_count - 1));
    memmove(&sim.pending_covered[0], &sim.pending_covered[1], sizeof(int) * (size_t)(sim.evict_count - 1));
    sim.evict_count--;
    sim.evictions++;
    if (sim.mutant == SKIP_EVICTION && sim.mutated && !beyond) {
      sim.mutant = HONEST;
      sim.busy[packets[id].queue]--;
      list_drop(packets[id].queue, id);
      continue;
    }
    sbm_model_evict(cycle, lane, packets[id].queue, packets[id].first_cell, packets[id].cells);
    if (beyond) {
      later_add(cycle + (sim.mutant == SURPLUS_EARLY && sim.mutated ? 0 : 1), LATER_REPORT, id);
    } else {
      sim.busy[packets[id].queue]--;
      list_drop(packets[id].queue, id);
    }
    packets[id].state = P_GONE;
  }
}

static void sim_addresses(int cycle) {
  int pipe;
  for (pipe = 0; pipe < 4; pipe++) {
    int budget = 2;
    if (sim_random(8) == 0) continue;
    while (budget > 0 && sim.pipe_count[pipe] > 0) {
      int id = sim.pipe_fifo[pipe][sim.pipe_head[pipe] & 63];
      struct sim_packet *packet = &packets[id];
      int last;
      if (packet->descriptor_cycle + 4 > cycle) break;
      if (packet->delivered == 0) packet->first_cell = sim.next_cell;
      packet->delivered++;
      last = packet->delivered == packet->cells;
      sbm_model_address(cycle, id, sim.next_cell++, last);
      budget--;
      if (!last) continue;
      later_add(cycle + (sim.mutant == COMMIT_EARLY && sim.mutated ? 0 : 1), LATER_COMMIT, id);
      sim.pipe_head[pipe]++;
      sim.pipe_count[pipe]--;
    }
  }
}

static void sim_dequeue(int cycle, int rate) {
  int port;
  for (port = 0; port < 8; port++) {
    if (sim.start_cycle[port] >= 0 && sim.start_cycle[port] + 1 == cycle) sbm_model_start(cycle, port);
    if (sim.start_cycle[port] >= 0 && sim.start_cycle[port] + 2 == cycle) {
      int id = sim.response[port];
      sbm_model_first_beat(cycle, port, id);
      if (id < 0) {
        sbm_model_beat(cycle, port, -1);
        sim.request[port] = -1;
        sim.start_cycle[port] = -1;
        continue;
      }
    }
    if (sim.start_cycle[port] >= 0 && sim.start_cycle[port] + 2 <= cycle && sim.response[port] >= 0 &&
        sim_random(4) != 0) {
      int id = sim.response[port];
      sbm_model_beat(cycle, port, id);
      later_add(cycle + READ_LATENCY + 1 + (sim.mutant == FREE_LATE && sim.mutated ? 1 : 0), LATER_FREE, 1);
      if (--sim.beats_left[port] == 0) {
        sim.request[port] = -1;
        sim.start_cycle[port] = -1;
        sim.response[port] = -1;
      }
      continue;
    }
    if (sim.request[port] < 0 && (int)sim_random(100) < (sim.hot && port == 0 ? rate / sim.hot : rate)) {
      sim.request[port] = (int)sim_random(3) * (sim_random(2) ? 1 : 3) % 8;
      sim.request_cycle[port] = cycle;
      sim.start_cycle[port] = -1;
      sbm_model_request(cycle, port, sim.request[port]);
    }
  }
}

static int sim_length(void) {
  unsigned pick = sim_random(10);
  if (pick < 5) return 64 + (int)sim_random(65);
  if (pick < 8) return 129 + (int)sim_random(1400);
  if (pick < 9) return 8000 + (int)sim_random(1217);
  return sim_random(50) == 0 ? 0 : 1 + (int)sim_random(9216);
}

static void sim_arrivals(int cycle, int load) {
  int pipe;
  for (pipe = 0; pipe < 4; pipe++) {
    int id;
    int port;
    int cls;
    int length;
    if ((int)sim_random(100) >= load || sim.next_id >= SIM_IDS - 1 || sim.pipe_count[pipe] > 6) continue;
    id = sim.next_id++;
    port = sim_random(3) == 0 ? (int)sim_random(2) : (int)sim_random(8);
    cls = (int)sim_random(3) * 3 % 8;
    length = sim_length();
    /* hot queue 0 of short packets, long arrivals elsewhere */
    if (sim.hot && pipe < 2) {
      port = 0;
      cls = 0;
      length = sim_random(10) < 7 ? 64 + (int)sim_random(65) : 129 + (int)sim_random(1200);
    } else if (sim.hot) {
      port = 2 + (int)sim_random(6);
      length = 4000 + (int)sim_random(5217);
    }
    memset(&packets[id], 0, sizeof packets[id]);
    packets[id].pipe = pipe;
    packets[id].queue = port * 8 + cls;
    packets[id].length = length;
    packets[id].descriptor_cycle = cycle;
    sim.verdict_due[(cycle + 4) & 7][pipe] = id;
    sbm_model_descriptor(cycle, pipe, id, port, cls, packets[id].length);
  }
}

static void sim_verdicts(int cycle) {
  int pipe;
  for (pipe = 0; pipe < 4; pipe++) {
    int id = sim.verdict_due[cycle & 7][pipe];
    if (id <= 0) continue;
    sim.verdict_due[cycle & 7][pipe] = 0;
    if (sim.mutant == VERDICT_LATE && sim.mutated) {
      sim.mutant = HONEST;
      sim.verdict_due[(cycle + 1) & 7][pipe] = id;
      continue;
    }
    sbm_model_verdict(cycle, pipe, id, packets[id].code,
                      packets[id].code == ADMIT_PUSHOUT ? packets[id].victim / 8 : 0,
                      packets[id].code == ADMIT_PUSHOUT ? packets[id].victim % 8 : 0);
  }
}

static void sim_registers(int cycle) {
  int c;
  int q;
  int lag = sim.mutant == LAG_SHORT && sim.mutated ? 3 : 4;
  int delay = sim.mutant == RESV_EARLY && sim.mutated ? 1 : 2;
  for (c = 0; c < 8; c++)
    if (sim.resv_cycle[c] >= 0 && sim.resv_cycle[c] + delay <= cycle) {
      sim.state.resv[c] = sim.resv_pending[c];
      sim.resv_cycle[c] = -1;
    }
  for (q = 0; q < 64; q++) sim.state.queue[q].lag_len = sim.lag_len[(cycle - lag) & 15][q];
  memcpy(sim.state.lag_resv, sim.lag_resv[(cycle - lag) & 15], sizeof sim.state.lag_resv);
  if (sim_random(3000) == 0) {
    c = (int)sim_random(3);
    if (sim.resv_cycle[c] < 0) {
      sim.resv_pending[c] = (int)sim_random(24);
      sim.resv_cycle[c] = cycle;
      sbm_model_set_resv(cycle, c, sim.resv_pending[c]);
    }
  }
  if (!sim.pushout && sim_random(2000) == 0) {
    c = (int)sim_random(8);
    if (sim.resv_cycle[c] < 0) {
      int exponent = (int)sim_random(9) - 4;
      sbm_model_set_alpha(cycle, c, exponent);
      sim.resv_pending[c] = sim.state.resv[c];
      sim.resv_cycle[c] = cycle;
      later_add(cycle + 2, 100 + c, exponent);
    }
  }
}

static void sim_alpha(int cycle) {
  int k;
  for (k = 0; k < sim.later_count; k++)
    if (sim.later[k].cycle == cycle && sim.later[k].kind >= 100) sim.state.alpha[sim.later[k].kind - 100] = sim.later[k].value;
}

static int sim_busy(void) {
  int q;
  int p;
  if (sim.evict_count || sim.later_count) return 1;
  for (q = 0; q < 64; q++)
    if (sim.claim_head[q]) return 1;
  for (p = 0; p < 4; p++)
    if (sim.pipe_count[p]) return 1;
  return 0;
}

static int sim_run(int num_cells, int pushout, int hot, int mutant, unsigned seed, int cycles) {
  int cycle;
  int k;
  int end = 0;
  memset(&sim, 0, sizeof sim);
  sim.num_cells = num_cells;
  sim.pushout = pushout;
  sim.mutant = mutant;
  sim.hot = hot;
  sim.seed = seed;
  sim.next_id = 1;
  sim.state.pushout = pushout;
  sim.state.free_cells = num_cells;
  for (k = 0; k < 8; k++) {
    sim.request[k] = -1;
    sim.start_cycle[k] = -1;
    sim.response[k] = -1;
    sim.resv_cycle[k] = -1;
  }
  sbm_model_init(num_cells, READ_LATENCY, pushout);

  for (cycle = 1; cycle < cycles * 4; cycle++) {
    int draining = cycle > cycles;
    sim.mutated = cycle > cycles / 2;
    if (sim.errors) break;
    if (draining && !sim_busy() && cycle > cycles + 400) {
      end = cycle;
      break;
    }

    /* decision cycle */
    sim_registers(cycle);
    sim_alpha(cycle);
    sim_starts(cycle);
    sim_decide(cycle);

    /* port events */
    sim_verdicts(cycle);
    sim_addresses(cycle);
    sim_dequeue(cycle, draining ? 60 : 15);
    sim_evictions(cycle);
    if (!draining) sim_arrivals(cycle, 55);

    /* what enters S(cycle) */
    sim_later(cycle);
    for (k = 0; k < 64; k++) sim_load(k, 1);
    for (k = 0; k < 64; k++) sim.lag_len[cycle & 15][k] = sim.state.queue[k].len;
    sim.free_history[cycle & 63] = sim.state.free_cells;
    memcpy(sim.lag_resv[cycle & 15], sim.state.resv, sizeof sim.state.resv);

    if (sbm_model_tick(cycle)) {
      sim.errors++;
      if (mutant == HONEST) printf("seed %u: %s\n", seed, sbm_model_error());
    }
    if (sim.errors && mutant != HONEST) break;
  }
  if (!sim.errors && sbm_model_finish(end ? end : cycle)) {
    sim.errors++;
    if (mutant == HONEST) printf("seed %u finish: %s\n", seed, sbm_model_error());
  }
  if (mutant == HONEST && sim.errors == 0 && sbm_model_free() != sim.free_history[sbm_model_cycle() & 63]) {
    printf("seed %u: model free %d, block %d in S(%d)\n", seed, sbm_model_free(),
           sim.free_history[sbm_model_cycle() & 63], sbm_model_cycle());
    sim.errors++;
  }
  return sim.errors;
}

static void test_random_traffic(void) {
  static const int sizes[3] = {256, 1024, 4096};
  int run;
  for (run = 0; run < 10; run++) {
    char name[96];
    int cells = sizes[run % 3];
    int pushout = run < 4 || run >= 6;
    int hot = run >= 9 ? 1 : run >= 6 ? 4 : 0;
    int errors_seen = sim_run(cells, pushout, hot, HONEST, 7u + (unsigned)run, 30000);
    snprintf(name, sizeof name, "random %s%s %d cells seed %d: no error", pushout ? "PO" : "DT", hot ? " hot" : "",
             cells, 7 + run);
    expect_value(errors_seen, 0, name);
    if (pushout) {
      printf("random PO%s %d cells: %d push-outs, %d beyond-window, %d inversions, %d evictions, %d starts\n",
             hot ? " hot" : "", cells, sbm_model_count(SBM_COUNT_PUSHOUT_VERDICTS), sbm_model_count(SBM_COUNT_BEYOND_DECISIONS),
             sbm_model_count(SBM_COUNT_INVERSIONS), sbm_model_count(SBM_COUNT_EVICTIONS),
             sbm_model_count(SBM_COUNT_STARTS));
      printf("  starts held by a region: %d\n", sim.blocked);
      expect(sbm_model_count(SBM_COUNT_PUSHOUT_VERDICTS) > 100, "random traffic pushes out");
      if (cells > 256) expect(sbm_model_count(SBM_COUNT_BEYOND_DECISIONS) > 0, "random traffic goes beyond the window");
      expect_value(sbm_model_count(SBM_COUNT_EVICTIONS), sim.evictions, "every eviction matched");
      expect_value(sbm_model_count(SBM_COUNT_REFILLED_CLAIMS), sim.refilled, "refilled claims counted");
      printf("  refilled claims: %d\n", sbm_model_count(SBM_COUNT_REFILLED_CLAIMS));
    } else {
      expect(sbm_model_count(SBM_COUNT_VERDICTS) > 1000, "random DT traffic decided");
    }
    expect(sbm_model_count(SBM_COUNT_STARTS) > 100, "random traffic starts packets");
    expect_value(sbm_model_count(SBM_COUNT_PENDING_EVICTIONS), 0, "no expected eviction left");
  }
}

static void test_random_mutants(void) {
  static const char *names[MUTANTS] = {"",
                                       "verdict late",
                                       "commit visible a cycle early",
                                       "free a cycle late",
                                       "straddler surplus in S(e)",
                                       "start inside the region",
                                       "U from S(X-3)",
                                       "named eviction missing",
                                       "extra eviction below the region",
                                       "window of 15",
                                       "RESV from w + 1",
                                       "window never refilled",
                                       "window refilled within the cycle",
                                       "beyond claim keeps tracked entries"};
  int mutant;
  for (mutant = VERDICT_LATE; mutant < MUTANTS; mutant++) {
    char name[96];
    int cells = mutant == RESV_EARLY ? 256 : 1024;
    int hot = mutant >= SURPLUS_EARLY && mutant != RESV_EARLY ? 4 : 0;
    unsigned seed = 99u;
    /*
      A start inside a region takes cells that a claim not yet walked holds,
      so the block's own counts break before the model sees the start. The
      directed straddler and beyond cases reject such starts instead.
    */
    if (mutant == START_IGNORES_REGION) continue;
    /*
      Two arrivals must empty one window within a cycle, which needs a single
      hot queue. A refill within the cycle changes a verdict only where the
      refilled packets differ from the cells claimed beyond the window, which
      seed 102 reaches.
    */
    if (mutant == REFILL_IN_CYCLE) {
      cells = 4096;
      hot = 1;
      seed = 102u;
    }
    snprintf(name, sizeof name, "mutant caught: %s", names[mutant]);
    expect(sim_run(cells, 1, hot, mutant, seed, 30000) > 0, name);
  }
}

int main(void) {
  test_decide();
  test_surplus_reuse(0);
  test_surplus_reuse(1);
  test_equal_ports(0);
  test_equal_ports(1);
  test_start_claim(0);
  test_start_claim(1);
  test_start_claim(-1);
  test_beyond(0);
  test_beyond(1);
  test_beyond(2);
  test_straddler_blocks(0);
  test_straddler_blocks(1);
  test_region_limit();
  test_latency();
  test_commit_timing(0);
  test_commit_timing(1);
  test_free_and_resv();
  test_eviction_checks();
  test_eviction_deadline();
  test_start_checks();
  test_held_requests(0);
  test_held_requests(1);
  test_held_requests(2);
  test_held_requests(3);
  test_held_requests(4);
  test_late_first_beat(0);
  test_late_first_beat(1);
  test_dt();
  test_reset();
  test_track_refill(0);
  test_track_refill(1);
  test_track_refill(2);
  test_track_same_cycle(0);
  test_track_same_cycle(1);
  test_track_beyond(0);
  test_track_beyond(1);
  test_track_start(0);
  test_track_start(1);
  test_track_reset();
  test_random_traffic();
  test_random_mutants();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
