#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/sbm_model.h"

#define PIPES 4
#define PORTS 8
#define CLASSES 8
#define QUEUES 64
#define WINDOW 16
#define TRACK 32
#define LANES 4
#define PACKETS 8192
#define CLAIMS 4096
#define RING 64
#define START_WINDOW 256
#define MAX_LENGTH 9216
#ifndef FAIL_PRINTS
#define FAIL_PRINTS 40
#endif

#define VERDICT_ADMIT 0
#define VERDICT_PUSHOUT 1
#define VERDICT_DROP_POLICY 2
#define VERDICT_DROP_THRESHOLD 3

/* knobs, shared with the testbench */
enum knob {
  KNOB_ARRIVAL,
  KNOB_PORTS,
  KNOB_BALANCE_PORTS,
  KNOB_CLASSES,
  KNOB_BALANCE_CLASSES,
  KNOB_ONE_CELL,
  KNOB_JUMBO,
  KNOB_MALFORMED,
  KNOB_MAX_LENGTH,
  KNOB_APPEND,
  KNOB_APPEND_DELAY,
  KNOB_REQUEST,
  KNOB_DEQUEUE_READY,
  KNOB_EVICT,
  KNOB_EVICT_DELAY,
  KNOB_SPLICE_DELAY,
  KNOB_RESV_WRITE,
  KNOB_AFULL,
  KNOB_HOT_QUEUE,
  KNOB_HOT_SHARE,
  KNOB_RANDOM,
  KNOB_REQUEST_CLASSES,
  KNOB_HEAD_BUSY,
  KNOBS
};

/* queries, shared with the testbench */
enum query {
  QUERY_QUEUE_LEN,
  QUERY_QUEUE_ELIG,
  QUERY_WINDOW_COUNT,
  QUERY_BEYOND,
  QUERY_PORT_LEN,
  QUERY_FREE,
  QUERY_PENDING,
  QUERY_PUSHOUTS,
  QUERY_BEYOND_DECISIONS,
  QUERY_SURPLUS_REUSE,
  QUERY_MEETING_SAME,
  QUERY_MEETING_NEXT,
  QUERY_STARTS,
  QUERY_EMPTY_STARTS,
  QUERY_DECISIONS,
  QUERY_PORT_TIES,
  QUERY_CLASS_TIES,
  QUERY_WINDOW_BIN,
  QUERY_RESV_DECISIONS,
  QUERY_EVICTIONS,
  QUERY_LONG_HEAD,
  QUERY_DROPS,
  QUERY_IDLE,
  QUERY_REQUEST_OPEN,
  QUERY_NAMED_BELOW,
  QUERY_HELD_STARTS,
  QUERY_REGION_STARTS,
  QUERY_REGION_GRANTS,
  QUERY_CLAIM_RUNS,
  QUERY_THRESHOLD_DROPS,
  QUERY_ALPHA_DECISIONS,
  QUERY_SAME_CYCLE_COMMITS,
  QUERY_FALLOFF_REGION,
  QUERY_OUTSTANDING_OFFERS,
  QUERY_EDGE_STARTS,
  QUERY_NAMED_HEAD_ANSWERS,
  QUERY_NAMED_HEAD_WAITS,
  QUERY_TRACK_COUNT,
  QUERY_TRACK_BIN,
  QUERY_CREDITS,
  QUERY_CREDITED_CLAIMS,
  QUERIES
};

/* events of the tracked lists, shared with the testbench */
enum track_bin {
  BIN_FULL_CLAIM,
  BIN_FALLOFF,
  BIN_REFILL,
  BIN_REFILLED_CLAIM,
  BIN_BEYOND_DROP,
  BIN_START_BELOW,
  TRACK_BINS
};

enum status {
  PACKET_FLIGHT,
  PACKET_COMMITTED,
  PACKET_ELIGIBLE,
  PACKET_NAMED,
  PACKET_STARTED,
  PACKET_EVICTED
};

struct packet {
  int used;
  int status;
  int queue;
  int cells;
  int length;
  int first_cell;
  int pipe;
  long seq;
  int ready_cycle;
  int commit_cycle;
  int splice_cycle;
  int unlinked;
  int reported;
  int cells_left;
  int named_by_record;
  int tracked;
  int in_window;
  int refilled;
  int older;
  int newer;
};

struct claim {
  int queue;
  int named;
  int named_ids[WINDOW];
  int named_done;
  int beyond;
  int remaining;
  long seq;
  int ready_cycle;
  int decision_cycle;
  int done;
};

struct descriptor {
  int port;
  int cls;
  int length;
};

struct expected {
  int valid;
  int id;
  int queue;
  int code;
  int victim_port;
  int victim_class;
  int cells;
  int length;
  struct sbm_decide_claim claim[CLASSES];
};

struct report {
  int cycle;
  int queue;
  int packet;
  int beyond;
  int covered;
  int surplus;
};

struct dequeue_port {
  int requested;
  int request_class;
  int request_cycle;
  int waited;
  int waited_valid;
  int responding;
  int response_empty;
  int beats_left;
  int beat_cycle;
  int idle_until;
  /* drive of this cycle */
  int drive_valid;
  int drive_ready;
  int drive_empty;
};

struct lane {
  int claim;
};

static int num_cells;
static int read_latency;
static unsigned long long random_state;
static int knobs[KNOBS];

static struct sbm_decide_state state;
/* tracked list T(q), bottom entry first, the window being its top */
static int track_ids[QUEUES][TRACK];
static int track_count[QUEUES];
static long commit_count[QUEUES];

static struct packet packets[PACKETS];
static int free_packet_list[PACKETS];
static int free_packet_count;
static int queue_oldest[QUEUES];
static int queue_newest[QUEUES];
static int head_hold_until[QUEUES];
static int head_driven[QUEUES];
static int head_index[QUEUES];
static int last_report_cycle[QUEUES];
/* straddler cells credited to the next claims of each queue, in decision order */
static int carry[QUEUES];
static int *cell_owner;

static int length_history[RING][QUEUES];
static int resv_history[RING][CLASSES];
static int resv_driven[CLASSES];
static int resv_drive[CLASSES];
static int resv_previous[CLASSES];
static int alpha_history[RING][CLASSES];
static int alpha_driven[CLASSES];
static int alpha_drive[CLASSES];
static int alpha_previous[CLASSES];
static int pushout_build;
static int credit_history[RING];

/* descriptors presented per pipe */
static struct descriptor script[PIPES][256];
static int script_head[PIPES];
static int script_tail[PIPES];
static int presented[PIPES];
static struct descriptor current[PIPES];
static int accepted_history[RING][PIPES];
static struct descriptor accepted_descriptor[RING][PIPES];

/* admitted packets per pipe, in verdict order, waiting for their beats */
static int append_fifo[PIPES][512];
static int append_head[PIPES];
static int append_tail[PIPES];
static int drive_append[PIPES];
static int drive_append_packet[PIPES];
static int drive_append_cells[PIPES];
static int drive_append_last[PIPES];
static int commits_seen[RING][PIPES];

static struct expected expected_verdict[RING][PIPES];

static struct claim claims[CLAIMS];
static int claim_head;
static int claim_tail;
static struct lane lanes[LANES];
static int drive_report[LANES];
static struct report drive_report_value[LANES];
static struct report reports[1024];
static int report_count;

static struct dequeue_port dequeue[PORTS];
static int scripted_request[PORTS];
static int scripted_request_class[PORTS];
static int scripted_request_cycle[PORTS];

static int drive_tree_afull;
static int drive_claim_afull;
static int previous_ready_expected;

/* observations of the current cycle */
static int seen_ready;
static int seen_verdict[PIPES][4];
static int seen_admission[PIPES][4];
static int seen_claim[PIPES][2];
static int seen_claim_class[PIPES][CLASSES][4];
static int seen_decision_queue[QUEUES][5];
static int seen_decision_port[PORTS];
static int seen_decision_free;
static int seen_decision_claim[PIPES][2];
static int seen_decision_taken[PIPES][CLASSES];
static int decision_pops[QUEUES];
static int decision_region[QUEUES];
static int decision_beyond[QUEUES];
static int seen_stat[PIPES][3];
static int seen_start[PORTS][6];
static int seen_free;
static int seen_queue[QUEUES][7];
static int seen_window[QUEUES][WINDOW][2];
static int seen_port[PORTS];
static int seen_resv_total;
static int seen_queue_valid;

static int cycle_now;
static int checks_passed;
static int checks_failed;
static int failures_printed;

/* last claims seen per queue, for the same-cycle and next-cycle meetings */
static int last_claim_cycle[QUEUES];
static int last_start_cycle[QUEUES];

static long counts[QUERIES];
static long window_bins[4];
static long track_bins[TRACK_BINS];

static unsigned next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return (unsigned)(random_state >> 11);
}

static int chance(int percent) { return (int)(next_random() % 100) < percent; }

static int below(int limit) { return limit <= 0 ? 0 : (int)(next_random() % (unsigned)limit); }

static void fail(const char *format, ...) {
  va_list args;
  checks_failed++;
  if (++failures_printed > FAIL_PRINTS) return;
  va_start(args, format);
  printf("FAIL cycle %d: ", cycle_now);
  vprintf(format, args);
  printf("\n");
  va_end(args);
  fflush(stdout);
}

static void expect_value(int seen, int expected, const char *format, ...) {
  va_list args;
  char what[256];
  if (seen == expected) {
    checks_passed++;
    return;
  }
  va_start(args, format);
  vsnprintf(what, sizeof what, format, args);
  va_end(args);
  fail("%s: expected %d, seen %d", what, expected, seen);
}

static int ring(int cycle) { return cycle & (RING - 1); }

static int cells_of(int length) { return (length + 127) / 128; }

static int port_len(int port) {
  int total = 0;
  for (int c = 0; c < CLASSES; c++) total += state.queue[port * CLASSES + c].len;
  return total;
}

/* packets */

static int new_packet(void) {
  int index;
  if (free_packet_count == 0) {
    fail("testbench packet table full");
    return -1;
  }
  index = free_packet_list[--free_packet_count];
  memset(&packets[index], 0, sizeof packets[index]);
  packets[index].used = 1;
  packets[index].older = -1;
  packets[index].newer = -1;
  packets[index].first_cell = -1;
  return index;
}

static void release_packet(int index) {
  struct packet *packet = &packets[index];
  int queue = packet->queue;
  if (packet->older >= 0) packets[packet->older].newer = packet->newer;
  else if (queue_oldest[queue] == index) queue_oldest[queue] = packet->newer;
  if (packet->newer >= 0) packets[packet->newer].older = packet->older;
  else if (queue_newest[queue] == index) queue_newest[queue] = packet->older;
  if (packet->first_cell >= 0 && cell_owner[packet->first_cell] == index)
    cell_owner[packet->first_cell] = -1;
  packet->used = 0;
  free_packet_list[free_packet_count++] = index;
}

static void link_packet(int index) {
  int queue = packets[index].queue;
  packets[index].older = queue_newest[queue];
  packets[index].newer = -1;
  if (queue_newest[queue] >= 0) packets[queue_newest[queue]].newer = index;
  else queue_oldest[queue] = index;
  queue_newest[queue] = index;
}

/* a packet leaves the list once the link memory and the state are both done with it */
static void retire_if_done(int index) {
  struct packet *packet = &packets[index];
  if (!packet->used || !packet->unlinked) return;
  if (packet->status == PACKET_STARTED || packet->status == PACKET_EVICTED) release_packet(index);
}

static int pick_first_cell(int index) {
  int start = below(num_cells);
  for (int step = 0; step < num_cells; step++) {
    int cell = (start + step) % num_cells;
    if (cell_owner[cell] < 0) {
      cell_owner[cell] = index;
      return cell;
    }
  }
  return start;
}

static int head_packet(int queue) {
  for (int index = queue_oldest[queue]; index >= 0; index = packets[index].newer)
    if (packets[index].status == PACKET_ELIGIBLE) return index;
  return -1;
}

/* tracked lists */

/* a commit goes on top */
static void track_add(int queue, int index) {
  track_ids[queue][track_count[queue]++] = index;
  packets[index].tracked = 1;
  packets[index].in_window = 1;
}

static void track_drop_bottom(int queue) {
  struct packet *packet = &packets[track_ids[queue][0]];
  packet->tracked = 0;
  packet->in_window = 0;
  track_count[queue]--;
  memmove(&track_ids[queue][0], &track_ids[queue][1], sizeof(int) * (size_t)track_count[queue]);
}

static int track_drop_top(int queue) {
  int index = track_ids[queue][--track_count[queue]];
  packets[index].tracked = 0;
  packets[index].in_window = 0;
  return index;
}

/* window of the state set back to the top of the list, returns the entries that moved in from below */
static int window_from_track(int queue) {
  struct sbm_decide_queue *q = &state.queue[queue];
  int count = track_count[queue];
  int bottom = count > WINDOW ? count - WINDOW : 0;
  int moved = 0;
  for (int entry = 0; entry < count; entry++) {
    struct packet *packet = &packets[track_ids[queue][entry]];
    if (entry < bottom) {
      packet->in_window = 0;
      continue;
    }
    if (!packet->in_window) {
      packet->in_window = 1;
      packet->refilled = 1;
      moved++;
    }
    q->window[entry - bottom].first_cell = packet->first_cell;
    q->window[entry - bottom].cells = packet->cells;
  }
  q->window_count = count - bottom;
  return moved;
}

/* initial state */

static void clear_all(void) {
  memset(&state, 0, sizeof state);
  state.pushout = pushout_build;
  state.free_cells = num_cells;
  memset(track_count, 0, sizeof track_count);
  memset(commit_count, 0, sizeof commit_count);
  free_packet_count = 0;
  for (int index = PACKETS - 1; index >= 0; index--) {
    packets[index].used = 0;
    free_packet_list[free_packet_count++] = index;
  }
  for (int queue = 0; queue < QUEUES; queue++) {
    queue_oldest[queue] = -1;
    queue_newest[queue] = -1;
    last_claim_cycle[queue] = -100;
    last_start_cycle[queue] = -100;
    head_hold_until[queue] = -100;
    head_index[queue] = -1;
    last_report_cycle[queue] = -100;
    carry[queue] = 0;
  }
  for (int cell = 0; cell < num_cells; cell++) cell_owner[cell] = -1;
  memset(length_history, 0, sizeof length_history);
  memset(resv_history, 0, sizeof resv_history);
  memset(resv_driven, 0, sizeof resv_driven);
  memset(resv_drive, 0, sizeof resv_drive);
  memset(resv_previous, 0, sizeof resv_previous);
  memset(alpha_history, 0, sizeof alpha_history);
  memset(alpha_driven, 0, sizeof alpha_driven);
  memset(alpha_drive, 0, sizeof alpha_drive);
  memset(alpha_previous, 0, sizeof alpha_previous);
  memset(credit_history, 0, sizeof credit_history);
  memset(script_head, 0, sizeof script_head);
  memset(script_tail, 0, sizeof script_tail);
  memset(presented, 0, sizeof presented);
  memset(accepted_history, 0, sizeof accepted_history);
  memset(append_head, 0, sizeof append_head);
  memset(append_tail, 0, sizeof append_tail);
  memset(commits_seen, -1, sizeof commits_seen);
  memset(expected_verdict, 0, sizeof expected_verdict);
  claim_head = 0;
  claim_tail = 0;
  for (int lane = 0; lane < LANES; lane++) lanes[lane].claim = -1;
  report_count = 0;
  memset(dequeue, 0, sizeof dequeue);
  memset(scripted_request, 0, sizeof scripted_request);
  drive_tree_afull = 0;
  drive_claim_afull = 0;
  previous_ready_expected = 1;
}

void tb_decision_init(int cells, int latency, int seed, int pushout) {
  num_cells = cells;
  pushout_build = pushout;
  read_latency = latency;
  random_state = 0x9e3779b97f4a7c15ULL ^ (unsigned long long)(unsigned)seed * 0x2545f4914f6cdd1dULL;
  if (random_state == 0) random_state = 1;
  free(cell_owner);
  cell_owner = malloc(sizeof(int) * (size_t)num_cells);
  memset(knobs, 0, sizeof knobs);
  knobs[KNOB_PORTS] = 0xff;
  knobs[KNOB_CLASSES] = 0xff;
  knobs[KNOB_REQUEST_CLASSES] = 0xff;
  knobs[KNOB_MAX_LENGTH] = MAX_LENGTH;
  knobs[KNOB_APPEND] = 100;
  knobs[KNOB_DEQUEUE_READY] = 100;
  knobs[KNOB_EVICT] = 100;
  knobs[KNOB_HOT_QUEUE] = -1;
  knobs[KNOB_HEAD_BUSY] = 1;
  memset(counts, 0, sizeof counts);
  memset(window_bins, 0, sizeof window_bins);
  memset(track_bins, 0, sizeof track_bins);
  checks_passed = 0;
  checks_failed = 0;
  clear_all();
}

/* reset seen in this cycle, the state starts again from the next, and so do the printed failures */
void tb_decision_reset(int cycle) {
  cycle_now = cycle;
  failures_printed = 0;
  clear_all();
}

void tb_decision_knob(int knob, int value) {
  if (knob >= 0 && knob < KNOBS) knobs[knob] = value;
}

void tb_decision_push_descriptor(int pipe, int port, int cls, int length) {
  int slot = script_tail[pipe] & 255;
  script[pipe][slot].port = port;
  script[pipe][slot].cls = cls;
  script[pipe][slot].length = length;
  script_tail[pipe]++;
}

void tb_decision_push_request(int port, int cls, int cycle) {
  scripted_request[port] = 1;
  scripted_request_class[port] = cls;
  scripted_request_cycle[port] = cycle;
}


int tb_decision_query(int what, int index) {
  switch (what) {
    case QUERY_QUEUE_LEN: return state.queue[index].len;
    case QUERY_QUEUE_ELIG: return state.queue[index].elig;
    case QUERY_WINDOW_COUNT: return state.queue[index].window_count;
    case QUERY_BEYOND: return state.queue[index].beyond;
    case QUERY_PORT_LEN: return port_len(index);
    case QUERY_FREE: return state.free_cells;
    case QUERY_WINDOW_BIN: return (int)window_bins[index & 3];
    case QUERY_TRACK_COUNT: return track_count[index];
    case QUERY_TRACK_BIN: return index >= 0 && index < TRACK_BINS ? (int)track_bins[index] : 0;
    case QUERY_IDLE: {
      /* nothing presented, in flight, claimed or answered */
      int busy = 0;
      for (int pipe = 0; pipe < PIPES; pipe++)
        busy |= presented[pipe] || script_head[pipe] != script_tail[pipe] ||
                append_head[pipe] != append_tail[pipe];
      for (int back = 0; back < 3; back++)
        for (int pipe = 0; pipe < PIPES; pipe++) busy |= accepted_history[ring(cycle_now - back)][pipe];
      busy |= claim_head != claim_tail || report_count != 0;
      for (int port = 0; port < PORTS; port++)
        busy |= dequeue[port].requested || dequeue[port].responding || scripted_request[port];
      return !busy;
    }
    case QUERY_REQUEST_OPEN: return dequeue[index].requested || scripted_request[index];
    case QUERY_PENDING: return claim_tail - claim_head;
    default: return what >= 0 && what < QUERIES ? (int)counts[what] : 0;
  }
}

int tb_decision_passed(void) { return checks_passed; }
int tb_decision_failed(void) { return checks_failed; }

/* stimulus */

static void random_descriptor(int pipe) {
  struct descriptor *descriptor = &current[pipe];
  int port, cls, length;
  int hot = knobs[KNOB_HOT_QUEUE];

  if (hot >= 0 && chance(knobs[KNOB_HOT_SHARE])) {
    port = hot / CLASSES;
    cls = hot % CLASSES;
  } else {
    int candidates[PORTS];
    int count = 0;
    int best = 1 << 30;
    for (int p = 0; p < PORTS; p++) {
      if (!((knobs[KNOB_PORTS] >> p) & 1)) continue;
      if (chance(knobs[KNOB_BALANCE_PORTS])) {
        int length_now = port_len(p);
        if (length_now < best) {
          best = length_now;
          count = 0;
        }
        if (length_now == best) candidates[count++] = p;
      } else {
        candidates[count++] = p;
      }
    }
    port = count ? candidates[below(count)] : 0;
    count = 0;
    best = 1 << 30;
    {
      int class_list[CLASSES];
      int balance = chance(knobs[KNOB_BALANCE_CLASSES]);
      for (int c = 0; c < CLASSES; c++) {
        if (!((knobs[KNOB_CLASSES] >> c) & 1)) continue;
        if (balance) {
          int length_now = state.queue[port * CLASSES + c].len;
          if (length_now < best) {
            best = length_now;
            count = 0;
          }
          if (length_now == best) class_list[count++] = c;
        } else {
          class_list[count++] = c;
        }
      }
      cls = count ? class_list[below(count)] : 0;
    }
  }

  if (chance(knobs[KNOB_MALFORMED])) length = chance(50) ? 0 : MAX_LENGTH + 1 + below(7000);
  else if (chance(knobs[KNOB_ONE_CELL])) length = 1 + below(128);
  else if (chance(knobs[KNOB_JUMBO])) length = MAX_LENGTH - below(128);
  else length = 1 + below(knobs[KNOB_MAX_LENGTH]);
  descriptor->port = port;
  descriptor->cls = cls;
  descriptor->length = length;
}

static void plan_descriptors(void) {
  for (int pipe = 0; pipe < PIPES; pipe++) {
    if (presented[pipe]) continue;
    if (script_head[pipe] != script_tail[pipe]) {
      current[pipe] = script[pipe][script_head[pipe] & 255];
      script_head[pipe]++;
      presented[pipe] = 1;
    } else if (knobs[KNOB_RANDOM] && chance(knobs[KNOB_ARRIVAL])) {
      random_descriptor(pipe);
      presented[pipe] = 1;
    }
  }
}

/* address tree beats, the last one commits the packet */
static void plan_appends(void) {
  for (int pipe = 0; pipe < PIPES; pipe++) {
    int index;
    struct packet *packet;
    drive_append[pipe] = 0;
    if (append_head[pipe] == append_tail[pipe]) continue;
    index = append_fifo[pipe][append_head[pipe] & 511];
    packet = &packets[index];
    if (cycle_now < packet->ready_cycle || !chance(knobs[KNOB_APPEND])) continue;
    drive_append[pipe] = 1;
    drive_append_packet[pipe] = index;
    drive_append_cells[pipe] = packet->cells_left == packet->cells
                                   ? packet->first_cell
                                   : (packet->first_cell + 1 + below(num_cells - 1)) % num_cells;
    if (packet->cells_left >= 2 && chance(75)) packet->cells_left -= 2;
    else packet->cells_left -= 1;
    drive_append_last[pipe] = packet->cells_left == 0;
    if (drive_append_last[pipe]) {
      packet->status = PACKET_COMMITTED;
      packet->commit_cycle = cycle_now;
      packet->splice_cycle = cycle_now + below(knobs[KNOB_SPLICE_DELAY] + 1);
      link_packet(index);
      append_head[pipe]++;
    }
  }
}

static int next_beyond_packet(struct claim *claim) {
  for (int index = queue_newest[claim->queue]; index >= 0; index = packets[index].older) {
    struct packet *packet = &packets[index];
    if (packet->status == PACKET_ELIGIBLE && !packet->reported && packet->seq < claim->seq) return index;
  }
  return -1;
}

/* push-out engine, claims of one queue in order, one report per lane and cycle */
static void plan_reports(void) {
  for (int lane = 0; lane < LANES; lane++) drive_report[lane] = 0;
  for (int lane = 0; lane < LANES; lane++) {
    struct claim *claim;
    struct report *report = &drive_report_value[lane];
    int index;

    if (lanes[lane].claim < 0) {
      int busy[QUEUES] = {0};
      for (int other = 0; other < LANES; other++)
        if (lanes[other].claim >= 0) busy[claims[lanes[other].claim % CLAIMS].queue] = 1;
      for (int position = claim_head; position != claim_tail; position++) {
        struct claim *candidate = &claims[position % CLAIMS];
        if (candidate->done) continue;
        if (busy[candidate->queue]) continue;
        busy[candidate->queue] = 1;
        if (candidate->ready_cycle > cycle_now) continue;
        /* the credit of the queue's last straddler enters the state a cycle after its report */
        if (last_report_cycle[candidate->queue] > cycle_now - 2) continue;
        {
          int used = carry[candidate->queue] < candidate->beyond ? carry[candidate->queue] : candidate->beyond;
          carry[candidate->queue] -= used;
          candidate->remaining = candidate->beyond - used;
          if (used > 0) counts[QUERY_CREDITED_CLAIMS]++;
        }
        if (candidate->named == 0 && candidate->remaining == 0) {
          candidate->done = 1;
          continue;
        }
        lanes[lane].claim = position;
        break;
      }
    }
    if (lanes[lane].claim < 0 || !chance(knobs[KNOB_EVICT])) continue;
    claim = &claims[lanes[lane].claim % CLAIMS];

    report->cycle = cycle_now;
    report->queue = claim->queue;
    if (claim->named_done < claim->named) {
      index = claim->named_ids[claim->named_done++];
      report->beyond = 0;
      report->covered = 0;
      report->surplus = 0;
    } else {
      index = next_beyond_packet(claim);
      if (index < 0) {
        fail("queue %d: no packet left below the claimed region for %d beyond cells of the claim "
             "decided in cycle %d",
             claim->queue, claim->remaining, claim->decision_cycle);
        claim->remaining = 0;
        claim->done = 1;
        lanes[lane].claim = -1;
        continue;
      }
      report->beyond = 1;
      report->covered = packets[index].cells < claim->remaining ? packets[index].cells : claim->remaining;
      report->surplus = packets[index].cells - report->covered;
      claim->remaining -= report->covered;
    }
    report->packet = index;
    last_report_cycle[claim->queue] = cycle_now;
    packets[index].reported = 1;
    packets[index].unlinked = 1;
    counts[QUERY_EVICTIONS]++;
    drive_report[lane] = 1;
    if (report_count < 1024) reports[report_count++] = *report;
    else fail("testbench report table full");

    if (claim->named_done == claim->named && claim->remaining == 0) {
      claim->done = 1;
      lanes[lane].claim = -1;
      if (head_hold_until[claim->queue] < cycle_now + below(2)) head_hold_until[claim->queue] = cycle_now + below(2);
    }
  }
  while (claim_head != claim_tail && claims[claim_head % CLAIMS].done) claim_head++;
}

static void plan_dequeue(void) {
  for (int port = 0; port < PORTS; port++) {
    struct dequeue_port *deq = &dequeue[port];
    deq->drive_valid = 0;
    deq->drive_ready = 0;
    deq->drive_empty = 0;
    if (deq->responding && cycle_now >= deq->beat_cycle) {
      deq->drive_valid = 1;
      deq->drive_empty = deq->response_empty;
      deq->drive_ready = chance(knobs[KNOB_DEQUEUE_READY]);
      if (deq->drive_ready) {
        if (!deq->response_empty) credit_history[ring(cycle_now)]++;
        deq->beats_left--;
        if (deq->beats_left == 0) {
          deq->responding = 0;
          deq->idle_until = cycle_now + 1 + below(4);
        }
      }
    }
    if (deq->requested || deq->responding || cycle_now < deq->idle_until) continue;
    if (scripted_request[port]) {
      if (cycle_now >= scripted_request_cycle[port]) {
        scripted_request[port] = 0;
        deq->requested = 1;
        deq->request_class = scripted_request_class[port];
        deq->request_cycle = cycle_now;
        deq->waited = 0;
        deq->waited_valid = 0;
      }
    } else if (knobs[KNOB_RANDOM] && chance(knobs[KNOB_REQUEST])) {
      int class_list[CLASSES];
      int count = 0;
      for (int c = 0; c < CLASSES; c++)
        if ((knobs[KNOB_REQUEST_CLASSES] >> c) & 1) class_list[count++] = c;
      if (count == 0) continue;
      deq->requested = 1;
      deq->request_class = class_list[below(count)];
      /* mostly queues with something to start */
      for (int attempt = 0; attempt < 3 && state.queue[port * CLASSES + deq->request_class].elig == 0; attempt++)
        deq->request_class = class_list[below(count)];
      deq->request_cycle = cycle_now;
      deq->waited = 0;
      deq->waited_valid = 0;
    }
  }
}

static void plan_resv(void) {
  memcpy(resv_previous, resv_drive, sizeof resv_drive);
  memcpy(alpha_previous, alpha_drive, sizeof alpha_drive);
  if (knobs[KNOB_RANDOM] && !pushout_build && (int)(next_random() % 1000) < knobs[KNOB_RESV_WRITE])
    alpha_driven[below(CLASSES)] = below(9) - 4;
  memcpy(alpha_drive, alpha_driven, sizeof alpha_driven);
  if (knobs[KNOB_RANDOM] && knobs[KNOB_RESV_WRITE] > 0 && (int)(next_random() % 1000) < knobs[KNOB_RESV_WRITE]) {
    static const int choices[] = {0, 0, 1, 2, 4, 8, 16, 32};
    int cls = below(CLASSES);
    int value = choices[below(8)];
    int total = value;
    for (int c = 0; c < CLASSES; c++)
      if (c != cls) total += resv_driven[c];
    if (8 * total <= num_cells) resv_driven[cls] = value;
  }
  memcpy(resv_drive, resv_driven, sizeof resv_driven);
}

void tb_decision_plan(int cycle) {
  cycle_now = cycle;
  credit_history[ring(cycle)] = 0;
  plan_resv();
  plan_descriptors();
  plan_appends();
  plan_reports();
  plan_dequeue();
  drive_tree_afull = knobs[KNOB_AFULL] > 0 && chance(knobs[KNOB_AFULL]);
  drive_claim_afull = knobs[KNOB_AFULL] > 0 && chance(knobs[KNOB_AFULL]);
  seen_queue_valid = 0;
  memset(seen_start, 0, sizeof seen_start);
}

int tb_decision_descriptor(int pipe, int *port, int *cls, int *length) {
  *port = current[pipe].port;
  *cls = current[pipe].cls;
  *length = current[pipe].length;
  return presented[pipe];
}

int tb_decision_append(int pipe, int *queue, int *length, int *cell0, int *last) {
  int index = drive_append_packet[pipe];
  if (!drive_append[pipe]) {
    *queue = 0;
    *length = 0;
    *cell0 = 0;
    *last = 0;
    return 0;
  }
  *queue = packets[index].queue;
  *length = packets[index].length;
  *cell0 = drive_append_cells[pipe];
  *last = drive_append_last[pipe];
  return 1;
}

int tb_decision_report(int lane, int *queue, int *beyond, int *covered, int *surplus) {
  struct report *report = &drive_report_value[lane];
  *queue = drive_report[lane] ? report->queue : 0;
  *beyond = drive_report[lane] ? report->beyond : 0;
  *covered = drive_report[lane] ? report->covered : 0;
  *surplus = drive_report[lane] ? report->surplus : 0;
  return drive_report[lane];
}

int tb_decision_request(int port, int *cls) {
  *cls = dequeue[port].requested ? dequeue[port].request_class : 0;
  return dequeue[port].requested;
}

int tb_decision_dequeue(int port, int *ready, int *empty) {
  *ready = dequeue[port].drive_ready;
  *empty = dequeue[port].drive_empty;
  return dequeue[port].drive_valid;
}

/*
  link memory head registers: the oldest packet still linked, once spliced,
  invalid for a few cycles after a start. With the claim hold they are also
  invalid from the cycle after a claim's decision until its walk ends.
  Without it the head can be a named packet that waits for its eviction.
*/
int tb_decision_head(int queue, int *cells) {
  int index = queue_oldest[queue];
  int busy = cycle_now <= head_hold_until[queue];
  while (index >= 0 && packets[index].unlinked) index = packets[index].newer;
  *cells = index >= 0 ? packets[index].cells : 0;
  for (int position = claim_head; position != claim_tail && !busy && knobs[KNOB_HEAD_BUSY]; position++) {
    struct claim *claim = &claims[position % CLAIMS];
    busy = !claim->done && claim->queue == queue && claim->decision_cycle < cycle_now;
  }
  head_driven[queue] = index >= 0 && packets[index].splice_cycle <= cycle_now && !busy;
  head_index[queue] = head_driven[queue] ? index : -1;
  return head_driven[queue];
}

int tb_decision_resv(int cls) { return resv_drive[cls]; }
int tb_decision_alpha(int cls) { return alpha_drive[cls]; }
int tb_decision_tree_afull(void) { return drive_tree_afull; }
int tb_decision_claim_afull(void) { return drive_claim_afull; }

/* observations of the cycle */

void tb_decision_seen_ready(int ready) { seen_ready = ready; }

void tb_decision_seen_verdict(int pipe, int valid, int code, int port, int cls) {
  seen_verdict[pipe][0] = valid;
  seen_verdict[pipe][1] = code;
  seen_verdict[pipe][2] = port;
  seen_verdict[pipe][3] = cls;
}

void tb_decision_seen_admission(int pipe, int valid, int queue, int cells, int length) {
  seen_admission[pipe][0] = valid;
  seen_admission[pipe][1] = queue;
  seen_admission[pipe][2] = cells;
  seen_admission[pipe][3] = length;
}

void tb_decision_seen_stat(int pipe, int valid, int queue, int code) {
  seen_stat[pipe][0] = valid;
  seen_stat[pipe][1] = queue;
  seen_stat[pipe][2] = code;
}

void tb_decision_seen_claim(int pipe, int valid, int port) {
  seen_claim[pipe][0] = valid;
  seen_claim[pipe][1] = port;
}

void tb_decision_seen_claim_class(int pipe, int cls, int named, int beyond, int first, int seq) {
  seen_claim_class[pipe][cls][0] = named;
  seen_claim_class[pipe][cls][1] = beyond;
  seen_claim_class[pipe][cls][2] = first;
  seen_claim_class[pipe][cls][3] = seq;
}

void tb_decision_seen_decision_queue(int queue, int len, int elig, int pops, int region_open, int region_cells) {
  seen_decision_queue[queue][0] = len;
  seen_decision_queue[queue][1] = elig;
  seen_decision_queue[queue][2] = pops;
  seen_decision_queue[queue][3] = region_open;
  seen_decision_queue[queue][4] = region_cells;
}

void tb_decision_seen_decision_port(int port, int len) { seen_decision_port[port] = len; }

void tb_decision_seen_decision_claim(int pipe, int valid, int port) {
  seen_decision_claim[pipe][0] = valid;
  seen_decision_claim[pipe][1] = port;
}

void tb_decision_seen_decision_taken(int pipe, int cls, int taken) { seen_decision_taken[pipe][cls] = taken; }
void tb_decision_seen_decision_free(int free_cells) { seen_decision_free = free_cells; }

void tb_decision_seen_start(int port, int grant, int empty, int valid, int queue, int cells, int window) {
  seen_start[port][0] = grant;
  seen_start[port][1] = empty;
  seen_start[port][2] = valid;
  seen_start[port][3] = queue;
  seen_start[port][4] = cells;
  seen_start[port][5] = window;
}

void tb_decision_seen_free(int free_cells) { seen_free = free_cells; }

void tb_decision_seen_queue(int queue, int len, int elig, int window_count, int beyond_open, int commit_seq,
                            int nonempty, int resv_own) {
  seen_queue[queue][0] = len;
  seen_queue[queue][1] = elig;
  seen_queue[queue][2] = window_count;
  seen_queue[queue][3] = beyond_open;
  seen_queue[queue][4] = commit_seq;
  seen_queue[queue][5] = nonempty;
  seen_queue[queue][6] = resv_own;
  seen_queue_valid = 1;
}

/* window entry 0 is the newest at the ports */
void tb_decision_seen_window(int queue, int entry, int cells, int first) {
  seen_window[queue][entry][0] = cells;
  seen_window[queue][entry][1] = first;
}

void tb_decision_seen_port(int port, int len) { seen_port[port] = len; }
void tb_decision_seen_resv_total(int total) { seen_resv_total = total; }

/* combinational state after the starts and decisions of cycle k */
static void check_decisions(int cycle) {
  expect_value(seen_decision_free, state.free_cells, "dec_free");
  for (int pipe = 0; pipe < PIPES; pipe++) {
    struct expected *expected = &expected_verdict[ring(cycle)][pipe];
    int pushout = expected->valid && expected->code == VERDICT_PUSHOUT;
    expect_value(seen_decision_claim[pipe][0], pushout, "dec_claim_valid[%d]", pipe);
    if (!pushout || !seen_decision_claim[pipe][0]) continue;
    expect_value(seen_decision_claim[pipe][1], expected->victim_port, "dec_claim_port[%d]", pipe);
    for (int c = 0; c < CLASSES; c++)
      expect_value(seen_decision_taken[pipe][c], expected->claim[c].taken, "dec_claim_taken[%d] of queue %d", pipe,
                   expected->victim_port * CLASSES + c);
  }
  for (int port = 0; port < PORTS; port++)
    expect_value(seen_decision_port[port], port_len(port), "dec_port_len[%d]", port);
  for (int queue = 0; queue < QUEUES; queue++) {
    struct sbm_decide_queue *q = &state.queue[queue];
    int *seen = seen_decision_queue[queue];
    if (seen[0] == q->len && seen[1] == q->elig && seen[2] == decision_pops[queue] &&
        seen[3] == decision_region[queue] && seen[4] == decision_beyond[queue])
      checks_passed++;
    else
      fail("queue %d after the decisions: expected len %d elig %d pops %d region %d x %d, seen len %d elig %d "
           "pops %d region %d x %d",
           queue, q->len, q->elig, decision_pops[queue], decision_region[queue], decision_beyond[queue], seen[0],
           seen[1], seen[2],
           seen[3], seen[4]);
  }
}

/* no claim record names a packet that an earlier one named */
static void check_named_once(int pipe, int cycle) {
  for (int c = 0; c < CLASSES; c++) {
    int queue = seen_claim[pipe][1] * CLASSES + c;
    int first = seen_claim_class[pipe][c][2];
    int owner;
    if (seen_claim_class[pipe][c][0] == 0 || first < 0 || first >= num_cells) continue;
    owner = cell_owner[first];
    if (owner < 0 || packets[owner].queue != queue) continue;
    if (packets[owner].named_by_record)
      fail("claim record of decision cycle %d names the packet at first cell %d of queue %d again", cycle - 2,
           first, queue);
    else checks_passed++;
    packets[owner].named_by_record = 1;
  }
}

/* checks of the registered state, S(k-1) in cycle k */
static void check_state(int cycle) {
  int total = 0;
  const int *lag_resv = resv_history[ring(cycle - 3)];
  const int *lag_len = length_history[ring(cycle - 3)];

  expect_value(seen_free, state.free_cells, "F (adm_free_count)");
  for (int port = 0; port < PORTS; port++) expect_value(seen_port[port], port_len(port), "plen(%d)", port);
  for (int queue = 0; queue < QUEUES; queue++) {
    struct sbm_decide_queue *q = &state.queue[queue];
    int own = lag_resv[queue % CLASSES] - lag_len[queue];
    own = own > 0 ? own : 0;
    total += own;
    expect_value(seen_queue[queue][0], q->len, "len(%d)", queue);
    expect_value(seen_queue[queue][1], q->elig, "elig(%d)", queue);
    expect_value(seen_queue[queue][2], q->window_count, "window count of queue %d", queue);
    expect_value(seen_queue[queue][3], q->beyond > 0, "X(%d) > 0 (X = %d)", queue, q->beyond);
    expect_value(seen_queue[queue][4], q->commit_seq & 0xffff, "commit_seq(%d)", queue);
    expect_value(seen_queue[queue][5], q->elig > 0, "m_queue_nonempty[%d]", queue);
    expect_value(seen_queue[queue][6], own, "own share of queue %d for decision cycle %d", queue, cycle + 1);
    for (int entry = 0; entry < q->window_count; entry++) {
      const struct sbm_decide_packet *packet = &q->window[q->window_count - 1 - entry];
      if (seen_window[queue][entry][0] != packet->cells || seen_window[queue][entry][1] != packet->first_cell)
        fail("window of queue %d entry %d (0 = newest): expected %d cells first cell %d, seen %d cells first "
             "cell %d",
             queue, entry, packet->cells, packet->first_cell, seen_window[queue][entry][0],
             seen_window[queue][entry][1]);
      else checks_passed++;
    }
  }
  expect_value(seen_resv_total, total, "U for decision cycle %d", cycle + 1);
}

static void check_outputs(int cycle) {
  int expected_ready = previous_ready_expected;
  expect_value(seen_ready, expected_ready ? 0xf : 0, "s_desc_ready");

  for (int pipe = 0; pipe < PIPES; pipe++) {
    /* verdict and claim record of decision cycle k-2 */
    struct expected *verdict = &expected_verdict[ring(cycle - 2)][pipe];
    struct expected *admission = &expected_verdict[ring(cycle - 1)][pipe];
    int seen_valid = seen_verdict[pipe][0];

    expect_value(seen_valid, verdict->valid, "m_verdict_valid[%d]", pipe);
    if (verdict->valid && seen_valid) {
      if (seen_verdict[pipe][1] != verdict->code || seen_verdict[pipe][2] != verdict->victim_port ||
          seen_verdict[pipe][3] != verdict->victim_class)
        fail("verdict on pipe %d of the arrival decided in cycle %d (queue %d, %d cells): expected code %d "
             "victim %d/%d, seen code %d victim %d/%d",
             pipe, cycle - 2, verdict->queue, verdict->cells, verdict->code, verdict->victim_port,
             verdict->victim_class, seen_verdict[pipe][1], seen_verdict[pipe][2], seen_verdict[pipe][3]);
      else checks_passed++;
    } else if (!verdict->valid && seen_valid == 0) {
      expect_value(seen_verdict[pipe][2] | seen_verdict[pipe][3], 0, "victim fields without a verdict, pipe %d",
                   pipe);
    }

    expect_value(seen_claim[pipe][0], verdict->valid && verdict->code == VERDICT_PUSHOUT,
                 "adm_claim_valid[%d] (decision cycle %d)", pipe, cycle - 2);
    if (seen_claim[pipe][0]) check_named_once(pipe, cycle);
    if (verdict->valid && verdict->code == VERDICT_PUSHOUT && seen_claim[pipe][0]) {
      expect_value(seen_claim[pipe][1], verdict->victim_port, "claim record victim port, pipe %d", pipe);
      for (int c = 0; c < CLASSES; c++) {
        const struct sbm_decide_claim *claim = &verdict->claim[c];
        int ok = seen_claim_class[pipe][c][0] == claim->named && seen_claim_class[pipe][c][1] == claim->beyond &&
                 (claim->named == 0 || seen_claim_class[pipe][c][2] == claim->first_cell) &&
                 ((claim->named == 0 && claim->beyond == 0) ||
                  seen_claim_class[pipe][c][3] == (claim->seq & 0xffff));
        if (ok) checks_passed++;
        else
          fail("claim record on pipe %d of decision cycle %d, queue %d: expected k %d x %d first %d S %d, seen k %d "
               "x %d first %d S %d",
               pipe, cycle - 2, verdict->victim_port * CLASSES + c, claim->named, claim->beyond,
               claim->named ? claim->first_cell : -1, claim->seq & 0xffff, seen_claim_class[pipe][c][0],
               seen_claim_class[pipe][c][1], seen_claim_class[pipe][c][2], seen_claim_class[pipe][c][3]);
      }
    }

    /* admissions and statistics of decision cycle k-1 */
    {
      int admitted = admission->valid && (admission->code == VERDICT_ADMIT || admission->code == VERDICT_PUSHOUT);
      expect_value(seen_admission[pipe][0], admitted, "adm_valid[%d] (decision cycle %d)", pipe, cycle - 1);
      if (admitted && seen_admission[pipe][0]) {
        expect_value(seen_admission[pipe][1], admission->queue, "adm_queue[%d]", pipe);
        expect_value(seen_admission[pipe][2], admission->cells, "adm_cells[%d]", pipe);
        expect_value(seen_admission[pipe][3], admission->length, "adm_length[%d]", pipe);
      }
      expect_value(seen_stat[pipe][0], admission->valid, "adm_stat_valid[%d]", pipe);
      if (admission->valid && seen_stat[pipe][0]) {
        expect_value(seen_stat[pipe][1], admission->queue, "adm_stat_queue[%d]", pipe);
        expect_value(seen_stat[pipe][2], admission->code, "adm_stat_code[%d]", pipe);
      }
    }
  }
  if (seen_queue_valid) check_state(cycle);
}

/* starts of cycle k, decided on S(k-1) */
static void apply_starts(int cycle) {
  for (int port = 0; port < PORTS; port++) {
    struct dequeue_port *deq = &dequeue[port];
    int grant = seen_start[port][0];
    int empty = seen_start[port][1];
    int queue, head, may_start, head_named;
    struct sbm_decide_queue *q;

    if (!deq->requested) {
      if (grant || empty) fail("start answer on port %d without a request (grant %d, empty %d)", port, grant, empty);
      else checks_passed++;
      continue;
    }
    if (grant && empty) {
      fail("port %d answered grant and empty in one cycle", port);
      continue;
    }
    queue = port * CLASSES + deq->request_class;
    q = &state.queue[queue];
    head = head_packet(queue);
    if (q->elig > 0 && head < 0) fail("testbench state: queue %d has %d eligible cells and no head", queue, q->elig);
    may_start = q->elig > 0 && head >= 0 && (q->beyond == 0 || packets[head].cells <= q->cells_below);
    head_named = head_index[queue] >= 0 && packets[head_index[queue]].status == PACKET_NAMED;
    if (!grant && !empty) {
      /* a wait is the block's own only while the head registers show an eligible head */
      deq->waited++;
      if ((head_driven[queue] && !head_named) || q->elig == 0) deq->waited_valid++;
      if (head_named && q->elig > 0) counts[QUERY_NAMED_HEAD_WAITS]++;
      if (deq->waited == START_WINDOW - 1 && deq->waited_valid > 4)
        fail("request on port %d for queue %d, raised in cycle %d, not answered within the start window (%d "
             "cycles with the head valid)",
             port, queue, deq->request_cycle, deq->waited_valid);
      if (deq->waited == START_WINDOW - 1 && deq->waited_valid <= 4) {
        counts[QUERY_HELD_STARTS]++;
        if (counts[QUERY_HELD_STARTS] <= 5)
          printf("note cycle %d: request on port %d for queue %d, raised in cycle %d, waits past the start window "
                 "while claims hold the head registers invalid\n",
                 cycle, port, queue, deq->request_cycle);
      }
      continue;
    }
    if (q->beyond > 0) {
      counts[QUERY_REGION_STARTS]++;
      counts[QUERY_REGION_GRANTS] += grant;
      if (last_report_cycle[queue] == cycle - 1) counts[QUERY_EDGE_STARTS]++;
    }
    if (head_named) {
      counts[QUERY_NAMED_HEAD_ANSWERS]++;
      if (q->elig > 0)
        fail("queue %d answered %s while the head registers hold a named packet and %d cells are eligible", queue,
             grant ? "grant" : "empty", q->elig);
    }
    last_start_cycle[queue] = grant ? cycle : last_start_cycle[queue];
    if (last_claim_cycle[queue] == cycle - 1) counts[QUERY_MEETING_NEXT]++;
    if (grant != may_start) {
      fail("start on queue %d (request raised in cycle %d): expected %s, seen %s (elig %d, head %d cells, X %d, "
           "cells below %d)",
           queue, deq->request_cycle, may_start ? "grant" : "empty", grant ? "grant" : "empty", q->elig,
           head >= 0 ? packets[head].cells : -1, q->beyond, q->cells_below);
    } else {
      checks_passed++;
    }
    deq->requested = 0;
    deq->responding = 1;
    deq->beat_cycle = cycle + 2;
    if (!grant) {
      deq->response_empty = 1;
      deq->beats_left = 1;
      counts[QUERY_EMPTY_STARTS]++;
      expect_value(seen_start[port][2], 0, "occ_start_valid[%d] with an empty answer", port);
      continue;
    }
    if (!may_start) {
      /* follow the block so that the beats go on, the state stays the model's */
      deq->response_empty = 1;
      deq->beats_left = 1;
      continue;
    }
    {
      struct packet *packet = &packets[head];
      int in_window = packet->tracked && packet->in_window;
      if (packet->tracked && track_ids[queue][0] != head)
        fail("testbench state: head of queue %d tracked above the bottom entry", queue);
      expect_value(seen_start[port][2], 1, "occ_start_valid[%d]", port);
      expect_value(seen_start[port][3], queue, "occ_start_queue[%d]", port);
      expect_value(seen_start[port][4], packet->cells, "occ_start_cells[%d] of queue %d", port, queue);
      expect_value(seen_start[port][5], in_window, "occ_start_window[%d] of queue %d", port, queue);
      q->len -= packet->cells;
      q->elig -= packet->cells;
      if (q->beyond > 0) sbm_model_region_start(q, packet->cells);
      if (packet->tracked) {
        if (!in_window) track_bins[BIN_START_BELOW]++;
        track_drop_bottom(queue);
        if (window_from_track(queue) != 0) fail("testbench state: window of queue %d grew at a start", queue);
      }
      packet->status = PACKET_STARTED;
      deq->response_empty = 0;
      deq->beats_left = packet->cells;
      counts[QUERY_STARTS]++;
      /* the link memory advances its head and loads the next one */
      packet->unlinked = 1;
      head_hold_until[queue] = cycle + 1 + below(3);
      retire_if_done(head);
    }
  }
}

static void push_claim(int cycle, int queue, const struct sbm_decide_claim *claim, const int *named_ids) {
  struct claim *entry;
  if (claim_tail - claim_head >= CLAIMS) {
    fail("testbench claim table full");
    return;
  }
  entry = &claims[claim_tail % CLAIMS];
  memset(entry, 0, sizeof *entry);
  entry->queue = queue;
  entry->named = claim->named;
  for (int i = 0; i < claim->named; i++) entry->named_ids[i] = named_ids[i];
  entry->beyond = claim->beyond;
  entry->remaining = claim->beyond;
  entry->seq = commit_count[queue];
  entry->decision_cycle = cycle;
  entry->ready_cycle = cycle + 2 + below(knobs[KNOB_EVICT_DELAY] + 1);
  claim_tail++;
}

/* the victim port of an arrival, longest with the arrival counted, ties to the lower index */
static int best_port(int port, int cells) {
  int best = 0, best_length = -1;
  for (int p = 0; p < PORTS; p++) {
    int weight = port_len(p) + (p == port ? cells : 0);
    if (weight > best_length) {
      best_length = weight;
      best = p;
    }
  }
  return best;
}

static void decide(int cycle) {
  int reused = 0;

  memset(decision_pops, 0, sizeof decision_pops);
  memset(decision_region, 0, sizeof decision_region);
  memset(decision_beyond, 0, sizeof decision_beyond);

  for (int pipe = 0; pipe < PIPES; pipe++) {
    struct expected *expected = &expected_verdict[ring(cycle)][pipe];
    struct descriptor *descriptor = &accepted_descriptor[ring(cycle - 2)][pipe];
    struct sbm_decide_arrival arrival;
    static struct sbm_decide_result result;
    int code, queue, index;
    int best = -1, ties = 0;

    memset(expected, 0, sizeof *expected);
    if (!accepted_history[ring(cycle - 2)][pipe]) continue;

    for (int q = 0; q < QUEUES; q++) state.queue[q].lag_len = length_history[ring(cycle - 4)][q];
    memcpy(state.lag_resv, resv_history[ring(cycle - 4)], sizeof state.lag_resv);
    memcpy(state.resv, resv_history[ring(cycle)], sizeof state.resv);
    memcpy(state.alpha, alpha_history[ring(cycle)], sizeof state.alpha);

    arrival.port = descriptor->port;
    arrival.cls = descriptor->cls;
    arrival.length = descriptor->length;
    queue = arrival.port * CLASSES + arrival.cls;

    /* figures of the state this arrival sees */
    for (int p = 0; p < PORTS; p++) {
      int weight = port_len(p) + (p == arrival.port ? cells_of(arrival.length) : 0);
      if (weight > best) {
        best = weight;
        ties = 0;
      } else if (weight == best) {
        ties++;
      }
    }

    /* outstanding claims do not limit an offer: the model decides on a state
       without them, and their cells and the cells below are merged back */
    {
      static struct sbm_decide_state open;
      open = state;
      for (int q = 0; q < QUEUES; q++) {
        open.queue[q].beyond = 0;
        open.queue[q].cells_below = 0;
        open.queue[q].region_count = 0;
      }
      code = sbm_model_decide(&open, &arrival, &result);
      for (int q = 0; q < QUEUES && code >= 0; q++) {
        struct sbm_decide_queue *next = &result.next.queue[q];
        const struct sbm_decide_queue *now = &state.queue[q];
        int taken = next->beyond;
        int below = next->cells_below;
        decision_beyond[q] += taken;
        next->cells_below = now->cells_below;
        next->region_count = now->region_count;
        memcpy(next->region_owed, now->region_owed, sizeof(now->region_owed));
        memcpy(next->region_below, now->region_below, sizeof(now->region_below));
        if (taken > 0) sbm_model_region_claim(next, taken, below);
        next->beyond = now->beyond + taken;
      }
    }
    if (code == VERDICT_PUSHOUT || code == VERDICT_DROP_POLICY) {
      int victim = best_port(arrival.port, cells_of(arrival.length));
      int top = victim == arrival.port ? arrival.cls : CLASSES;
      for (int c = 0; c < top; c++)
        if (state.queue[victim * CLASSES + c].beyond > 0) {
          counts[QUERY_OUTSTANDING_OFFERS]++;
          break;
        }
    }
    counts[QUERY_DECISIONS]++;
    expected->valid = 1;
    expected->queue = queue;
    expected->length = arrival.length;
    expected->cells = result.cells;
    if (code < 0) {
      fail("model refused the state of decision cycle %d, pipe %d: %s", cycle, pipe, sbm_model_error());
      expected->code = -1;
      continue;
    }
    expected->code = code;
    expected->victim_port = result.victim_port;
    expected->victim_class = result.victim_class;
    memcpy(expected->claim, result.claim, sizeof expected->claim);

    if (code == VERDICT_PUSHOUT) {
      int victim = result.victim_port;
      int equal_classes = 0;
      counts[QUERY_PUSHOUTS]++;
      if (ties) counts[QUERY_PORT_TIES]++;
      if (result.beyond_decision) counts[QUERY_BEYOND_DECISIONS]++;
      {
        int same = 0, next = 0;
        for (int c = 0; c < CLASSES; c++) {
          same |= last_start_cycle[victim * CLASSES + c] == cycle;
          next |= last_start_cycle[victim * CLASSES + c] == cycle - 1;
        }
        counts[QUERY_MEETING_SAME] += same;
        counts[QUERY_MEETING_NEXT] += next;
      }
      for (int c = 0; c + 1 < CLASSES; c++)
        if (state.queue[victim * CLASSES + c].len > 0 &&
            state.queue[victim * CLASSES + c].len == state.queue[victim * CLASSES + c + 1].len)
          equal_classes = 1;
      if (equal_classes) counts[QUERY_CLASS_TIES]++;
      for (int c = 0; c < CLASSES; c++) if (state.resv[c] > 0) {
        counts[QUERY_RESV_DECISIONS]++;
        break;
      }
      for (int c = 0; c < CLASSES; c++) {
        const struct sbm_decide_claim *claim = &result.claim[c];
        int victim_queue = victim * CLASSES + c;
        struct sbm_decide_queue *q = &state.queue[victim_queue];
        int named_ids[WINDOW];
        int window_count = q->window_count;
        if (claim->named == 0 && claim->beyond == 0) continue;
        if (window_count == 0) window_bins[0]++;
        if (window_count == 1) window_bins[1]++;
        if (window_count == WINDOW - 1) window_bins[2]++;
        if (window_count == WINDOW) window_bins[3]++;
        if (claim->named > window_count) {
          fail("model named %d packets of queue %d with %d in the window", claim->named, victim_queue, window_count);
          continue;
        }
        if (track_count[victim_queue] == TRACK) track_bins[BIN_FULL_CLAIM]++;
        for (int i = 0; i < claim->named; i++) {
          int id = track_drop_top(victim_queue);
          named_ids[i] = id;
          if (packets[id].first_cell != q->window[window_count - 1 - i].first_cell)
            fail("testbench state: tracked entry %d of queue %d is not window entry %d", id, victim_queue, i);
          if (packets[id].status != PACKET_ELIGIBLE)
            fail("model named packet %d of queue %d twice", id, victim_queue);
          if (packets[id].refilled) track_bins[BIN_REFILLED_CLAIM]++;
          packets[id].status = PACKET_NAMED;
        }

        /* what is left lies in or under the new region */
        if (claim->beyond > 0 && track_count[victim_queue] > 0) {
          track_bins[BIN_BEYOND_DROP]++;
          if (packets[track_ids[victim_queue][track_count[victim_queue] - 1]].in_window)
            fail("testbench state: queue %d window not empty at a beyond-window claim", victim_queue);
          while (track_count[victim_queue] > 0) track_drop_top(victim_queue);
        }
        if (claim->named > 0 && packets[named_ids[0]].first_cell != claim->first_cell)
          fail("model's named first cell %d, top of the window %d", claim->first_cell,
               packets[named_ids[0]].first_cell);
        if (claim->beyond > 0) {
          /* a long packet right below the region cannot start */
          int head = head_packet(victim_queue);
          if (head >= 0 && packets[head].cells > 1) counts[QUERY_LONG_HEAD]++;
        }
        if (claim->named > 0 && window_count > claim->named) counts[QUERY_NAMED_BELOW]++;
        decision_pops[victim_queue] += claim->named;
        if (claim->beyond > 0) decision_region[victim_queue] = 1;
        if (last_claim_cycle[victim_queue] == cycle - 1) counts[QUERY_CLAIM_RUNS]++;
        last_claim_cycle[victim_queue] = cycle;
        push_claim(cycle, victim_queue, claim, named_ids);
      }
    } else if (code == VERDICT_DROP_POLICY) {
      counts[QUERY_DROPS]++;
    } else if (code == VERDICT_DROP_THRESHOLD) {
      counts[QUERY_THRESHOLD_DROPS]++;
    }
    for (int c = 0; c < CLASSES && !pushout_build; c++)
      if (state.alpha[c] != 0 && c == arrival.cls) counts[QUERY_ALPHA_DECISIONS]++;
    if (reused && result.visible > 0 && (code == VERDICT_ADMIT || code == VERDICT_PUSHOUT))
      counts[QUERY_SURPLUS_REUSE]++;
    if (code == VERDICT_PUSHOUT && result.surplus > 0) reused = 1;

    /* take the model's state, keep the window ids in step */
    {
      int kept[QUEUES];
      for (int q = 0; q < QUEUES; q++) kept[q] = state.queue[q].window_count;
      if (code == VERDICT_PUSHOUT)
        for (int c = 0; c < CLASSES; c++) kept[result.victim_port * CLASSES + c] -= result.claim[c].named;
      state = result.next;
      for (int q = 0; q < QUEUES; q++)
        if (state.queue[q].window_count != kept[q])
          fail("model window of queue %d holds %d entries, expected %d", q, state.queue[q].window_count, kept[q]);
    }

    if (code == VERDICT_ADMIT || code == VERDICT_PUSHOUT) {
      index = new_packet();
      if (index < 0) continue;
      packets[index].status = PACKET_FLIGHT;
      packets[index].queue = queue;
      packets[index].cells = result.cells;
      packets[index].cells_left = result.cells;
      packets[index].length = arrival.length;
      packets[index].pipe = pipe;
      packets[index].first_cell = pick_first_cell(index);
      packets[index].ready_cycle = cycle + 2 + below(knobs[KNOB_APPEND_DELAY] + 1);
      expected->id = index;
      if (append_tail[pipe] - append_head[pipe] >= 512) fail("testbench append queue full");
      else append_fifo[pipe][(append_tail[pipe]++) & 511] = index;
    }
  }
}

/* events that enter S(k) at the end of decision cycle k */
static void end_of_cycle(int cycle) {
  int remaining = 0;

  /* commits seen in k-1, pipe order */
  for (int pipe = 0; pipe < PIPES; pipe++) {
    int index = commits_seen[ring(cycle - 1)][pipe];
    struct sbm_decide_queue *q;
    struct packet *packet;
    int queue;
    if (index < 0) continue;
    packet = &packets[index];
    queue = packet->queue;
    for (int other = 0; other < pipe; other++) {
      int earlier = commits_seen[ring(cycle - 1)][other];
      if (earlier >= 0 && packets[earlier].queue == queue) {
        counts[QUERY_SAME_CYCLE_COMMITS]++;
        break;
      }
    }
    q = &state.queue[queue];
    packet->status = PACKET_ELIGIBLE;
    packet->seq = commit_count[queue]++;
    q->elig += packet->cells;
    if (!pushout_build) continue;
    q->commit_seq = (int)(commit_count[queue] & 0xffff);
    if (track_count[queue] >= WINDOW && q->beyond > 0) counts[QUERY_FALLOFF_REGION]++;
    if (track_count[queue] == TRACK) {
      track_drop_bottom(queue);
      track_bins[BIN_FALLOFF]++;
    }
    track_add(queue, index);
  }

  /* dequeue frees */
  state.free_cells += credit_history[ring(cycle - read_latency - 1)];
  credit_history[ring(cycle - read_latency - 1)] = 0;

  /* eviction reports of k-1 */
  for (int i = 0; i < report_count; i++) {
    struct report *report = &reports[i];
    struct sbm_decide_queue *q;
    if (report->cycle > cycle - 1) {
      reports[remaining++] = *report;
      continue;
    }
    q = &state.queue[report->queue];
    if (report->beyond) {
      /* the straddler's cells go first to the later claims of the queue */
      int later = q->beyond - report->covered;
      int credit = report->surplus < later ? report->surplus : later;
      int surplus = report->surplus - credit;
      if (credit > 0) counts[QUERY_CREDITS]++;
      carry[report->queue] += credit;
      q->beyond -= report->covered + credit;
      sbm_model_region_pay(q, report->covered + credit);
      q->len -= surplus;
      q->elig -= surplus;
      sbm_model_region_surplus(q, surplus);
      state.free_cells += surplus;
      if (q->beyond < 0) fail("testbench state: X(%d) below zero", report->queue);
      if (q->beyond == 0 && q->region_count != 0)
        fail("testbench state: queue %d region entries left with nothing outstanding", report->queue);
    }
    if (packets[report->packet].tracked)
      fail("queue %d: evicted packet at first cell %d is still tracked", report->queue,
           packets[report->packet].first_cell);
    packets[report->packet].status = PACKET_EVICTED;
    retire_if_done(report->packet);
  }
  report_count = remaining;

  /* refill, the windows are the tops of the tracked lists again */
  for (int queue = 0; queue < QUEUES && pushout_build; queue++)
    if (window_from_track(queue) > 0) track_bins[BIN_REFILL]++;

  for (int q = 0; q < QUEUES; q++) length_history[ring(cycle)][q] = state.queue[q].len;
}

/* end of cycle k, compare what was seen and run decision cycle k */
int tb_decision_cycle(int cycle) {
  cycle_now = cycle;
  check_outputs(cycle);

  /* handshakes and commits of this cycle */
  for (int pipe = 0; pipe < PIPES; pipe++) {
    int accepted = presented[pipe] && ((seen_ready >> pipe) & 1);
    accepted_history[ring(cycle)][pipe] = accepted;
    if (accepted) {
      accepted_descriptor[ring(cycle)][pipe] = current[pipe];
      presented[pipe] = 0;
    }
    commits_seen[ring(cycle)][pipe] = drive_append[pipe] && drive_append_last[pipe] ? drive_append_packet[pipe] : -1;
  }
  previous_ready_expected = !drive_tree_afull && !drive_claim_afull;

  /* resv driven in k-1 is used by the decisions of k */
  memcpy(resv_history[ring(cycle)], resv_previous, sizeof resv_previous);
  memcpy(alpha_history[ring(cycle)], alpha_previous, sizeof alpha_previous);

  apply_starts(cycle);
  decide(cycle);
  check_decisions(cycle);
  end_of_cycle(cycle);
  return checks_failed;
}

/* every claim served by the end */
int tb_decision_finish(void) {
  if (claim_head != claim_tail || report_count != 0) fail("claims still open at the end of the test");
  return checks_failed;
}

/* a free-text failure from the testbench */
void tb_decision_fail(const char *text) { fail("%s", text); }
void tb_decision_pass(void) { checks_passed++; }
