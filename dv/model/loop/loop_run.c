#include "sbm_loop.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NUM_CELLS 65536
#define SKID_DEPTH 2
#define PIPE_CAPACITY (2 + SKID_DEPTH)
#define SOURCE_DEPTH 4096
#define FREE_RING 256
#define COMMIT_DEPTH 256
#define RESV_LAG 4
#define LAG_RING 8
#define BYTES_PER_CYCLE 62.5
#define WIRE_OVERHEAD 20
#define EXIT_CHECK 2
#define EXIT_MISMATCH 3
#define CHAOS_LARGE 5
#define REPORT_LATENCY 24

enum length_mix {
    LENGTHS_FIXED,
    LENGTHS_STRESS,
    LENGTHS_JUMBO_SMALL,
    LENGTHS_WIDE,
    LENGTHS_CHAOS
};

enum class_mix {
    CLASSES_ALL,
    CLASSES_ABOVE_ZERO,
    CLASSES_TOP,
    CLASSES_STRESS
};

enum port_mix {
    PORTS_UNIFORM,
    PORTS_FROM_TWO,
    PORTS_FROM_ONE,
    PORTS_PHASES,
    PORTS_CHAOS
};

enum fill_mode {
    FILL_CLASS_ZERO,
    FILL_TIED,
    FILL_HOT,
    FILL_STRESS,
    FILL_SMALL_VICTIMS,
    FILL_WIDE,
    FILL_CHAOS,
    FILL_STRADDLE
};

typedef struct {
    const char *name;
    int bytes;
    int lengths;
    int classes;
    int ports;
    int fill;
    double egress_rate;
    int reservations;
    int decision_budget;
    int eviction_budget;
    int check_ready;
    int check_inversions;
} scenario;

/* departures of a scenario from its base traffic */
typedef struct {
    const char *name;
    const char *base;
    int port;
    int cls;
    int victim_cells;
    int alternate;
    int egress_port;
    double egress_rate;
    int64_t jumbo_at;
    int report_latency;
    int seed_offset;
    int64_t cycles;
    const char *script;
    int exact;
    int budgets;
    double fallback_budget;
    int strict;
} variant;

/* base budgets a variant keeps */
#define KEEP_DECISIONS 1
#define KEEP_EVICTIONS 2
#define KEEP_READY 4
#define KEEP_ALL 7

static const scenario scenarios[] = {
    {"target1", 129, LENGTHS_FIXED, CLASSES_ABOVE_ZERO, PORTS_UNIFORM, FILL_CLASS_ZERO, 0.0, 0, 1,
     0, 1, 0},
    {"line64_equal", 64, LENGTHS_FIXED, CLASSES_ABOVE_ZERO, PORTS_UNIFORM, FILL_CLASS_ZERO, 0.0, 0,
     1, 0, 0, 0},
    {"tied64", 64, LENGTHS_FIXED, CLASSES_TOP, PORTS_FROM_TWO, FILL_TIED, 0.0, 0, 1, 0, 0, 0},
    {"tied129", 129, LENGTHS_FIXED, CLASSES_TOP, PORTS_FROM_TWO, FILL_TIED, 0.0, 0, 1, 0, 0, 0},
    {"hot_queue", 64, LENGTHS_FIXED, CLASSES_TOP, PORTS_FROM_ONE, FILL_HOT, 0.0, 0, 1, 1, 0, 0},
    {"hot_queue129", 129, LENGTHS_FIXED, CLASSES_TOP, PORTS_FROM_ONE, FILL_HOT, 0.0, 0, 1, 1, 0,
     0},
    {"stress_mix", 0, LENGTHS_STRESS, CLASSES_STRESS, PORTS_PHASES, FILL_STRESS, 0.1, 0, 0, 0, 0,
     1},
    {"fallback_jumbo", 0, LENGTHS_JUMBO_SMALL, CLASSES_TOP, PORTS_FROM_ONE, FILL_SMALL_VICTIMS, 0.0,
     0, 0, 0, 0, 0},
    {"random_resv", 0, LENGTHS_WIDE, CLASSES_ALL, PORTS_UNIFORM, FILL_WIDE, 0.15, 1, 0, 0, 0, 0},
};

#define SCENARIO_COUNT ((int)(sizeof scenarios / sizeof scenarios[0]))

/* traffic that only the variants below run */
static const scenario variant_bases[] = {
    {"chaos", 0, LENGTHS_CHAOS, CLASSES_ALL, PORTS_CHAOS, FILL_CHAOS, 0.05, 1, 0, 0, 0, 0},
    {"scripted", 0, LENGTHS_FIXED, CLASSES_TOP, PORTS_UNIFORM, FILL_STRADDLE, 0.0, 0, 0, 0, 0, 0},
};

/* a 72-cell arrival meets the full window above S, then a 2-cell class 0
   arrival for port 0 follows (cycle:pipe:bytes:port:class) */
static const char dr17_script[] = "0:0:9216:1:7,3:1:129:0:0";

static const variant variants[] = {
    {"own_port_drop", "hot_queue", 0, 0, 0, 0, -1, -1.0, -1, 0, 0, 0, NULL, 0, KEEP_DECISIONS,
     -1.0, 1},
    {"target1_3cell", "target1", -1, -1, 3, 0, -1, -1.0, -1, 0, 0, 0, NULL, 0, KEEP_ALL, -1.0, 1},
    {"chaos1", "chaos", -1, -1, 0, 0, -1, -1.0, -1, 0, 0, 0, NULL, 0, KEEP_ALL, -1.0, 1},
    {"chaos2", "chaos", -1, -1, 0, 0, -1, -1.0, -1, 0, 1, 0, NULL, 0, KEEP_ALL, -1.0, 1},
    {"chaos3", "chaos", -1, -1, 0, 0, -1, -1.0, -1, 0, 2, 0, NULL, 0, KEEP_ALL, -1.0, 1},
    {"hot_queue_jumbo", "hot_queue", -1, -1, 0, 1, 0, 0.5, 1000, 0, 0, 0, NULL, 0, 0, 1.0, 1},
    {"late_report", "fallback_jumbo", -1, -1, 0, 0, 0, 0.5, -1, 300, 0, 0, NULL, 0, KEEP_ALL,
     -1.0, 1},
    {"dr17", "scripted", -1, -1, 0, 0, -1, -1.0, -1, 0, 0, 64, dr17_script, 1, 0, -1.0, 1},
};

#define VARIANT_COUNT ((int)(sizeof variants / sizeof variants[0]))

/* scenarios that still fail, each with the reason, up to the empty entry */
static const struct {
    const char *name;
    const char *reason;
} known_failures[] = {
    {NULL, NULL},
};

static const variant plain = {NULL, NULL, -1, -1, 0, 0, -1, -1.0, -1, 0, 0, 0, NULL, 0, KEEP_ALL,
                              -1.0, 0};

/* the variant of the scenario being run */
static const variant *active = &plain;

static const int stress_bytes[] = {64, 129, 576, 1500, 9216};
static const int wide_bytes[] = {64, 65, 129, 200, 256, 576, 1500, 4000, 9000, 9216};
static const int stress_classes[] = {0, 3, 7};
static const int reservation[LOOP_CLASSES] = {0, 0, 0, 64, 0, 200, 0, 0};

#define COUNT_OF(array) ((int)(sizeof array / sizeof array[0]))

typedef struct {
    int64_t cycles;
    uint64_t seed;
    int read_latency;
    int reads_per_cycle;
    int report_latency;
    int delivery_latency;
    int read_out_latency;
    int guard_rate;
    double egress_rate;
    int verbose;
} run_options;

typedef struct {
    loop_arrival entry[PIPE_CAPACITY];
    int count;
    loop_arrival source[SOURCE_DEPTH];
    int source_head;
    int source_count;
    double next_time;
    int64_t deliver_free;
    int64_t commit_cycle[COMMIT_DEPTH];
    int commit_queue[COMMIT_DEPTH];
    int commit_cells[COMMIT_DEPTH];
    int commit_head;
    int commit_count;
} pipe_state;

typedef struct {
    int64_t cycles;
    int64_t offered;
    int64_t source_overflow;
    int64_t decisions;
    int64_t admits;
    int64_t pushouts;
    int64_t drops;
    int64_t fallbacks;
    int64_t inversions;
    int64_t evicted;
    int64_t deferrals[CAUSE_COUNT];
    int64_t ready_cycles;
    int64_t ready_pipe_cycles;
    int64_t full_cycles;
    int64_t full_committed;
    int64_t bound_violations;
    int64_t alternation_breaks;
    int64_t dequeue_starts;
    int64_t starts_refused;
    int64_t extension_busy;
    int64_t longest_refusal;
    int most_straddlers;
    int inexact;
    int64_t free_sum;
    int worst_latency;
    int mismatch;
    int check_failed;
    int last_victim;
    int rounds;
} run_stats;

/* random numbers */

static uint64_t random_state;

static uint64_t random_next(void)
{
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return random_state * 0x2545F4914F6CDD1DULL;
}

static int random_below(int limit) { return (int)((random_next() >> 33) % (uint64_t)limit); }

static double random_unit(void) { return (double)(random_next() >> 11) / 9007199254740992.0; }

static int cells_of(int bytes) { return (bytes + 127) >> 7; }

/* traffic */

static int pick_port(const scenario *sc, int64_t cycle, int64_t cycles)
{
    if (active->port >= 0)
        return active->port;
    switch (sc->ports) {
    case PORTS_FROM_TWO:
        return 2 + random_below(6);
    case PORTS_CHAOS:
        return random_below(4) == 0 ? random_below(2) : 2 + random_below(6);
    case PORTS_FROM_ONE:
        return 1 + random_below(7);
    case PORTS_PHASES: {
        int phase = (int)(cycle * 4 / cycles);
        if (phase == 1)
            return 2 + random_below(6);
        if (phase == 2)
            return random_unit() < 0.5 ? 0 : 1 + random_below(7);
        if (phase == 3) {
            double total = 0.0;
            for (int port = 0; port < LOOP_PORTS; port++)
                total += 1.0 / (port + 1);
            double pick = random_unit() * total;
            for (int port = 0; port < LOOP_PORTS; port++) {
                pick -= 1.0 / (port + 1);
                if (pick < 0.0)
                    return port;
            }
            return LOOP_PORTS - 1;
        }
        return random_below(LOOP_PORTS);
    }
    default:
        return random_below(LOOP_PORTS);
    }
}

static int pick_class(const scenario *sc)
{
    if (active->cls >= 0)
        return active->cls;
    switch (sc->classes) {
    case CLASSES_TOP:
        return LOOP_CLASSES - 1;
    case CLASSES_STRESS:
        return stress_classes[random_below(COUNT_OF(stress_classes))];
    case CLASSES_ABOVE_ZERO:
        return 1 + random_below(LOOP_CLASSES - 1);
    default:
        return random_below(LOOP_CLASSES);
    }
}

static int pick_bytes(const scenario *sc)
{
    switch (sc->lengths) {
    case LENGTHS_STRESS:
        return stress_bytes[random_below(COUNT_OF(stress_bytes))];
    case LENGTHS_JUMBO_SMALL:
        return random_below(2) ? 9216 : 64;
    case LENGTHS_WIDE:
        return wide_bytes[random_below(COUNT_OF(wide_bytes))];
    case LENGTHS_CHAOS: {
        /* mostly small packets, 0.5 % large, half of them jumbo */
        int pick = random_below(1000);
        if (pick >= CHAOS_LARGE)
            return random_below(4) ? 64 : 129 + random_below(300);
        if (pick < CHAOS_LARGE / 2)
            return 9216;
        return 1 + random_below(9216);
    }
    default:
        return sc->bytes;
    }
}

static void push_source(pipe_state *pipe, int index, int bytes, int port, int cls,
                        uint64_t *sequence)
{
    int slot = (pipe->source_head + pipe->source_count++) % SOURCE_DEPTH;
    loop_arrival *arrival = &pipe->source[slot];
    memset(arrival, 0, sizeof *arrival);
    arrival->pipe = index;
    arrival->cells = cells_of(bytes);
    arrival->port = port;
    arrival->cls = cls;
    arrival->sequence = (*sequence)++;
}

static void generate_script(pipe_state *pipe, int index, int64_t cycle, run_stats *stats,
                            uint64_t *sequence)
{
    const char *cursor = active->script;
    while (*cursor) {
        long long at;
        int source, bytes, port, cls, used = 0;
        if (sscanf(cursor, "%lld:%d:%d:%d:%d%n", &at, &source, &bytes, &port, &cls, &used) != 5) {
            fprintf(stderr, "loop_run: bad script at \"%s\"\n", cursor);
            exit(1);
        }
        if (at == cycle && source == index && pipe->source_count < SOURCE_DEPTH) {
            push_source(pipe, index, bytes, port, cls, sequence);
            stats->offered++;
        }
        cursor += used;
        if (*cursor == ',')
            cursor++;
    }
}

static int64_t jumbo_pending;

static void generate(const scenario *sc, pipe_state *pipe, int index, int64_t cycle,
                     int64_t cycles, run_stats *stats, uint64_t *sequence)
{
    if (active->script) {
        generate_script(pipe, index, cycle, stats, sequence);
        return;
    }
    while (pipe->next_time <= (double)cycle) {
        int bytes = pick_bytes(sc);
        if (index == 0 && jumbo_pending >= 0 && cycle >= jumbo_pending) {
            bytes = 9216;
            jumbo_pending = -1;
        }
        pipe->next_time += (bytes + WIRE_OVERHEAD) / BYTES_PER_CYCLE;
        stats->offered++;
        if (pipe->source_count == SOURCE_DEPTH) {
            stats->source_overflow++;
            continue;
        }
        int port = pick_port(sc, cycle, cycles);
        push_source(pipe, index, bytes, port, pick_class(sc), sequence);
    }
}

/* the buffer full before the first cycle of a round */

static void fill_queue(loop_state *state, int queue, int cells, int packet_cells)
{
    int turn = 0;
    while (cells > 0) {
        int size = packet_cells;
        if (active->alternate)
            size = 1 + (turn++ & 1);
        if (size > cells)
            size = cells;
        loop_prefill(state, queue, size);
        cells -= size;
    }
}

static void fill_random(loop_state *state, int queue, int cells, const int *bytes, int count)
{
    while (cells > 0) {
        int size = cells_of(bytes[random_below(count)]);
        if (size > cells)
            size = cells;
        loop_prefill(state, queue, size);
        cells -= size;
    }
}

/* one-cell packets with a large one now and then, so fallbacks straddle */
static void fill_small_victims(loop_state *state, int queue, int cells)
{
    while (cells > 0) {
        int size = random_below(10) == 0 ? 2 + random_below(LOOP_MAX_CELLS - 1) : 1;
        if (size > cells)
            size = cells;
        loop_prefill(state, queue, size);
        cells -= size;
    }
}

static int victim_cells_option;

static void prefill(const scenario *sc, loop_state *state)
{
    int victim = victim_cells_option  ? victim_cells_option
                 : active->victim_cells ? active->victim_cells
                                        : cells_of(sc->bytes);
    int share;
    switch (sc->fill) {
    case FILL_HOT:
        fill_queue(state, 0, NUM_CELLS, victim);
        break;
    case FILL_TIED:
        fill_queue(state, 0 * LOOP_CLASSES, NUM_CELLS / 2, victim);
        fill_queue(state, 1 * LOOP_CLASSES, NUM_CELLS / 2, victim);
        break;
    case FILL_STRESS:
        share = NUM_CELLS / (LOOP_PORTS * COUNT_OF(stress_classes));
        for (int port = 0; port < LOOP_PORTS; port++)
            for (int index = 0; index < COUNT_OF(stress_classes); index++)
                fill_random(state, port * LOOP_CLASSES + stress_classes[index], share,
                            stress_bytes, COUNT_OF(stress_bytes));
        fill_queue(state, 0, state->free, 1);
        break;
    case FILL_SMALL_VICTIMS:
        fill_small_victims(state, 0, NUM_CELLS / 2);
        share = (NUM_CELLS / 2) / (LOOP_PORTS - 1);
        for (int port = 1; port < LOOP_PORTS; port++)
            fill_queue(state, port * LOOP_CLASSES + 1, share, 2);
        fill_queue(state, 0, state->free, 1);
        break;
    case FILL_WIDE:
        share = NUM_CELLS / LOOP_QUEUES;
        for (int queue = 0; queue < LOOP_QUEUES; queue++)
            fill_random(state, queue, share, wide_bytes, COUNT_OF(wide_bytes));
        break;
    case FILL_CHAOS:
        fill_small_victims(state, 0, NUM_CELLS / 4);
        fill_small_victims(state, 1, NUM_CELLS / 8);
        fill_small_victims(state, 8, NUM_CELLS / 4);
        fill_small_victims(state, 8 + 3, NUM_CELLS / 8);
        for (int port = 2; port < LOOP_PORTS; port++)
            fill_small_victims(state, port * LOOP_CLASSES + random_below(LOOP_CLASSES),
                               state->free / 8);
        fill_small_victims(state, 2, state->free);
        break;
    case FILL_STRADDLE:
        /* queue 0 ends in H(5), S(72), P(54) and sixteen one-cell packets,
           a full window above P */
        fill_queue(state, 0, 30000, 1);
        loop_prefill(state, 0, 5);
        loop_prefill(state, 0, 72);
        loop_prefill(state, 0, 54);
        fill_queue(state, 0, LOOP_WINDOW, 1);
        for (int port = 1; port < LOOP_PORTS; port++)
            fill_queue(state, port * LOOP_CLASSES, state->free / (LOOP_PORTS - port), 2);
        break;
    default:
        for (int port = 0; port < LOOP_PORTS; port++)
            fill_queue(state, port * LOOP_CLASSES, NUM_CELLS / LOOP_PORTS, victim);
        break;
    }
    if (sc->reservations)
        for (int cls = 0; cls < LOOP_CLASSES; cls++)
            state->resv[cls] = reservation[cls];
}

/* a round ends when the class 0 backlog runs low or the fed ports catch up
   with the victims */
static int premise_holds(const scenario *sc, const loop_state *state)
{
    int margin = 2 * LOOP_MAX_CELLS;
    int backlog = 0;
    switch (sc->fill) {
    case FILL_CLASS_ZERO:
        for (int port = 0; port < LOOP_PORTS; port++)
            backlog += state->queue[port * LOOP_CLASSES].len;
        return backlog > NUM_CELLS / 16;
    case FILL_TIED: {
        int low = state->plen[0] < state->plen[1] ? state->plen[0] : state->plen[1];
        for (int port = 2; port < LOOP_PORTS; port++)
            if (state->plen[port] + margin >= low)
                return 0;
        return 1;
    }
    case FILL_HOT:
    case FILL_SMALL_VICTIMS:
        for (int port = 1; port < LOOP_PORTS; port++)
            if (state->plen[port] + margin >= state->plen[0])
                return 0;
        return state->queue[0].len > NUM_CELLS / 16;
    default:
        return 1;
    }
}

static void print_arrival(const loop_arrival *arrival, int position)
{
    printf("  arrival: position %d pipe %d port %d class %d cells %d hold %d accepted %lld\n",
           position, arrival->pipe, arrival->port, arrival->cls, arrival->cells, arrival->hold,
           (long long)arrival->accept_cycle);
}

static int compare_arrivals(const void *left, const void *right)
{
    const loop_arrival *a = left;
    const loop_arrival *b = right;
    if (a->accept_cycle != b->accept_cycle)
        return a->accept_cycle < b->accept_cycle ? -1 : 1;
    return a->pipe - b->pipe;
}

/* the command line, then the scenario, then the default */
static int effective_report_latency(const run_options *options)
{
    if (options->report_latency)
        return options->report_latency;
    return active->report_latency ? active->report_latency : REPORT_LATENCY;
}

/* the loop commits at least the two oldest pipe heads that are due each
   cycle (positions 0 and 1). The pipes are ready only if every descriptor
   held, with one more in each pipe, still reaches its last decision cycle
   when the loop decides no more than that. */
static int rate_holds(const pipe_state *pipe, int accepting, int rate, int64_t now)
{
    int64_t accept[LOOP_PIPES][PIPE_CAPACITY];
    int count[LOOP_PIPES];
    int head[LOOP_PIPES] = {0};
    int left = 0;

    for (int p = 0; p < LOOP_PIPES; p++) {
        count[p] = pipe[p].count;
        for (int slot = 0; slot < count[p]; slot++)
            accept[p][slot] = pipe[p].entry[slot].accept_cycle;
        if (accepting & (1 << p)) {
            if (count[p] == PIPE_CAPACITY)
                return 0;
            accept[p][count[p]++] = now;
        }
        left += count[p];
    }

    for (int64_t cycle = now; left > 0; cycle++) {
        int decided = 0;
        for (int slot = 0; slot < rate; slot++) {
            int oldest = -1;
            for (int p = 0; p < LOOP_PIPES; p++) {
                if (head[p] == count[p] || (decided & (1 << p)) ||
                    accept[p][head[p]] + LOOP_DECIDE_OFFSET > cycle)
                    continue;
                if (oldest < 0 || accept[p][head[p]] < accept[oldest][head[oldest]])
                    oldest = p;
            }
            if (oldest < 0)
                break;
            if (cycle > accept[oldest][head[oldest]] + LOOP_LAST_DECISION)
                return 0;
            head[oldest]++;
            decided |= 1 << oldest;
            left--;
        }
    }
    return 1;
}

static void run_scenario(const scenario *sc, const run_options *options, int index,
                         run_stats *stats)
{
    static loop_state state;
    static loop_cycle cycle;
    static pipe_state pipe[LOOP_PIPES];
    int free_ring[FREE_RING];
    int length_lag[LAG_RING][LOOP_QUEUES];
    double next_start[LOOP_PORTS];
    uint8_t urgent[LOOP_QUEUES];
    int64_t refused_since[LOOP_QUEUES];
    uint64_t sequence = 0;
    double egress_rate = options->egress_rate >= 0.0   ? options->egress_rate
                         : active->egress_rate >= 0.0 ? active->egress_rate
                                                      : sc->egress_rate;
    int report_latency = effective_report_latency(options);
    int64_t cycles = options->cycles;
    if (active->cycles > 0 && active->cycles < cycles)
        cycles = active->cycles;
    loop_arrival held[LOOP_PIPES * PIPE_CAPACITY];
    int held_count;
    char text[2048];

    memset(stats, 0, sizeof *stats);
    random_state = (options->seed + (uint64_t)active->seed_offset) * 0x9E3779B97F4A7C15ULL +
                   (uint64_t)index * 7919 + 1;
    jumbo_pending = active->jumbo_at;
    int64_t now = 0;

    /* rounds, each from a full buffer */
    while (now < cycles && !stats->mismatch && !stats->check_failed) {
        memset(pipe, 0, sizeof pipe);
        memset(free_ring, 0, sizeof free_ring);
        memset(length_lag, 0, sizeof length_lag);
        stats->last_victim = -1;
        stats->rounds++;
        for (int queue = 0; queue < LOOP_QUEUES; queue++)
            refused_since[queue] = -1;

        loop_state_init(&state, NUM_CELLS, options->read_latency, options->reads_per_cycle,
                        report_latency);
        prefill(sc, &state);
        for (int port = 0; port < LOOP_PORTS; port++)
            next_start[port] = (double)now;
        for (int p = 0; p < LOOP_PIPES; p++)
            pipe[p].next_time = (double)now + random_unit() * 2.0;

        if (loop_check_state(&state, 1, text, sizeof text)) {
            printf("%s: prefill: %s\n", sc->name, text);
            stats->check_failed = 1;
            loop_state_free(&state);
            return;
        }

        for (; now < cycles; now++) {
            /* events entering the state at the start of the cycle */
            loop_report_straddlers(&state, now);
            for (int p = 0; p < LOOP_PIPES; p++) {
                pipe_state *source = &pipe[p];
                while (source->commit_count > 0 && source->commit_cycle[source->commit_head] <= now) {
                    loop_commit(&state, source->commit_queue[source->commit_head],
                                source->commit_cells[source->commit_head]);
                    source->commit_head = (source->commit_head + 1) % COMMIT_DEPTH;
                    source->commit_count--;
                }
            }
            loop_refill_arrive(&state, now);
            int freed = free_ring[now % FREE_RING];
            free_ring[now % FREE_RING] = 0;
            state.free += freed;
            state.started_cells -= freed;

            /* dequeue starts, strict priority */
            if (egress_rate > 0.0) {
                for (int port = 0; port < LOOP_PORTS; port++) {
                    if (next_start[port] > (double)now ||
                        (active->egress_port >= 0 && port != active->egress_port))
                        continue;
                    for (int cls = LOOP_CLASSES - 1; cls >= 0; cls--) {
                        int queue = port * LOOP_CLASSES + cls;
                        const loop_queue *q = &state.queue[queue];
                        if (q->tail == q->head)
                            continue;
                        int cells = loop_start_head(&state, queue);
                        if (cells == 0) {
                            stats->starts_refused++;
                            if (refused_since[queue] < 0)
                                refused_since[queue] = now;
                            if (now - refused_since[queue] + 1 > stats->longest_refusal)
                                stats->longest_refusal = now - refused_since[queue] + 1;
                        } else {
                            refused_since[queue] = -1;
                        }
                        if (cells > 0) {
                            stats->dequeue_starts++;
                            for (int cell = 0; cell < cells; cell++)
                                free_ring[(now + options->read_out_latency + cell) % FREE_RING]++;
                            double gap = cells / egress_rate;
                            next_start[port] = (double)now + (gap > cells ? gap : cells);
                        }
                        break;
                    }
                }
            }

            /* ingress: ready from the registers of the cycle */
            int all_ready = 1;
            int ready = rate_holds(pipe, (1 << LOOP_PIPES) - 1, options->guard_rate, now);
            for (int p = 0; p < LOOP_PIPES; p++) {
                pipe_state *source = &pipe[p];
                all_ready &= ready;
                stats->ready_pipe_cycles += ready;
                generate(sc, source, p, now, cycles, stats, &sequence);
                if (ready && source->source_count > 0) {
                    loop_arrival arrival = source->source[source->source_head];
                    source->source_head = (source->source_head + 1) % SOURCE_DEPTH;
                    source->source_count--;
                    arrival.accept_cycle = now;
                    source->entry[source->count++] = arrival;
                }
            }
            stats->ready_cycles += all_ready;
            stats->free_sum += state.free;

            /* arrivals of the cycle, oldest first, then pipe order */
            cycle.count = 0;
            for (int p = 0; p < LOOP_PIPES; p++)
                if (pipe[p].count > 0 && pipe[p].entry[0].accept_cycle + LOOP_DECIDE_OFFSET <= now)
                    cycle.arrival[cycle.count++] = pipe[p].entry[0];
            qsort(cycle.arrival, (size_t)cycle.count, sizeof cycle.arrival[0], compare_arrivals);

            /* a position may be deferred only if every descriptor held behind it,
               decided one a cycle, still meets its bound */
            held_count = 0;
            for (int p = 0; p < LOOP_PIPES; p++)
                for (int slot = 0; slot < pipe[p].count; slot++)
                    held[held_count++] = pipe[p].entry[slot];
            qsort(held, (size_t)held_count, sizeof held[0], compare_arrivals);
            for (int k = 0; k < cycle.count; k++) {
                int rank = 0;
                while (rank < held_count && (held[rank].pipe != cycle.arrival[k].pipe ||
                                             held[rank].sequence != cycle.arrival[k].sequence))
                    rank++;
                cycle.may_defer[k] = 1;
                for (int later = rank + 1; later < held_count; later++)
                    if (held[later].accept_cycle + LOOP_LAST_DECISION - now < 1 + later - rank)
                        cycle.may_defer[k] = 0;
            }

            /* held-back reservations from the lagged lengths */
            const int *lagged = length_lag[(now + LAG_RING - RESV_LAG) % LAG_RING];
            int unused = 0;
            for (int queue = 0; queue < LOOP_QUEUES; queue++) {
                int left = state.resv[queue % LOOP_CLASSES] - lagged[queue];
                unused += left > 0 ? left : 0;
            }
            for (int k = 0; k < cycle.count; k++) {
                loop_arrival *arrival = &cycle.arrival[k];
                int queue = arrival->port * LOOP_CLASSES + arrival->cls;
                int own = state.resv[arrival->cls] - lagged[queue];
                arrival->hold = unused - (own > 0 ? own : 0);
            }

            loop_evaluate(&state, &cycle, now);
            if (options->verbose > 1 && cycle.count > 0) {
                printf("cycle %lld: %d arrivals, %d commit, cause %s, fallback at %d:", (long long)now,
                       cycle.count, cycle.committed, loop_cause_name[cycle.cause],
                       cycle.fallback_position);
                for (int k = 0; k < cycle.count; k++)
                    printf(" [p%d a%lld n%d v%d]", cycle.arrival[k].pipe,
                           (long long)cycle.arrival[k].accept_cycle, cycle.arrival[k].cells,
                           cycle.victim[k]);
                printf("\n");
            }

            if (cycle.chain_error) {
                printf("%s: mismatch in cycle %lld: position 1 victim %d from the chain, %d from "
                       "the outcome of position 0\n",
                       sc->name, (long long)now, cycle.chain_victim, cycle.victim[1]);
                stats->mismatch = 1;
                break;
            }

            int extension_done = 0;
            /* every committed decision against the serial policy on the
               loop's own view, and against the exact policy for inversions */
            for (int k = 0; k < cycle.committed; k++) {
                const loop_arrival *arrival = &cycle.arrival[k];
                const loop_result *result = &cycle.result[k];
                loop_result view;
                loop_result exact;
                loop_view_decide(&state, arrival, result->fallback, &view);
                loop_serial_decide(&state, arrival, &exact);
                if (loop_results_differ_in_cells(result, &view)) {
                    printf("%s: mismatch in cycle %lld\n", sc->name, (long long)now);
                    print_arrival(arrival, k);
                    loop_result_format(result, text, sizeof text);
                    printf("  loop:   %s\n", text);
                    loop_result_format(&view, text, sizeof text);
                    printf("  view:   %s\n", text);
                    loop_result_format(&exact, text, sizeof text);
                    printf("  serial: %s\n", text);
                    stats->mismatch = 1;
                    break;
                }
                if (loop_results_differ(result, &exact)) {
                    stats->inversions++;
                    if (active->exact && stats->inexact++ < 5)
                        printf("%s: decision in cycle %lld differs from the exact policy\n",
                               sc->name, (long long)now);
                    if (options->verbose || active->exact) {
                        printf("%s: inversion in cycle %lld%s\n", sc->name, (long long)now,
                               result->fallback ? ", fallback" : "");
                        print_arrival(arrival, k);
                        loop_result_format(result, text, sizeof text);
                        printf("  loop:   %s\n", text);
                        loop_result_format(&exact, text, sizeof text);
                        printf("  serial: %s\n", text);
                    }
                }

                loop_apply(&state, arrival, result, now);
                if (state.extension_queue >= 0 && arrival->pipe == state.extension_pipe &&
                    arrival->sequence == state.extension_sequence)
                    extension_done = 1;

                stats->decisions++;
                if (result->verdict == LOOP_ADMIT) {
                    stats->admits++;
                } else if (result->verdict == LOOP_DROP) {
                    stats->drops++;
                } else {
                    stats->pushouts++;
                    stats->fallbacks += result->fallback;
                    stats->evicted += result->taken_count;
                    if (sc->fill == FILL_TIED) {
                        if (result->victim_port > 1 ||
                            (stats->last_victim >= 0 && result->victim_port == stats->last_victim))
                            stats->alternation_breaks++;
                        stats->last_victim = result->victim_port;
                    }
                }

                int latency = (int)(now + LOOP_VERDICT_OFFSET - arrival->accept_cycle);
                if (latency > stats->worst_latency)
                    stats->worst_latency = latency;
                if (latency > LOOP_VERDICT_BOUND) {
                    if (stats->bound_violations < 5)
                        printf("%s: verdict of pipe %d in cycle %lld, %d cycles after its descriptor\n",
                               sc->name, arrival->pipe, (long long)(now + LOOP_VERDICT_OFFSET),
                               latency);
                    stats->bound_violations++;
                }

                pipe_state *owner = &pipe[arrival->pipe];
                memmove(&owner->entry[0], &owner->entry[1],
                        (size_t)(owner->count - 1) * sizeof owner->entry[0]);
                owner->count--;

                if (result->verdict != LOOP_DROP) {
                    int64_t start = now + options->delivery_latency;
                    if (owner->deliver_free > start)
                        start = owner->deliver_free;
                    int64_t end = start + (arrival->cells + 1) / 2;
                    owner->deliver_free = end;
                    if (owner->commit_count == COMMIT_DEPTH) {
                        printf("%s: commit queue of pipe %d full\n", sc->name, arrival->pipe);
                        stats->check_failed = 1;
                        break;
                    }
                    int slot = (owner->commit_head + owner->commit_count++) % COMMIT_DEPTH;
                    owner->commit_cycle[slot] = end;
                    owner->commit_queue[slot] = arrival->port * LOOP_CLASSES + arrival->cls;
                    owner->commit_cells[slot] = arrival->cells;
                }
            }
            if (stats->mismatch || stats->check_failed)
                break;

            if (cycle.count == LOOP_POSITIONS) {
                stats->full_cycles++;
                stats->full_committed += cycle.committed == LOOP_POSITIONS;
            }
            stats->deferrals[cycle.cause] += cycle.count - cycle.committed;

            /* refill, queues with a short deferred arrival first */
            memset(urgent, 0, sizeof urgent);
            stats->extension_busy += cycle.extension_busy;
            if (extension_done)
                loop_extension_release(&state);
            if (cycle.extension_request >= 0 && state.extension_queue < 0)
                loop_extension_grant(&state, cycle.extension_request,
                                     &cycle.arrival[cycle.committed]);
            if (cycle.short_queue >= 0)
                urgent[cycle.short_queue] = 1;
            loop_refill_issue(&state, now, urgent);

            for (int queue = 0; queue < LOOP_QUEUES; queue++)
                length_lag[now % LAG_RING][queue] = state.queue[queue].len;

            if (loop_check_state(&state, (now & 4095) == 4095, text, sizeof text)) {
                printf("%s: invariant in cycle %lld: %s\n", sc->name, (long long)now, text);
                stats->check_failed = 1;
                break;
            }
            for (int p = 0; p < LOOP_PIPES; p++) {
                if (pipe[p].count > 0 &&
                    pipe[p].entry[0].accept_cycle + LOOP_LAST_DECISION <= now) {
                    if (stats->bound_violations < 5)
                        printf("%s: pipe %d holds a descriptor of cycle %lld past its last decision "
                               "cycle\n",
                               sc->name, p, (long long)pipe[p].entry[0].accept_cycle);
                    stats->bound_violations++;
                    stats->check_failed = 1;
                }
            }
            if (stats->check_failed)
                break;

            if (!premise_holds(sc, &state)) {
                now++;
                break;
            }
        }

        if (!stats->mismatch && !stats->check_failed &&
            loop_check_state(&state, 1, text, sizeof text)) {
            printf("%s: invariant at the end of round %d: %s\n", sc->name, stats->rounds, text);
            stats->check_failed = 1;
        }
        if (state.most_straddlers > stats->most_straddlers)
            stats->most_straddlers = state.most_straddlers;
        loop_state_free(&state);
    }
    stats->cycles = now + (stats->mismatch || stats->check_failed);
}

/* report */

static double per_cycle(int64_t count, const run_stats *stats)
{
    return stats->cycles ? (double)count / (double)stats->cycles : 0.0;
}

static double share(int64_t count, int64_t total) { return total ? (double)count / total : 0.0; }

static void budget_line(const char *label, double figure, const char *unit, double target,
                        int at_least, int *missed)
{
    int met = at_least ? figure >= target : figure <= target;
    printf("  %-34s %10.4f %-4s budget %s %.4g  %s\n", label, figure, unit, at_least ? ">=" : "<=",
           target, met ? "MET" : "MISSED");
    if (!met)
        (*missed)++;
}

static int report(const scenario *sc, const run_options *options, const run_stats *stats,
                  int report_latency)
{
    int missed = 0;
    double decisions = per_cycle(stats->decisions, stats);
    double ready = 100.0 * share(stats->ready_cycles, stats->cycles);
    double demand = LOOP_PIPES * BYTES_PER_CYCLE / (sc->bytes + WIRE_OVERHEAD);

    printf("scenario %s: %lld cycles in %d rounds, seed %llu\n", sc->name,
           (long long)stats->cycles, stats->rounds,
           (unsigned long long)(options->seed + (uint64_t)active->seed_offset));
    printf("  %-34s %10.4f\n", "arrivals offered per cycle", per_cycle(stats->offered, stats));
    printf("  %-34s %10.4f\n", "free cells, mean", per_cycle(stats->free_sum, stats));
    if (sc->decision_budget) {
        printf("  %-34s %10.4f\n", "line-rate demand per cycle", demand);
        budget_line("decisions committed per cycle", decisions, "", demand * 0.999, 1, &missed);
    }
    else
        printf("  %-34s %10.4f\n", "decisions committed per cycle", decisions);
    if (sc->check_ready)
        budget_line("ingress ready, all pipes", ready, "%", 99.9, 1, &missed);
    else
        printf("  %-34s %10.4f %%\n", "ingress ready, all pipes", ready);
    printf("  %-34s %10.4f %%\n", "ingress ready, pipe cycles",
           100.0 * share(stats->ready_pipe_cycles, stats->cycles * LOOP_PIPES));
    for (int cause = 1; cause < CAUSE_COUNT; cause++) {
        char label[64];
        snprintf(label, sizeof label, "deferrals per cycle, %s", loop_cause_name[cause]);
        printf("  %-34s %10.4f\n", label, per_cycle(stats->deferrals[cause], stats));
    }
    printf("  %-34s %10.4f %%\n", "push-outs of arrivals decided",
           100.0 * share(stats->pushouts, stats->decisions));
    printf("  %-34s %10.4f %%\n", "drops of arrivals decided",
           100.0 * share(stats->drops, stats->decisions));
    if (active->fallback_budget >= 0.0)
        budget_line("fallbacks, % of push-outs", 100.0 * share(stats->fallbacks, stats->pushouts),
                    "%", active->fallback_budget, 0, &missed);
    else
        printf("  %-34s %10lld (%.4f %% of push-outs)\n", "fallbacks", (long long)stats->fallbacks,
               100.0 * share(stats->fallbacks, stats->pushouts));
    if (sc->check_inversions)
        budget_line("inversions, % of push-outs", 100.0 * share(stats->inversions, stats->pushouts),
                    "%", 0.5, 0, &missed);
    else
        printf("  %-34s %10.4f %%\n", "inversions, % of push-outs",
               100.0 * share(stats->inversions, stats->pushouts));
    budget_line("worst verdict latency", stats->worst_latency, "cyc", LOOP_VERDICT_BOUND, 0,
                &missed);
    if (sc->eviction_budget)
        budget_line("evicted packets per cycle", per_cycle(stats->evicted, stats), "",
                    demand * 0.999, 1, &missed);
    else
        printf("  %-34s %10.4f\n", "evicted packets per cycle", per_cycle(stats->evicted, stats));
    printf("  %-34s %10lld\n", "fallbacks, extension lent elsewhere",
           (long long)stats->extension_busy);
    printf("  %-34s %10lld\n", "starts refused, straddler at head",
           (long long)stats->starts_refused);
    if (active->egress_port >= 0)
        budget_line("longest start refusal", (double)stats->longest_refusal, "cyc",
                    report_latency, 0, &missed);
    else
        printf("  %-34s %10lld cyc\n", "longest start refusal", (long long)stats->longest_refusal);
    printf("  %-34s %10d\n", "straddlers outstanding, most", stats->most_straddlers);
    if (stats->full_cycles > 0)
        printf("  %-34s %10.4f %%\n", "four-arrival cycles, all commit",
               100.0 * share(stats->full_committed, stats->full_cycles));
    if (sc->fill == FILL_TIED)
        budget_line("victim alternation breaks", (double)stats->alternation_breaks, "", 0.0, 0,
                    &missed);
    if (stats->source_overflow > 0)
        printf("  %-34s %10lld\n", "descriptors lost at the source",
               (long long)stats->source_overflow);

    printf("LOOP %s cycles=%lld offered=%.4f decisions=%.4f ready=%.4f deferrals=%.4f "
           "pushout=%.4f fallback=%.4f inversions=%.4f latency=%d evicted=%.4f missed=%d\n",
           sc->name, (long long)stats->cycles, per_cycle(stats->offered, stats), decisions, ready,
           per_cycle(stats->deferrals[CAUSE_SURPLUS] + stats->deferrals[CAUSE_DROP] +
                         stats->deferrals[CAUSE_CLASS_EMPTIED] +
                         stats->deferrals[CAUSE_TWO_CLASSES] +
                         stats->deferrals[CAUSE_WINDOW_SHORT] + stats->deferrals[CAUSE_COMPLEX],
                     stats),
           100.0 * share(stats->pushouts, stats->decisions),
           100.0 * share(stats->fallbacks, stats->pushouts),
           100.0 * share(stats->inversions, stats->pushouts), stats->worst_latency,
           per_cycle(stats->evicted, stats), missed);
    return missed;
}

static int find_base(const char *name, scenario *base)
{
    for (int index = 0; index < SCENARIO_COUNT; index++)
        if (!strcmp(scenarios[index].name, name)) {
            *base = scenarios[index];
            return 1;
        }
    for (int index = 0; index < COUNT_OF(variant_bases); index++)
        if (!strcmp(variant_bases[index].name, name)) {
            *base = variant_bases[index];
            return 1;
        }
    return 0;
}

static const char *known_failure(const char *name)
{
    for (int index = 0; known_failures[index].name; index++)
        if (!strcmp(known_failures[index].name, name))
            return known_failures[index].reason;
    return NULL;
}

static void usage(void)
{
    fprintf(stderr,
            "usage: loop_run [--scenario NAME|all] [--cycles N] [--seed N] [--read-latency N]\n"
            "                [--reads-per-cycle N] [--report-latency N] [--guard-rate N]\n"
            "                [--victim-cells N] [--egress-rate CELLS] [--corrupt-pattern]\n"
            "                [--verbose]\n");
}

static int parse_number(const char *text, long long *value)
{
    char *end;
    *value = strtoll(text, &end, 10);
    return *text != '\0' && *end == '\0';
}

int main(int argc, char **argv)
{
    run_options options = {100000, 1, 3, 4, 0, 4, 4, 2, -1.0, 0};
    const char *selected = "all";

    for (int arg = 1; arg < argc; arg++) {
        long long value = 0;
        const char *name = argv[arg];
        if (!strcmp(name, "--corrupt-pattern")) {
            loop_option.corrupt_pattern = 1;
            continue;
        }
        if (!strcmp(name, "--verbose")) {
            options.verbose++;
            continue;
        }
        if (arg + 1 >= argc) {
            usage();
            return 1;
        }
        const char *text = argv[++arg];
        if (!strcmp(name, "--scenario")) {
            selected = text;
            continue;
        }
        if (!strcmp(name, "--egress-rate")) {
            char *end;
            options.egress_rate = strtod(text, &end);
            if (*end != '\0' || options.egress_rate < 0.0 || options.egress_rate > 1.0) {
                usage();
                return 1;
            }
            continue;
        }
        if (!parse_number(text, &value) || value < 0) {
            usage();
            return 1;
        }
        if (!strcmp(name, "--cycles") && value > 0)
            options.cycles = value;
        else if (!strcmp(name, "--seed"))
            options.seed = (uint64_t)value;
        else if (!strcmp(name, "--read-latency") && value >= 1 && value < 64)
            options.read_latency = (int)value;
        else if (!strcmp(name, "--reads-per-cycle") && value >= 1 && value <= 16)
            options.reads_per_cycle = (int)value;
        else if (!strcmp(name, "--report-latency") && value >= 1 && value < 100000)
            options.report_latency = (int)value;
        else if (!strcmp(name, "--guard-rate") && value >= 1 && value <= LOOP_POSITIONS)
            options.guard_rate = (int)value;
        else if (!strcmp(name, "--victim-cells") && value >= 1 && value <= LOOP_MAX_CELLS)
            victim_cells_option = (int)value;
        else {
            usage();
            return 1;
        }
    }

    printf("loop model: %d cells, window %d, refill %d PDs a read, read latency %d, %d reads a "
           "cycle, report latency %d, ready guard at %d decisions a cycle%s\n",
           NUM_CELLS, LOOP_WINDOW, LOOP_BLOCK, options.read_latency, options.reads_per_cycle,
           options.report_latency ? options.report_latency : REPORT_LATENCY, options.guard_rate,
           loop_option.corrupt_pattern ? ", pattern constants corrupted" : "");

    int ran = 0;
    int failed = 0;
    int mismatched = 0;
    int missed = 0;
    int known = 0;
    for (int index = 0; index < SCENARIO_COUNT + VARIANT_COUNT; index++) {
        scenario sc;
        active = &plain;
        if (index < SCENARIO_COUNT) {
            sc = scenarios[index];
        } else {
            active = &variants[index - SCENARIO_COUNT];
            if (!find_base(active->base, &sc)) {
                fprintf(stderr, "loop_run: %s has no base %s\n", active->name, active->base);
                return 1;
            }
            sc.name = active->name;
            sc.decision_budget &= (active->budgets & KEEP_DECISIONS) != 0;
            sc.eviction_budget &= (active->budgets & KEEP_EVICTIONS) != 0;
            sc.check_ready &= (active->budgets & KEEP_READY) != 0;
        }
        if (strcmp(selected, "all") && strcmp(selected, sc.name))
            continue;
        run_stats stats;
        ran++;
        run_scenario(&sc, &options, index, &stats);
        int scenario_missed = report(&sc, &options, &stats, effective_report_latency(&options));
        missed += scenario_missed;

        /* the variants fail on a missed budget too */
        int bad = stats.mismatch || stats.check_failed || stats.bound_violations > 0 ||
                  stats.inexact || (active->strict && scenario_missed > 0);
        if (active->strict && scenario_missed > 0)
            printf("loop model: %s missed %d budgets\n", sc.name, scenario_missed);
        const char *reason = known_failure(sc.name);
        if (reason && bad) {
            printf("loop model: %s is a known failure: %s\n", sc.name, reason);
            known++;
        } else if (reason) {
            printf("loop model: %s is listed as a known failure but passed\n", sc.name);
            failed++;
        } else if (stats.mismatch) {
            mismatched++;
        } else if (bad) {
            failed++;
        }
        fflush(stdout);
    }
    if (ran == 0) {
        fprintf(stderr, "loop_run: no scenario named %s\n", selected);
        return 1;
    }
    printf("loop model: %d scenarios, %d with a mismatch, %d with a failed check, %d known "
           "failures, %d budgets missed\n",
           ran, mismatched, failed, known, missed);
    printf("%d passed, %d failed\n", ran - mismatched - failed - known, mismatched + failed);
    if (mismatched)
        return EXIT_MISMATCH;
    if (failed)
        return EXIT_CHECK;
    return 0;
}
