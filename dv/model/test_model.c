#include "sbm_model.h"

#include <stdio.h>
#include <string.h>

#define ADMIT 0
#define ADMIT_PUSHOUT 1
#define DROP_POLICY 2
#define DROP_THRESHOLD 3
#define DROP_MALFORMED 4

static int passed;
static int failed;
static int now;
static int next_id;

static void expect(int condition, const char *name) {
  if (condition) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s (last model message: %s)\n", name, sbm_model_error());
}

static void expect_value(int seen, int wanted, const char *name) {
  if (seen == wanted) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s: %d, expected %d\n", name, seen, wanted);
}

static void tick(int cycles) {
  while (cycles-- > 0) sbm_model_tick(++now);
}

/* every staleness window has passed */
/* past every staleness window of the specification */
static void settle(void) { tick(2048 + 256 + 64); }

/* requests are tracked from here on, and none is pending */
static void track_requests(void) {
  int ok = sbm_model_request(now, 7, 7) == 0 && sbm_model_empty(now, 63) == 0;
  expect(ok, "request tracking");
}

static void start_untracked(int num_cells, int pushout) {
  sbm_model_init(num_cells, 4, pushout);
  sbm_model_reset();
  now = 100;
  next_id = 1;
  tick(1);
}

static void start(int num_cells, int pushout) {
  start_untracked(num_cells, pushout);
  track_requests();
}

static int verdict(int pipe, int port, int cls, int length, int code, int victim_port,
                   int victim_class) {
  return sbm_model_verdict(now, pipe, next_id++, port, cls, length, code, victim_port,
                           victim_class);
}

/* an admitted and committed packet of the given cells */
static int put(int port, int cls, int cells) {
  int id = next_id;
  int ok = verdict(0, port, cls, cells * 128, ADMIT, 0, 0) == 0;
  ok = ok && sbm_model_commit(now, id) == 0;
  expect(ok, "setup admit and commit");
  tick(1);
  return id;
}

static int invariant_holds(int num_cells) {
  return sbm_model_count(SBM_COUNT_FREE_CELLS) + sbm_model_count(SBM_COUNT_EXACT_ADMITTED_CELLS) -
             sbm_model_count(SBM_COUNT_CLAIMS) ==
         num_cells;
}

static void test_plain_admit(void) {
  start(256, 1);
  expect(verdict(0, 0, 0, 1000, ADMIT, 0, 0) == 0, "plain admit accepted");
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 248, "free count after admit");
  expect_value(sbm_model_queue_len(0), 8, "queue length after admit");
  expect(verdict(1, 0, 0, 1000, DROP_POLICY, 0, 0) != 0, "policy drop on a free buffer rejected");
  expect(verdict(2, 0, 0, 1000, ADMIT_PUSHOUT, 1, 0) != 0, "push-out on a free buffer rejected");
  expect(verdict(3, 0, 0, 1000, ADMIT, 2, 0) != 0, "victim fields with admit rejected");
  expect(invariant_holds(256), "invariant after admits");
}

/* ports 2, 1 and 3 hold 144, 72 and 40 cells, the buffer is full */
static int fill_three_ports(void) {
  int tail;
  put(2, 0, 72);
  tail = put(2, 0, 72);
  put(1, 0, 72);
  put(3, 0, 40);
  settle();
  return tail;
}

static void test_longest_port(void) {
  int tail;
  start(256, 1);
  tail = fill_three_ports();
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 0, "buffer full");
  expect(verdict(0, 0, 3, 1280, ADMIT, 0, 0) != 0, "over-admission rejected");

  start(256, 1);
  fill_three_ports();
  expect(verdict(0, 0, 3, 1280, DROP_POLICY, 0, 0) != 0, "drop with offers rejected");

  start(256, 1);
  fill_three_ports();
  expect(verdict(0, 0, 3, 1280, ADMIT_PUSHOUT, 1, 0) != 0, "shorter victim port rejected");

  start(256, 1);
  tail = fill_three_ports();
  expect(verdict(0, 0, 3, 1280, ADMIT_PUSHOUT, 2, 0) == 0, "push-out from the longest port");
  expect_value(sbm_model_claim(16), 10, "claim on queue 16");
  expect_value(sbm_model_queue_len(16), 134, "victim length falls by the take");
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 0, "free count falls by vis 0");
  expect(invariant_holds(256), "invariant after claim");

  tick(3);
  expect(sbm_model_evict(now, tail, 16, 72) == 0, "eviction of the tail packet");
  expect_value(sbm_model_claim(16), 0, "claim covered");
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 62, "surplus returns to free");
  expect_value(sbm_model_queue_len(16), 72, "surplus leaves the victim");
  expect_value(sbm_model_count(SBM_COUNT_INVERSIONS), 0, "no inversion");
  expect(invariant_holds(256), "invariant after eviction");

  start(256, 1);
  fill_three_ports();
  expect(verdict(0, 0, 3, 1280, ADMIT_PUSHOUT, 2, 0) == 0, "push-out before head eviction");
  tick(3);
  expect(sbm_model_evict(now, 1, 16, 72) != 0, "eviction of the head packet rejected");
}

static void test_tie(void) {
  int port;
  start(256, 1);
  for (port = 1; port <= 4; port++) put(port, 0, 64);
  settle();
  expect(verdict(0, 5, 0, 1024, ADMIT_PUSHOUT, 2, 0) != 0, "tie to a higher index rejected");

  start(256, 1);
  for (port = 1; port <= 4; port++) put(port, 0, 64);
  settle();
  expect(verdict(0, 5, 0, 1024, ADMIT_PUSHOUT, 1, 0) == 0, "tie goes to the lower index");
  expect_value(sbm_model_claim(8), 8, "claim on port 1");
  expect_value(sbm_model_count(SBM_COUNT_PORT_DEVIATIONS), 0, "no port deviation");
}

/* port 0 holds 100 cells of class 0, port 1 holds 110, port 2 holds 46 */
static void fill_own_port(void) {
  put(0, 0, 72);
  put(0, 0, 28);
  put(1, 0, 72);
  put(1, 0, 38);
  put(2, 0, 46);
  settle();
}

static void test_own_port(void) {
  start(256, 1);
  fill_own_port();
  expect(verdict(0, 0, 3, 2560, ADMIT_PUSHOUT, 1, 0) != 0,
         "victim port without the arrival's cells rejected");

  start(256, 1);
  fill_own_port();
  expect(verdict(0, 0, 3, 2560, ADMIT_PUSHOUT, 0, 0) == 0, "arrival counted on its own port");
  expect_value(sbm_model_claim(0), 20, "claim on the own port, class 0");

  start(256, 1);
  fill_own_port();
  expect(verdict(0, 0, 0, 2560, DROP_POLICY, 0, 0) == 0, "own-port rule drop");
  expect_value(sbm_model_count(SBM_COUNT_VERDICT_DEVIATIONS), 0, "drop is the exact decision");

  start(256, 1);
  fill_own_port();
  expect(verdict(0, 0, 0, 2560, ADMIT_PUSHOUT, 0, 0) != 0, "own-port class violation rejected");

  start(256, 1);
  fill_own_port();
  expect(verdict(0, 0, 2, 2560, ADMIT_PUSHOUT, 0, 2) != 0, "own-port equal class rejected");
}

/* port 2 holds 4 cells of class 0 and 144 of class 1 */
static int fill_two_classes(int *small) {
  int tail;
  *small = put(2, 0, 4);
  put(2, 1, 72);
  tail = put(2, 1, 72);
  put(1, 0, 72);
  put(3, 0, 36);
  settle();
  return tail;
}

static void test_class_order(void) {
  int small;
  int tail;
  start(256, 1);
  fill_two_classes(&small);
  expect(verdict(0, 0, 7, 1280, ADMIT_PUSHOUT, 2, 1) != 0, "class above an offering class rejected");

  start(256, 1);
  tail = fill_two_classes(&small);
  expect(verdict(0, 0, 7, 1280, ADMIT_PUSHOUT, 2, 0) == 0, "classes drained from 0 upward");
  expect_value(sbm_model_claim(16), 4, "class 0 gives all it has");
  expect_value(sbm_model_claim(17), 6, "class 1 gives the rest");
  tick(2);
  expect(sbm_model_evict(now, small, 16, 4) == 0, "class 0 eviction");
  expect(sbm_model_evict(now, tail, 17, 72) == 0, "class 1 eviction");
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 66, "surplus of the class 1 eviction");
  expect_value(sbm_model_count(SBM_COUNT_CLAIMS), 0, "claims covered");
  expect(invariant_holds(256), "invariant after two evictions");
}

static void test_two_class_take(void) {
  start(256, 1);
  put(2, 0, 40);
  put(2, 1, 72);
  put(2, 1, 72);
  put(1, 0, 72);
  settle();
  expect(verdict(0, 0, 5, 9216, ADMIT_PUSHOUT, 2, 0) == 0, "9216-byte arrival pushes out");
  expect_value(sbm_model_claim(16), 40, "first class take");
  expect_value(sbm_model_claim(17), 32, "second class take");
  expect_value(sbm_model_queue_len(5), 72, "arrival length");
  expect(invariant_holds(256), "invariant after two-class take");
}

/* 100 cells free */
static void fill_hundred_free(void) {
  put(1, 0, 72);
  put(1, 0, 72);
  put(2, 0, 12);
  settle();
}

static void test_same_cycle(void) {
  start(256, 1);
  fill_hundred_free();
  expect(verdict(0, 3, 0, 3840, ADMIT, 0, 0) == 0, "pipe 0 admit");
  expect(verdict(1, 3, 0, 3840, ADMIT, 0, 0) == 0, "pipe 1 admit");
  expect(verdict(2, 3, 0, 3840, ADMIT, 0, 0) == 0, "pipe 2 admit");
  expect(verdict(3, 3, 0, 3840, ADMIT, 0, 0) != 0, "pipe 3 admit rejected after three");

  start(256, 1);
  fill_hundred_free();
  verdict(0, 3, 0, 3840, ADMIT, 0, 0);
  verdict(1, 3, 0, 3840, ADMIT, 0, 0);
  verdict(2, 3, 0, 3840, ADMIT, 0, 0);
  expect(verdict(3, 3, 0, 3840, ADMIT_PUSHOUT, 1, 0) == 0, "pipe 3 sees pipes 0 to 2");
  expect_value(sbm_model_claim(8), 20, "pipe 3 deficit");
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 0, "free count after four arrivals");
}

/* reservation 64 for class 0, seven other class 0 queues at 64, F = 64 */
static void fill_reservation(void) {
  int port;
  int k;
  sbm_model_set_resv(0, 64);
  for (port = 1; port < 8; port++) put(port, 0, 64);
  for (k = 0; k < 7; k++) put(1, 1, 72);
  put(1, 1, 8);
  settle();
}

static void test_reservation_clamp(void) {
  int k;
  start(1024, 1);
  fill_reservation();
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 64, "free count 64");
  expect(verdict(0, 0, 0, 9216, ADMIT, 0, 0) != 0, "72 cells not admitted into 64 reserved");

  start(1024, 1);
  fill_reservation();
  expect(verdict(0, 0, 0, 9216, ADMIT_PUSHOUT, 1, 0) != 0, "reserved class 0 offers nothing");

  start(1024, 1);
  fill_reservation();
  expect(verdict(0, 0, 0, 9216, ADMIT_PUSHOUT, 1, 1) == 0, "deficit 8 from class 1");
  expect_value(sbm_model_claim(9), 8, "claim of the deficit");
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 0, "free count falls by vis");

  start(1024, 1);
  fill_reservation();
  expect(verdict(0, 0, 0, 8192, ADMIT, 0, 0) == 0, "64 cells admitted");

  start(1024, 1);
  sbm_model_set_resv(0, 64);
  for (k = 0; k < 6; k++) put(1, 1, 72);
  put(1, 1, 42);
  settle();
  expect(verdict(0, 0, 1, 9216, ADMIT, 0, 0) != 0, "held-back reservations hide free cells");

  start(1024, 1);
  sbm_model_set_resv(0, 64);
  for (k = 0; k < 6; k++) put(1, 1, 72);
  put(1, 1, 42);
  settle();
  expect(verdict(0, 0, 1, 38 * 128, ADMIT, 0, 0) == 0, "visible free cells admitted");
}

/* class 0 reserves 8, queue 16 holds 100 cells, vis is 2 */
static void fill_overshoot(void) {
  sbm_model_set_resv(0, 8);
  put(2, 0, 72);
  put(2, 0, 28);
  put(1, 1, 72);
  put(1, 1, 26);
  settle();
}

static void test_overshoot(void) {
  start(256, 1);
  fill_overshoot();
  expect(verdict(0, 0, 1, 22 * 128, ADMIT_PUSHOUT, 2, 0) == 0, "offer 21 covers deficit 20");
  expect_value(sbm_model_claim(16), 20, "claim within the overshoot offer");
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 56, "free count falls by vis 2");

  start(256, 1);
  fill_overshoot();
  expect(verdict(0, 0, 1, 24 * 128, DROP_POLICY, 0, 0) == 0, "deficit 22 above offer 21 drops");

  start(256, 1);
  fill_overshoot();
  expect(verdict(0, 0, 1, 24 * 128, ADMIT_PUSHOUT, 2, 0) != 0, "push-out past the overshoot rejected");
}

static void test_surplus(void) {
  int tail;
  start(256, 1);
  tail = fill_three_ports();
  expect(verdict(0, 0, 3, 100, ADMIT_PUSHOUT, 2, 0) == 0, "one-cell claim");
  tick(5);
  expect(sbm_model_evict(now, tail, 16, 72) == 0, "72-cell eviction for one cell");
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 71, "surplus 71");
  expect_value(sbm_model_queue_len(16), 72, "queue keeps one packet");
  expect(invariant_holds(256), "invariant after surplus");
  tick(5);
  expect(sbm_model_evict(now, 1, 16, 72) == 0, "eviction may come before its verdict");
  tick(10);
  expect(sbm_model_empty(now, 63) != 0, "eviction without claim rejected");
}

/* queue 16 holds one packet of 30 cells, queue 17 two of 72 */
static int fill_one_packet(int *tail) {
  int single = put(2, 0, 30);
  put(2, 1, 72);
  *tail = put(2, 1, 72);
  put(1, 0, 72);
  put(3, 0, 10);
  settle();
  return single;
}

static void test_start_before_claim(void) {
  int single;
  int tail;
  start(256, 1);
  single = fill_one_packet(&tail);
  expect(sbm_model_request(now, 2, 0) == 0, "dequeue request");
  tick(1);
  expect(verdict(0, 0, 7, 1280, ADMIT_PUSHOUT, 2, 1) == 0, "start wins, claim moves to class 1");
  expect_value(sbm_model_count(SBM_COUNT_VERDICT_DEVIATIONS), 0, "code is the exact decision");
  tick(2);
  expect(sbm_model_start(now, single) == 0, "start of the one-packet queue");
  expect_value(sbm_model_claim(16), 0, "no claim on the started queue");
  expect_value(sbm_model_claim(17), 10, "claim on class 1");
  expect_value(sbm_model_queue_len(16), 0, "started queue empty");
  expect(sbm_model_evict(now, tail, 17, 72) == 0, "class 1 eviction");
  expect_value(sbm_model_count(SBM_COUNT_INVERSIONS), 1, "class 1 is an inversion at the verdict");

  start(256, 1);
  fill_one_packet(&tail);
  expect(verdict(0, 0, 7, 1280, ADMIT_PUSHOUT, 2, 1) != 0, "class 1 without a pending start rejected");
}

/* a full buffer of 256 cells whose last 20 or 37 cells are freed just now */
static void free_recently(int port, int cells) {
  int id = put(port, 0, cells);
  settle();
  expect(sbm_model_request(now, port, 0) == 0 && sbm_model_start(now, id) == 0, "recent start");
  tick(4);
  expect(sbm_model_free(now, cells) == 0, "recent free");
  tick(1);
}

/* the block's deficit may be larger than the model's, and its rest is evicted late */
static void test_late_split(void) {
  int older;
  int newer;
  int small;
  start(256, 1);
  small = put(1, 0, 10);
  older = put(1, 1, 18);
  newer = put(1, 1, 64);
  put(2, 0, 72);
  put(3, 0, 72);
  free_recently(4, 20);
  expect(verdict(0, 1, 6, 9216, ADMIT_PUSHOUT, 1, 0) == 0, "push-out over classes 0 and 1");
  tick(5);
  expect(sbm_model_evict(now, small, 8, 10) == 0, "class 0 eviction");
  expect(sbm_model_evict(now, newer, 9, 64) == 0, "class 1 tail eviction");
  tick(600);
  expect(sbm_model_evict(now, older, 9, 18) == 0, "rest of the split evicted late");
  settle();
  newer = put(1, 1, 5);
  settle();
  expect(sbm_model_evict(now, newer, 9, 5) == 0, "eviction taken as an orphan");
  tick(10);
  expect(sbm_model_empty(now, 63) != 0, "eviction after the split is served rejected");
}

/* the named class holds at least one cell of the claim */
static void test_named_class_stays(void) {
  int small;
  int large;
  start(256, 1);
  small = put(1, 0, 3);
  large = put(1, 7, 72);
  put(2, 0, 72);
  put(3, 0, 72);
  free_recently(4, 37);
  expect(verdict(0, 0, 0, 384, ADMIT_PUSHOUT, 1, 0) == 0, "small push-out naming class 0");
  tick(2);
  expect(sbm_model_evict(now, large, 15, 72) == 0, "class 7 eviction drawn from the uncertainty");
  tick(10);
  expect(sbm_model_claim(8) >= 1, "named class keeps its claim");
  expect(sbm_model_evict(now, small, 8, 3) == 0, "class 0 eviction");
}

static void test_threshold(void) {
  int k;
  start(1024, 0);
  sbm_model_set_alpha(0, -4);
  settle();
  expect(verdict(0, 0, 0, 8192, DROP_THRESHOLD, 0, 0) != 0, "fitting arrival drop rejected");

  start(1024, 0);
  sbm_model_set_alpha(0, -4);
  settle();
  put(0, 0, 64);
  expect(verdict(0, 0, 0, 128, ADMIT, 0, 0) != 0, "65 cells above 960 >> 4 rejected");

  start(1024, 0);
  sbm_model_set_alpha(0, -4);
  settle();
  put(0, 0, 64);
  expect(verdict(0, 0, 0, 128, DROP_THRESHOLD, 0, 0) == 0, "alpha 2^-4 drops");
  expect(verdict(0, 1, 0, 7680, ADMIT, 0, 0) == 0, "another queue still fits 960 >> 4");
  expect(verdict(0, 1, 0, 128, ADMIT_PUSHOUT, 0, 0) != 0, "push-out code in the drop-tail build");

  start(1024, 0);
  sbm_model_set_alpha(1, 4);
  settle();
  for (k = 0; k < 13; k++) put(1, 1, 72);
  settle();
  expect(verdict(0, 1, 1, 9216, DROP_THRESHOLD, 0, 0) != 0, "alpha 2^4 admits 1008 of 88 free");

  start(1024, 0);
  sbm_model_set_alpha(1, 4);
  settle();
  for (k = 0; k < 13; k++) put(1, 1, 72);
  settle();
  expect(verdict(0, 1, 1, 9216, ADMIT, 0, 0) == 0, "alpha 2^4 admit");
  expect(verdict(0, 1, 1, 9216, DROP_THRESHOLD, 0, 0) == 0, "full buffer drops");
  expect(verdict(0, 1, 1, 9216, ADMIT, 0, 0) != 0, "full buffer admit rejected");
  expect(sbm_model_evict(now, 1, 9, 72) != 0, "eviction in the drop-tail build rejected");
}

static void test_malformed(void) {
  start(256, 1);
  expect(verdict(0, 0, 0, 0, ADMIT, 0, 0) != 0, "length 0 admitted rejected");
  expect(verdict(0, 0, 0, 9217, DROP_POLICY, 0, 0) != 0, "length 9217 policy drop rejected");
  expect(verdict(0, 0, 0, 9216, DROP_MALFORMED, 0, 0) != 0, "length 9216 malformed rejected");
  expect(verdict(0, 0, 0, 1, DROP_MALFORMED, 0, 0) != 0, "length 1 malformed rejected");
  expect(verdict(0, 0, 0, 0, DROP_MALFORMED, 0, 0) == 0, "length 0 malformed");
  expect(verdict(0, 0, 0, 16383, DROP_MALFORMED, 0, 0) == 0, "length 16383 malformed");
  expect(verdict(0, 0, 0, 9216, ADMIT, 0, 0) == 0, "length 9216 admitted");
  expect_value(sbm_model_queue_len(0), 72, "9216 bytes take 72 cells");
  expect(verdict(0, 0, 0, 100, 5, 0, 0) != 0, "unknown code rejected");
}

/* port 2 holds 72 cells of class 0 and a 40-cell class 1 packet committed just now */
static int fill_recent_commit(void) {
  int id;
  start(256, 1);
  put(2, 0, 72);
  put(1, 0, 72);
  put(3, 0, 72);
  settle();
  id = next_id;
  expect(verdict(0, 2, 1, 40 * 128, ADMIT, 0, 0) == 0, "admit of the last 40 cells");
  tick(20);
  expect(sbm_model_commit(now, id) == 0, "commit");
  tick(1);
  return id;
}

/* frees and commits count in the block within their windows */
static void test_windows(void) {
  int tail;
  int id;
  start(256, 1);
  tail = fill_three_ports();
  expect(verdict(0, 0, 3, 1280, ADMIT_PUSHOUT, 2, 0) == 0, "push-out on a full buffer");
  tick(2);
  expect(sbm_model_evict(now, tail, 16, 72) == 0, "eviction");
  tick(10);
  expect(verdict(0, 0, 3, 1280, ADMIT, 0, 0) == 0, "admit with the surplus counted");
  expect(verdict(0, 5, 0, 20 * 128, DROP_POLICY, 0, 0) != 0, "drop with offers rejected");
  expect(verdict(0, 5, 0, 20 * 128, ADMIT_PUSHOUT, 2, 0) == 0, "push-out with the surplus held back");
  tick(300);
  expect(verdict(0, 5, 0, 20 * 128, ADMIT_PUSHOUT, 2, 0) != 0, "push-out after the surplus window rejected");

  id = fill_recent_commit();
  expect(verdict(0, 0, 7, 72 * 128, ADMIT_PUSHOUT, 2, 1) != 0, "class 1 while class 0 offers rejected");

  id = fill_recent_commit();
  expect(verdict(0, 0, 7, 9 * 128, ADMIT_PUSHOUT, 1, 0) != 0, "port 1 while port 2 is longer rejected");

  id = fill_recent_commit();
  expect(verdict(0, 0, 7, 72 * 128, ADMIT_PUSHOUT, 2, 0) == 0, "push-out over two classes");
  expect_value(sbm_model_claim(16), 72, "class 0 covers the deficit");
  tick(200);
  expect(sbm_model_commit(now, id) != 0, "second commit rejected");
  expect(sbm_model_start(now, 999) != 0, "start of an unknown packet rejected");
}

static void test_commit_window(void) {
  int id;
  start(256, 1);
  put(1, 0, 60);
  put(3, 0, 60);
  settle();
  id = next_id;
  expect(verdict(0, 2, 0, 72 * 128, ADMIT, 0, 0) == 0, "admit of 72 cells");
  put(4, 0, 64);
  tick(10);
  expect(sbm_model_commit(now, id) == 0, "late commit");
  tick(2);
  expect(verdict(0, 0, 7, 10 * 128, DROP_POLICY, 0, 0) == 0, "drop while the commit may be unseen");
  tick(2048 + 64);
  expect(verdict(0, 0, 7, 10 * 128, DROP_POLICY, 0, 0) != 0, "drop after the commit window rejected");
}

static void test_dequeue(void) {
  int first;
  int second;
  start(256, 1);
  first = put(4, 2, 10);
  second = put(4, 2, 20);
  settle();
  expect(sbm_model_request(now, 4, 2) == 0, "request");
  expect(sbm_model_start(now, second) != 0, "start out of commit order rejected");

  start(256, 1);
  first = put(4, 2, 10);
  second = put(4, 2, 20);
  settle();
  expect(sbm_model_empty(now, 34) == 0, "empty response may come before its verdict");
  tick(10);
  expect(sbm_model_empty(now, 35) != 0, "empty response with a startable head rejected");
  expect(sbm_model_empty(now, 35) == 0, "empty response for an empty queue");
  expect(sbm_model_start(now, first) == 0, "start of the head");
  expect(sbm_model_start(now, second) == 0, "start of the next");
  tick(4);
  expect(sbm_model_free(now, 10) == 0, "free of the first packet");
  expect(sbm_model_free(now, 21) != 0, "free of more cells than being read rejected");
  expect(sbm_model_free(now, 20) == 0, "free of the second packet");
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 256, "all cells free");
  expect_value(sbm_model_count(SBM_COUNT_EXACT_ADMITTED_CELLS), 0, "nothing admitted");

  /* the empty beat was offered before the commit window of the head had passed */
  start(256, 1);
  put(5, 3, 10);
  tick(2048 + 256 + 64);
  expect(sbm_model_empty_offered(now, 43, now - 30) == 0, "empty offered inside the window");
  expect(sbm_model_empty_offered(now, 43, now) == 0, "empty offered after the window held");
  tick(10);
  expect(sbm_model_empty(now, 50) != 0, "empty offered after the window rejected");
}

static void test_reinit(void) {
  start(256, 1);
  put(0, 0, 72);
  sbm_model_init(512, 4, 1);
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 512, "second init");
  expect_value(sbm_model_count(SBM_COUNT_VERDICTS), 0, "second init clears counts");
  put(0, 0, 72);
  sbm_model_reset();
  expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), 512, "reset");
  expect_value(sbm_model_queue_len(0), 0, "reset empties queues");
  expect(sbm_model_commit(now, 1) != 0, "packet forgotten at reset");
}

/* random traffic from a block that follows the policy on its own lagging state */

#define SIM_PACKETS 200000
#define SIM_EVENTS 65536
#define SIM_LIST 4096

enum { SHOW_FREE, SHOW_EVICT, SHOW_DEQUEUE, SHOW_VERDICT, SHOW_COMMIT, BLOCK_FREE, BLOCK_COMMIT };

enum { HONEST, OVER_ADMIT, NO_OWN_COUNT, OWN_PORT, CLASS_DOWN, NO_MALFORMED, DT_SHIFT };

struct sim_event {
  int cycle;
  int kind;
  int a;
  int b;
};

struct sim_packet {
  int pipe;
  int port;
  int cls;
  int length;
  int cells;
  int code;
  int victim_port;
  int victim_class;
};

static struct {
  int num_cells;
  int pushout;
  int mutant;
  unsigned seed;
  int free_cells;
  int stored[64];
  int committed[64];
  int claim[64];
  int resv[8];
  int alpha[8];
  int list[64][SIM_LIST];
  int list_head[64];
  int list_count[64];
  int last_commit[64];
  int request[8];
  int busy_until[8];
  struct sim_event events[SIM_EVENTS];
  int event_count;
  struct sim_packet packets[SIM_PACKETS];
  int next_packet;
  int errors;
  int pushouts;
  int evictions;
} sim;

static int sim_random(int range) {
  sim.seed = sim.seed * 1103515245u + 12345u;
  return (int)((sim.seed >> 8) % (unsigned)range);
}

static void sim_schedule(int cycle, int kind, int a, int b) {
  if (sim.event_count == SIM_EVENTS) {
    printf("simulation event list full\n");
    return;
  }
  sim.events[sim.event_count].cycle = cycle;
  sim.events[sim.event_count].kind = kind;
  sim.events[sim.event_count].a = a;
  sim.events[sim.event_count].b = b;
  sim.event_count++;
}

static int sim_len(int q) { return sim.stored[q] - sim.claim[q]; }

static int sim_elig(int q) {
  int elig = sim.committed[q] - sim.claim[q];
  return elig < 0 ? 0 : (elig > sim_len(q) ? sim_len(q) : elig);
}

static int sim_offer(int q) {
  int r = sim.resv[q % 8];
  int limit = sim_len(q) - r - 71;
  if (r == 0) return sim_elig(q);
  return limit < 0 ? 0 : (sim_elig(q) < limit ? sim_elig(q) : limit);
}

static int sim_decide(struct sim_packet *packet) {
  int n = packet->cells;
  int a = packet->port * 8 + packet->cls;
  int held = 0;
  int vis;
  int best = -1;
  int best_len = -1;
  int allowed;
  int total = 0;
  int rest;
  int q;
  int p;
  int c;

  packet->victim_port = 0;
  packet->victim_class = 0;
  if (packet->length == 0 || packet->length > 9216)
    return sim.mutant == NO_MALFORMED && packet->length > 9216 ? DROP_POLICY : DROP_MALFORMED;

  for (q = 0; q < 64; q++)
    if (q != a && sim.resv[q % 8] > sim_len(q)) held += sim.resv[q % 8] - sim_len(q);
  vis = sim.free_cells - held;
  vis = vis < 0 ? 0 : (vis > sim.free_cells ? sim.free_cells : vis);

  if (!sim.pushout) {
    int k = sim.alpha[packet->cls];
    int limit;
    if (sim.mutant == DT_SHIFT) k = -k;
    limit = k >= 0 ? sim.free_cells << k : sim.free_cells >> -k;
    if (vis >= n && (sim_len(a) + n <= sim.resv[packet->cls] || sim_len(a) + n <= limit)) {
      sim.free_cells -= n;
      sim.stored[a] += n;
      return ADMIT;
    }
    return DROP_THRESHOLD;
  }

  if (vis >= n || (sim.mutant == OVER_ADMIT && vis + 1 >= n && vis > 0)) {
    sim.free_cells -= n;
    sim.stored[a] += n;
    return ADMIT;
  }

  for (p = 0; p < 8; p++) {
    int len = (p == packet->port && sim.mutant != NO_OWN_COUNT) ? n : 0;
    for (c = 0; c < 8; c++) len += sim_len(p * 8 + c);
    if (len > best_len) {
      best = p;
      best_len = len;
    }
  }
  allowed = best != packet->port ? 0xff : (1 << packet->cls) - 1;
  if (sim.mutant == OWN_PORT && best == packet->port) allowed = (2 << packet->cls) - 1;
  for (c = 0; c < 8; c++)
    if (allowed >> c & 1) total += sim_offer(best * 8 + c);
  if (total < n - vis) return DROP_POLICY;

  rest = n - vis;
  packet->victim_class = -1;
  for (c = 0; c < 8 && rest > 0; c++) {
    int cls = sim.mutant == CLASS_DOWN ? 7 - c : c;
    int q2 = best * 8 + cls;
    int take;
    if (!(allowed >> cls & 1)) continue;
    take = sim_offer(q2) < rest ? sim_offer(q2) : rest;
    if (take <= 0) continue;
    if (packet->victim_class < 0) packet->victim_class = cls;
    if (sim.mutant == CLASS_DOWN && cls < packet->victim_class) packet->victim_class = cls;
    sim.claim[q2] += take;
    rest -= take;
  }
  packet->victim_port = best;
  sim.free_cells -= vis;
  sim.stored[a] += n;
  sim.pushouts++;
  return ADMIT_PUSHOUT;
}

static int sim_result(int result) {
  if (result != 0) {
    if (sim.errors == 0 && sim.mutant == HONEST) printf("model error: %s\n", sbm_model_error());
    sim.errors++;
  }
  return result;
}

static void sim_evictions(int cycle) {
  int lanes = 0;
  int start_queue = sim_random(64);
  int k;
  for (k = 0; k < 64 && lanes < 4; k++) {
    int q = (start_queue + k) % 64;
    int id;
    int cells;
    int use;
    if (sim.claim[q] == 0 || sim.list_count[q] == 0) continue;
    sim.list_count[q]--;
    id = sim.list[q][(sim.list_head[q] + sim.list_count[q]) % SIM_LIST];
    cells = sim.packets[id].cells;
    use = cells < sim.claim[q] ? cells : sim.claim[q];
    sim.claim[q] -= use;
    sim.stored[q] -= cells;
    sim.committed[q] -= cells;
    if (cells > use) sim_schedule(cycle + 1 + sim_random(200), BLOCK_FREE, cells - use, 0);
    sim_schedule(cycle, SHOW_EVICT, id, q);
    sim.evictions++;
    lanes++;
  }
}

static void sim_dequeue(int cycle) {
  int p;
  for (p = 0; p < 8; p++) {
    int q;
    int beat = cycle + sim_random(16);
    if (sim.request[p] < 0) continue;
    q = p * 8 + sim.request[p];
    sim.request[p] = -1;
    if (sim.list_count[q] != 0 &&
        sim.packets[sim.list[q][sim.list_head[q]]].cells <= sim.committed[q] - sim.claim[q]) {
      int id = sim.list[q][sim.list_head[q]];
      int cells = sim.packets[id].cells;
      sim.list_head[q] = (sim.list_head[q] + 1) % SIM_LIST;
      sim.list_count[q]--;
      sim.stored[q] -= cells;
      sim.committed[q] -= cells;
      sim_schedule(beat, SHOW_DEQUEUE, id, -1);
      sim_schedule(beat + cells + 4, SHOW_FREE, cells, 0);
      sim_schedule(beat + cells + 4 + sim_random(65), BLOCK_FREE, cells, 0);
      sim.busy_until[p] = beat + cells;
    } else {
      sim_schedule(beat, SHOW_DEQUEUE, -1, q);
      sim.busy_until[p] = beat;
    }
  }
}

static void sim_arrivals(int cycle, int load) {
  int pipe;
  for (pipe = 0; pipe < 4; pipe++) {
    struct sim_packet *packet;
    int id;
    int kind = sim_random(100);
    if (sim_random(100) >= load || sim.next_packet >= SIM_PACKETS - 1) continue;
    id = sim.next_packet++;
    packet = &sim.packets[id];
    packet->pipe = pipe;
    packet->port = sim_random(3) == 0 ? sim_random(2) : sim_random(8);
    packet->cls = sim_random(8);
    if (kind < 3) packet->length = sim_random(2) ? 0 : 9217 + sim_random(7000);
    else if (kind < 60) packet->length = 1 + sim_random(600);
    else packet->length = 1 + sim_random(9216);
    packet->cells = (packet->length + 127) / 128;
    packet->code = sim_decide(packet);
    sim_schedule(cycle + 2, SHOW_VERDICT, id, 0);
    if (packet->code == ADMIT || packet->code == ADMIT_PUSHOUT)
      sim_schedule(cycle + 3 + sim_random(24), SHOW_COMMIT, id, 0);
  }
}

/* events of one kind and cycle are shown in the order they were scheduled */
static void sim_show(int cycle, int kind) {
  int k;
  for (k = 0; k < sim.event_count; k++) {
    struct sim_event event = sim.events[k];
    struct sim_packet *packet = &sim.packets[event.a >= 0 ? event.a : 0];
    if (event.cycle != cycle || event.kind != kind) continue;
    memmove(&sim.events[k], &sim.events[k + 1], sizeof event * (size_t)(sim.event_count - k - 1));
    sim.event_count--;
    k--;
    switch (kind) {
      case SHOW_FREE:
        sim_result(sbm_model_free(cycle, event.a));
        break;
      case SHOW_EVICT:
        sim_result(sbm_model_evict(cycle, event.a, event.b, packet->cells));
        break;
      case SHOW_DEQUEUE:
        if (event.a < 0) sim_result(sbm_model_empty(cycle, event.b));
        else sim_result(sbm_model_start(cycle, event.a));
        break;
      case SHOW_VERDICT:
        sim_result(sbm_model_verdict(cycle, packet->pipe, event.a, packet->port, packet->cls,
                                     packet->length, packet->code, packet->victim_port,
                                     packet->victim_class));
        break;
      case SHOW_COMMIT: {
        int q = packet->port * 8 + packet->cls;
        int when = cycle + 1 + sim_random(160);
        if (when < sim.last_commit[q]) when = sim.last_commit[q];
        sim.last_commit[q] = when;
        sim_result(sbm_model_commit(cycle, event.a));
        sim_schedule(when, BLOCK_COMMIT, event.a, 0);
        break;
      }
      case BLOCK_FREE:
        sim.free_cells += event.a;
        break;
      case BLOCK_COMMIT: {
        int q = packet->port * 8 + packet->cls;
        sim.list[q][(sim.list_head[q] + sim.list_count[q]) % SIM_LIST] = event.a;
        sim.list_count[q]++;
        sim.committed[q] += packet->cells;
        break;
      }
    }
  }
}

static void sim_requests(int cycle, int deq_load, int draining) {
  int p;
  for (p = 0; p < 8; p++) {
    int c;
    int k;
    if (sim.busy_until[p] >= cycle || sim.request[p] >= 0 || sim_random(100) >= deq_load) continue;
    c = sim_random(8);
    for (k = 0; k < 8 && (draining || sim_random(4) != 0); k++)
      if (sim.list_count[p * 8 + (c + k) % 8] != 0) {
        c = (c + k) % 8;
        break;
      }
    if (draining && sim.list_count[p * 8 + c] == 0) continue;
    sim.request[p] = c;
    sim.busy_until[p] = cycle + 1000000;
    sim_result(sbm_model_request(cycle, p, c));
  }
}

static int sim_idle(void) {
  int q;
  for (q = 0; q < 64; q++)
    if (sim.stored[q] != 0) return 0;
  return sim.event_count == 0;
}

/* returns the number of model errors */
static int sim_run(int num_cells, int pushout, int mutant, unsigned seed, int cycles) {
  int cycle;
  int k;
  memset(&sim, 0, sizeof sim);
  sim.num_cells = num_cells;
  sim.pushout = pushout;
  sim.mutant = mutant;
  sim.seed = seed;
  sim.free_cells = num_cells;
  sim.next_packet = 1;
  for (k = 0; k < 8; k++) sim.request[k] = -1;
  sbm_model_init(num_cells, 4, pushout);
  sbm_model_reset();
  for (k = 0; k < 8; k++) {
    sim.resv[k] = (k < 3) ? sim_random(num_cells / 64 + 1) : 0;
    sim.alpha[k] = sim_random(9) - 4;
    sbm_model_set_resv(k, sim.resv[k]);
    sbm_model_set_alpha(k, sim.alpha[k]);
  }

  for (cycle = 1; cycle < cycles * 4; cycle++) {
    int draining = cycle > cycles;
    if (draining && sim_idle() && cycle > cycles + 1000) break;
    sim_show(cycle, BLOCK_FREE);
    sim_show(cycle, BLOCK_COMMIT);
    sim_evictions(cycle);
    sim_dequeue(cycle);
    if (!draining) sim_arrivals(cycle, 45);
    sim_show(cycle, SHOW_FREE);
    sim_show(cycle, SHOW_EVICT);
    sim_show(cycle, SHOW_DEQUEUE);
    sim_show(cycle, SHOW_VERDICT);
    sim_show(cycle, SHOW_COMMIT);
    sbm_model_tick(cycle);
    if (sim.errors && mutant != HONEST) break;
    sim_requests(cycle, draining ? 100 : 12, draining);
  }
  return sim.errors;
}

static void test_random_traffic(void) {
  static const int sizes[3] = {256, 1024, 4096};
  int run;
  for (run = 0; run < 6; run++) {
    int errors;
    int cells = sizes[run % 3];
    errors = sim_run(cells, run < 4, HONEST, 7u + (unsigned)run, 20000);
    expect_value(errors, 0, "legal random traffic raises no error");
    expect(sim_idle(), "random traffic drains");
    expect_value(sbm_model_count(SBM_COUNT_FREE_CELLS), cells, "model free count after drain");
    expect_value(sbm_model_count(SBM_COUNT_CLAIMS), 0, "model claims after drain");
    expect_value(sbm_model_count(SBM_COUNT_EXACT_ADMITTED_CELLS), 0, "model admitted cells after drain");
    if (run < 4) expect(sim.evictions > 100, "random traffic pushes out");
  }
}

static void test_random_mutants(void) {
  static const char *names[7] = {"", "over-admission", "arrival not counted on its own port",
                                 "own-port class", "classes from the top", "malformed as policy drop",
                                 "alpha sign"};
  int mutant;
  for (mutant = OVER_ADMIT; mutant <= DT_SHIFT; mutant++) {
    char name[96];
    snprintf(name, sizeof name, "mutant caught: %s", names[mutant]);
    expect(sim_run(1024, mutant != DT_SHIFT, mutant, 99u, 60000) > 0, name);
  }
}

int main(void) {
  test_plain_admit();
  test_longest_port();
  test_tie();
  test_own_port();
  test_class_order();
  test_two_class_take();
  test_same_cycle();
  test_reservation_clamp();
  test_overshoot();
  test_surplus();
  test_start_before_claim();
  test_late_split();
  test_named_class_stays();
  test_threshold();
  test_malformed();
  test_windows();
  test_commit_window();
  test_dequeue();
  test_reinit();
  test_random_traffic();
  test_random_mutants();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
