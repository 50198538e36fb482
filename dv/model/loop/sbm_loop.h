#ifndef SBM_LOOP_H
#define SBM_LOOP_H

#include <stdint.h>

#define LOOP_PORTS 8
#define LOOP_CLASSES 8
#define LOOP_QUEUES (LOOP_PORTS * LOOP_CLASSES)
#define LOOP_PIPES 4
#define LOOP_POSITIONS 4
#define LOOP_PATTERNS 27
#define LOOP_SUBSETS 8
#define LOOP_WINDOW 16
#define LOOP_BLOCK 8
#define LOOP_EXTENSION (2 * LOOP_BLOCK)
#define LOOP_MAX_CELLS 72
#define LOOP_MAX_TAKEN 160
#define LOOP_VERDICT_BOUND 8
#define LOOP_DECIDE_OFFSET 2
#define LOOP_VERDICT_OFFSET 2
#define LOOP_LAST_DECISION (LOOP_VERDICT_BOUND - LOOP_VERDICT_OFFSET)
#define LOOP_PAIR_SATURATION 1023
#define LOOP_MAX_READS 64

enum loop_verdict {
    LOOP_ADMIT = 0,
    LOOP_PUSHOUT = 1,
    LOOP_DROP = 2
};

enum loop_cause {
    CAUSE_NONE = 0,
    CAUSE_SURPLUS,
    CAUSE_DROP,
    CAUSE_CLASS_EMPTIED,
    CAUSE_TWO_CLASSES,
    CAUSE_WINDOW_SHORT,
    CAUSE_COMPLEX,
    CAUSE_COUNT
};

extern const char *const loop_cause_name[CAUSE_COUNT];

typedef struct {
    uint32_t id;
    int cells;
    int partial;
} loop_entry;

typedef struct {
    loop_entry *ring;
    int64_t capacity;
    int64_t head;
    int64_t tail;
    int len;
    int elig;
    int partial_cells;
    int straddlers;
    int window;
    int64_t frontier;
    int inflight_entries;
    uint32_t epoch;
} loop_queue;

typedef struct {
    int queue;
    int64_t low;
    int64_t high;
    uint32_t epoch;
    int64_t ready_cycle;
} loop_read;

typedef struct {
    int queue;
    uint32_t id;
    int64_t report_cycle;
} loop_straddler;

typedef struct {
    int num_cells;
    int free;
    int plen[LOOP_PORTS];
    int resv[LOOP_CLASSES];
    int started_cells;
    uint32_t next_id;
    loop_queue queue[LOOP_QUEUES];
    loop_read reads[LOOP_MAX_READS];
    int read_count;
    int read_latency;
    int reads_per_cycle;
    int refill_pointer;
    loop_straddler *straddler;
    int straddler_count;
    int straddler_capacity;
    int report_latency;
    int most_straddlers;
    int extension_queue;
    int extension_pipe;
    uint64_t extension_sequence;
} loop_state;

typedef struct {
    int pipe;
    int cells;
    int port;
    int cls;
    int hold;
    int64_t accept_cycle;
    uint64_t sequence;
} loop_arrival;

/* one class of a take: whole entries from the top, then part of the next */
typedef struct {
    int queue;
    int entries;
    int below;
    int split_cells;
    int split_below;
    int cells;
} loop_class_take;

typedef struct {
    int verdict;
    int victim_port;
    int victim_class;
    int visible;
    int deficit;
    int take;
    int surplus;
    int class_count;
    loop_class_take classes[LOOP_CLASSES];
    int taken_count;
    uint32_t taken[LOOP_MAX_TAKEN];
    int fallback;
} loop_result;

/* cover of one arrival on one candidate port at one offset */
typedef struct {
    int drop;
    int complex;
    int short_window;
    int cls;
    int classes;
    int below;
    int take;
    int surplus;
    int emptied;
    int short_class;
    int short_offset;
} loop_cover;

typedef struct {
    int count;
    loop_arrival arrival[LOOP_POSITIONS];
    int may_defer[LOOP_POSITIONS];

    /* upfront, from the descriptors */
    int own_increment[LOOP_POSITIONS][LOOP_PORTS];
    int pattern_constant[LOOP_POSITIONS][LOOP_PORTS][LOOP_PORTS][LOOP_PATTERNS];

    /* free prefix */
    int free_before[LOOP_POSITIONS];
    int visible[LOOP_POSITIONS];
    int admit[LOOP_POSITIONS];
    int deficit[LOOP_POSITIONS];

    /* pair compares and victim chain */
    uint8_t beats[LOOP_POSITIONS][LOOP_PORTS][LOOP_PORTS][LOOP_PATTERNS];
    int victim[LOOP_POSITIONS];

    /* covers */
    int length_adjust[LOOP_POSITIONS][LOOP_QUEUES];
    int lowest_class[LOOP_POSITIONS][LOOP_PORTS];
    loop_cover cover[LOOP_POSITIONS][LOOP_PORTS][LOOP_SUBSETS];

    /* position 1 on the outcome of position 0 */
    int second_taken[LOOP_CLASSES];
    int chain_victim;
    int chain_error;

    /* commit */
    int committed;
    int dropped_mask;
    int blocked_ports;
    int fallback_position;
    int cause;
    int short_queue;
    int extension_request;
    int extension_busy;
    loop_result result[LOOP_POSITIONS];
} loop_cycle;

typedef struct {
    int corrupt_pattern;
} loop_options;

extern loop_options loop_option;

/* state */
void loop_state_init(loop_state *state, int num_cells, int read_latency, int reads_per_cycle,
                     int report_latency);
void loop_state_free(loop_state *state);
int loop_queue_packets(const loop_queue *queue);
int loop_queue_whole(const loop_queue *queue);
int loop_window_limit(const loop_state *state, int queue);
void loop_extension_grant(loop_state *state, int queue, const loop_arrival *arrival);
void loop_extension_release(loop_state *state);
const loop_entry *loop_queue_at(const loop_queue *queue, int64_t index);
void loop_prefill(loop_state *state, int queue, int cells);
void loop_admit(loop_state *state, const loop_arrival *arrival);
void loop_commit(loop_state *state, int queue, int cells);
int loop_start_head(loop_state *state, int queue);
void loop_apply(loop_state *state, const loop_arrival *arrival, const loop_result *result,
                int64_t cycle);
int loop_report_straddlers(loop_state *state, int64_t cycle);
void loop_refill_arrive(loop_state *state, int64_t cycle);
void loop_refill_issue(loop_state *state, int64_t cycle, const uint8_t *urgent);
int loop_check_state(const loop_state *state, int full, char *message, int size);
int loop_offer(const loop_state *state, int queue, int len, int elig);

/* decision loop */
void loop_evaluate(const loop_state *state, loop_cycle *cycle, int64_t now);

/* serial references: the exact policy, and the same policy on the loop's own
   view with straddler cells still held */
void loop_serial_decide(const loop_state *state, const loop_arrival *arrival, loop_result *result);
void loop_view_decide(const loop_state *state, const loop_arrival *arrival, int fallback,
                      loop_result *result);
int loop_results_differ(const loop_result *a, const loop_result *b);
int loop_results_differ_in_cells(const loop_result *a, const loop_result *b);
void loop_result_format(const loop_result *result, char *text, int size);

#endif
