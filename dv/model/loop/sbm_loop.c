#include "sbm_loop.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

loop_options loop_option;

const char *const loop_cause_name[CAUSE_COUNT] = {
    "none", "surplus", "drop", "class emptied", "two classes", "window short", "complex"};

static int min_int(int a, int b) { return a < b ? a : b; }

static int max_int(int a, int b) { return a > b ? a : b; }

/* queue lists */

int loop_queue_packets(const loop_queue *queue) { return (int)(queue->tail - queue->head); }

int loop_queue_whole(const loop_queue *queue) { return queue->window == loop_queue_packets(queue); }

const loop_entry *loop_queue_at(const loop_queue *queue, int64_t index)
{
    return &queue->ring[index & (queue->capacity - 1)];
}

static loop_entry *queue_slot(loop_queue *queue, int64_t index)
{
    return &queue->ring[index & (queue->capacity - 1)];
}

static void queue_grow(loop_queue *queue)
{
    int64_t capacity = queue->capacity ? queue->capacity * 2 : 256;
    loop_entry *ring = calloc((size_t)capacity, sizeof *ring);
    if (!ring) {
        fprintf(stderr, "loop model: out of memory\n");
        exit(1);
    }
    for (int64_t index = queue->head; index < queue->tail; index++)
        ring[index & (capacity - 1)] = *loop_queue_at(queue, index);
    free(queue->ring);
    queue->ring = ring;
    queue->capacity = capacity;
}

/* the window bottom moved for another reason than a refill, so reads in
   flight for this queue no longer line up with it and are dropped */
static void refill_restart(loop_queue *queue)
{
    queue->epoch++;
    queue->frontier = queue->tail - queue->window;
    queue->inflight_entries = 0;
}

int loop_window_limit(const loop_state *state, int queue)
{
    return LOOP_WINDOW + (queue == state->extension_queue ? LOOP_EXTENSION : 0);
}

static void queue_push(loop_state *state, loop_queue *queue, int cells)
{
    if (queue->tail - queue->head >= queue->capacity)
        queue_grow(queue);
    loop_entry *entry = queue_slot(queue, queue->tail);
    entry->id = state->next_id++;
    entry->cells = cells;
    entry->partial = 0;
    queue->tail++;
    if (queue->window < loop_window_limit(state, (int)(queue - state->queue))) {
        queue->window++;
    } else {
        refill_restart(queue);
    }
}

static void queue_remove_at(loop_queue *queue, int64_t index)
{
    int in_window = index >= queue->tail - queue->window;
    for (int64_t move = index; move + 1 < queue->tail; move++)
        *queue_slot(queue, move) = *loop_queue_at(queue, move + 1);
    queue->tail--;
    if (in_window) {
        queue->window--;
    } else {
        refill_restart(queue);
    }
}

/* state */

void loop_state_init(loop_state *state, int num_cells, int read_latency, int reads_per_cycle,
                     int report_latency)
{
    memset(state, 0, sizeof *state);
    state->num_cells = num_cells;
    state->free = num_cells;
    state->read_latency = read_latency;
    state->reads_per_cycle = reads_per_cycle;
    state->report_latency = report_latency;
    state->next_id = 1;
    state->extension_queue = -1;
}

/* two blocks below a full window, lent to the queue of one window-short
   arrival until that arrival is decided */
void loop_extension_grant(loop_state *state, int queue, const loop_arrival *arrival)
{
    state->extension_queue = queue;
    state->extension_pipe = arrival->pipe;
    state->extension_sequence = arrival->sequence;
}

void loop_extension_release(loop_state *state)
{
    int queue = state->extension_queue;
    if (queue < 0)
        return;
    state->extension_queue = -1;
    loop_queue *q = &state->queue[queue];
    if (q->window > LOOP_WINDOW)
        q->window = LOOP_WINDOW;
    refill_restart(q);
}

void loop_state_free(loop_state *state)
{
    for (int queue = 0; queue < LOOP_QUEUES; queue++)
        free(state->queue[queue].ring);
    free(state->straddler);
    memset(state, 0, sizeof *state);
}

int loop_offer(const loop_state *state, int queue, int len, int elig)
{
    int reserved = state->resv[queue % LOOP_CLASSES];
    if (reserved == 0)
        return elig;
    return max_int(0, min_int(elig, len - reserved - (LOOP_MAX_CELLS - 1)));
}

void loop_prefill(loop_state *state, int queue, int cells)
{
    loop_queue *q = &state->queue[queue];
    state->free -= cells;
    q->len += cells;
    q->elig += cells;
    state->plen[queue / LOOP_CLASSES] += cells;
    queue_push(state, q, cells);
}

void loop_admit(loop_state *state, const loop_arrival *arrival)
{
    int queue = arrival->port * LOOP_CLASSES + arrival->cls;
    state->queue[queue].len += arrival->cells;
    state->plen[arrival->port] += arrival->cells;
}

void loop_commit(loop_state *state, int queue, int cells)
{
    loop_queue *q = &state->queue[queue];
    q->elig += cells;
    queue_push(state, q, cells);
}

int loop_start_head(loop_state *state, int queue)
{
    loop_queue *q = &state->queue[queue];
    if (q->tail == q->head)
        return 0;
    const loop_entry *entry = loop_queue_at(q, q->head);

    /* every claimed cell lies above a straddler, so only the straddler
       itself holds its queue */
    if (entry->partial)
        return 0;
    int cells = entry->cells;
    int whole = loop_queue_whole(q);
    q->head++;
    q->len -= cells;
    q->elig -= cells;
    state->plen[queue / LOOP_CLASSES] -= cells;
    state->started_cells += cells;
    if (whole)
        q->window--;
    if (q->frontier < q->head)
        q->frontier = q->head;
    return cells;
}

static void add_straddler(loop_state *state, int queue, uint32_t id, int64_t cycle)
{
    if (state->straddler_count == state->straddler_capacity) {
        int capacity = state->straddler_capacity ? state->straddler_capacity * 2 : 64;
        loop_straddler *list = realloc(state->straddler, (size_t)capacity * sizeof *list);
        if (!list) {
            fprintf(stderr, "loop model: out of memory\n");
            exit(1);
        }
        state->straddler = list;
        state->straddler_capacity = capacity;
    }
    loop_straddler *record = &state->straddler[state->straddler_count++];
    record->queue = queue;
    record->id = id;
    record->report_cycle = cycle + state->report_latency;
    state->queue[queue].straddlers++;
    if (state->straddler_count > state->most_straddlers)
        state->most_straddlers = state->straddler_count;
}

/* cut the reads in flight to the packets below the new window bottom after a
   fallback. Dropping them would leave a hot queue without entries, so it
   would fall back again before a new read lands. */
static void trim_reads(loop_state *state, int queue)
{
    loop_queue *q = &state->queue[queue];
    int64_t bottom = q->tail - q->window;
    int inflight = 0;
    for (int index = 0; index < state->read_count; index++) {
        loop_read *read = &state->reads[index];
        if (read->queue != queue || read->epoch != q->epoch)
            continue;
        if (read->high > bottom)
            read->high = bottom;
        if (read->low > read->high)
            read->low = read->high;
        inflight += (int)(read->high - read->low);
    }
    q->inflight_entries = inflight;
    if (q->frontier > bottom)
        q->frontier = bottom;
}

static void apply_class(loop_state *state, const loop_class_take *take, int64_t cycle)
{
    loop_queue *q = &state->queue[take->queue];
    int whole = take->entries + take->below;
    int cells = 0;

    for (int count = 0; count < whole; count++) {
        loop_entry *entry = queue_slot(q, q->tail - 1);
        cells += entry->cells;
        if (entry->partial)
            q->partial_cells -= entry->cells;
        q->tail--;
    }

    if (take->split_cells > 0) {
        loop_entry *entry = queue_slot(q, q->tail - 1);
        cells += take->split_cells;
        entry->cells -= take->split_cells;
        if (entry->partial) {
            q->partial_cells -= take->split_cells;
        } else {
            entry->partial = 1;
            q->partial_cells += entry->cells;
            add_straddler(state, take->queue, entry->id, cycle);
        }
    }

    q->len -= cells;
    q->elig -= cells;
    state->plen[take->queue / LOOP_CLASSES] -= cells;

    if (take->below == 0 && !take->split_below) {
        q->window -= take->entries;
    } else {
        q->window = min_int(take->split_cells > 0 ? 1 : 0, loop_queue_packets(q));
        trim_reads(state, take->queue);
    }
}

void loop_apply(loop_state *state, const loop_arrival *arrival, const loop_result *result,
                int64_t cycle)
{
    if (result->verdict == LOOP_DROP)
        return;
    if (result->verdict == LOOP_ADMIT) {
        state->free -= arrival->cells;
    } else {
        for (int index = 0; index < result->class_count; index++)
            apply_class(state, &result->classes[index], cycle);
        state->free += result->surplus - result->visible;
    }
    loop_admit(state, arrival);
}

/* a straddler's uncovered cells are free once its eviction is reported */
int loop_report_straddlers(loop_state *state, int64_t cycle)
{
    int reported = 0;
    int kept = 0;
    for (int index = 0; index < state->straddler_count; index++) {
        loop_straddler record = state->straddler[index];
        if (record.report_cycle > cycle) {
            state->straddler[kept++] = record;
            continue;
        }
        loop_queue *q = &state->queue[record.queue];
        q->straddlers--;
        reported++;
        for (int64_t position = q->tail - 1; position >= q->head; position--) {
            const loop_entry *entry = loop_queue_at(q, position);
            if (entry->id != record.id)
                continue;
            int cells = entry->cells;
            q->partial_cells -= cells;
            q->len -= cells;
            q->elig -= cells;
            state->plen[record.queue / LOOP_CLASSES] -= cells;
            state->free += cells;
            queue_remove_at(q, position);
            break;
        }
    }
    state->straddler_count = kept;
    return reported;
}

/* window refill from packet-descriptor blocks */

void loop_refill_arrive(loop_state *state, int64_t cycle)
{
    int kept = 0;
    for (int index = 0; index < state->read_count; index++) {
        loop_read read = state->reads[index];
        if (read.ready_cycle > cycle) {
            state->reads[kept++] = read;
            continue;
        }
        loop_queue *q = &state->queue[read.queue];
        if (read.epoch != q->epoch)
            continue;
        q->inflight_entries -= (int)(read.high - read.low);
        int64_t low = read.low > q->head ? read.low : q->head;
        int64_t bottom = q->tail - q->window;
        if (read.high != bottom) {
            refill_restart(q);
            continue;
        }
        if (low >= read.high)
            continue;
        q->window += (int)(read.high - low);
        if (q->window > loop_window_limit(state, read.queue)) {
            q->window = loop_window_limit(state, read.queue);
            refill_restart(q);
        }
    }
    state->read_count = kept;
}

static int refill_wanted(const loop_state *state, int queue)
{
    const loop_queue *q = &state->queue[queue];
    return q->frontier > q->head &&
           q->window + q->inflight_entries < loop_window_limit(state, queue);
}

static void refill_read(loop_state *state, int queue, int64_t cycle)
{
    loop_queue *q = &state->queue[queue];
    int64_t high = q->frontier;
    int64_t low = ((high - 1) / LOOP_BLOCK) * LOOP_BLOCK;
    if (low < q->head)
        low = q->head;
    loop_read *read = &state->reads[state->read_count++];
    read->queue = queue;
    read->low = low;
    read->high = high;
    read->epoch = q->epoch;
    read->ready_cycle = cycle + state->read_latency;
    q->frontier = low;
    q->inflight_entries += (int)(high - low);
}

void loop_refill_issue(loop_state *state, int64_t cycle, const uint8_t *urgent)
{
    int budget = state->reads_per_cycle;

    /* queues with a deferred short arrival first */
    for (int queue = 0; queue < LOOP_QUEUES && budget > 0; queue++) {
        while (urgent && urgent[queue] && budget > 0 && state->read_count < LOOP_MAX_READS &&
               refill_wanted(state, queue)) {
            refill_read(state, queue, cycle);
            budget--;
        }
    }

    for (int step = 0; step < LOOP_QUEUES && budget > 0; step++) {
        int queue = (state->refill_pointer + step) % LOOP_QUEUES;
        while (budget > 0 && state->read_count < LOOP_MAX_READS &&
               refill_wanted(state, queue)) {
            refill_read(state, queue, cycle);
            budget--;
        }
    }
    state->refill_pointer = (state->refill_pointer + 1) % LOOP_QUEUES;
}

int loop_check_state(const loop_state *state, int full, char *message, int size)
{
    int total = state->free + state->started_cells;
    int plen[LOOP_PORTS] = {0};
    if (state->free < 0) {
        snprintf(message, (size_t)size, "free budget negative (%d)", state->free);
        return 1;
    }
    for (int queue = 0; queue < LOOP_QUEUES; queue++) {
        const loop_queue *q = &state->queue[queue];
        total += q->len;
        plen[queue / LOOP_CLASSES] += q->len;
        if (q->elig > q->len || q->elig < 0 || q->window < 0 ||
            q->window > loop_window_limit(state, queue) ||
            q->window > loop_queue_packets(q)) {
            snprintf(message, (size_t)size, "queue %d: len %d elig %d window %d packets %d", queue,
                     q->len, q->elig, q->window, loop_queue_packets(q));
            return 1;
        }
        if (full) {
            int cells = 0;
            int partial = 0;
            for (int64_t index = q->head; index < q->tail; index++) {
                const loop_entry *entry = loop_queue_at(q, index);
                cells += entry->cells;
                if (entry->partial)
                    partial += entry->cells;
                if (entry->cells <= 0 || entry->cells > LOOP_MAX_CELLS) {
                    snprintf(message, (size_t)size, "queue %d: entry of %d cells", queue,
                             entry->cells);
                    return 1;
                }
            }
            if (cells != q->elig || partial != q->partial_cells) {
                snprintf(message, (size_t)size,
                         "queue %d: list holds %d cells (%d partial), counted %d (%d)", queue,
                         cells, partial, q->elig, q->partial_cells);
                return 1;
            }
        }
    }
    if (total != state->num_cells) {
        snprintf(message, (size_t)size, "cells do not add up: %d against %d", total,
                 state->num_cells);
        return 1;
    }
    for (int port = 0; port < LOOP_PORTS; port++) {
        if (plen[port] != state->plen[port]) {
            snprintf(message, (size_t)size, "port %d length %d, queues add to %d", port,
                     state->plen[port], plen[port]);
            return 1;
        }
    }
    return 0;
}

/* class walk on one queue

   a straddler's cells are taken one by one, every other packet whole. Below
   the known window entries the walk stops (window short), except on the
   fallback, which claims the rest in cells. */

typedef struct {
    int entries;
    int below;
    int split;
    int split_below;
    int taken;
    int rest;
    int short_window;
    int bad;
} loop_walk;

static void walk_class(const loop_state *state, int queue, int offset, int need, int offer,
                       int allow_below, loop_walk *walk, loop_result *result)
{
    const loop_queue *q = &state->queue[queue];
    int64_t index = q->tail - 1;
    int64_t window_low = q->tail - q->window;
    int used = 0;
    int skipped = 0;

    memset(walk, 0, sizeof *walk);
    walk->rest = need;

    /* cells taken by earlier positions */
    while (skipped < offset) {
        if (index < q->head) {
            walk->bad = 1;
            return;
        }
        const loop_entry *entry = loop_queue_at(q, index);
        if (skipped + entry->cells <= offset) {
            skipped += entry->cells;
            index--;
        } else {
            /* only a fallback continues inside an earlier fallback's straddler */
            if (!entry->partial && !allow_below)
                walk->bad = 1;
            used = offset - skipped;
            skipped = offset;
        }
    }

    while (walk->rest > 0 && walk->taken < offer) {
        if (index < q->head) {
            walk->bad = 1;
            return;
        }
        const loop_entry *entry = loop_queue_at(q, index);
        int available = entry->cells - used;

        if (index < window_low) {
            if (!allow_below) {
                walk->short_window = 1;
                return;
            }
            int cells = min_int(walk->rest, offer - walk->taken);
            if (result && result->taken_count < LOOP_MAX_TAKEN)
                result->taken[result->taken_count++] = entry->id;
            if (available <= cells) {
                walk->below++;
                walk->taken += available;
                walk->rest -= available;
                index--;
                used = 0;
                continue;
            }
            walk->split = cells;
            walk->split_below = 1;
            walk->taken += cells;
            walk->rest -= cells;
            return;
        }

        if (result && result->taken_count < LOOP_MAX_TAKEN)
            result->taken[result->taken_count++] = entry->id;
        if (entry->partial && available > walk->rest) {
            walk->split = walk->rest;
            walk->taken += walk->rest;
            walk->rest = 0;
            return;
        }
        walk->entries++;
        walk->taken += available;
        walk->rest -= available;
        index--;
        used = 0;
    }
}

/* decision loop */

static int saturate(int value)
{
    if (value > LOOP_PAIR_SATURATION)
        return LOOP_PAIR_SATURATION;
    if (value < -LOOP_PAIR_SATURATION)
        return -LOOP_PAIR_SATURATION;
    return value;
}

static int pattern_count(int position)
{
    int count = 1;
    for (int index = 0; index < position; index++)
        count *= 3;
    return count;
}

/* digit j of a pattern: 0 when predecessor j's victim is p, 1 when it is q,
   2 for any other port or no victim */
static int pattern_digit(int pattern, int position)
{
    for (int index = 0; index < position; index++)
        pattern /= 3;
    return pattern % 3;
}

static void upfront_terms(const loop_state *state, loop_cycle *cycle)
{
    (void)state;
    for (int k = 0; k < cycle->count; k++) {
        const loop_arrival *arrival = &cycle->arrival[k];

        for (int port = 0; port < LOOP_PORTS; port++)
            cycle->own_increment[k][port] = k > 0 ? cycle->own_increment[k - 1][port] : 0;
        cycle->own_increment[k][arrival->port] += arrival->cells;

        memset(cycle->length_adjust[k], 0, sizeof cycle->length_adjust[k]);
        for (int j = 0; j < k; j++) {
            const loop_arrival *before = &cycle->arrival[j];
            cycle->length_adjust[k][before->port * LOOP_CLASSES + before->cls] += before->cells;
        }

        /* every pushing-out predecessor taken to free its whole arrival, the
           free remainder enters at run time */
        for (int p = 0; p < LOOP_PORTS; p++) {
            for (int q = 0; q < LOOP_PORTS; q++) {
                if (p == q)
                    continue;
                for (int pattern = 0; pattern < pattern_count(k); pattern++) {
                    int constant = cycle->own_increment[k][p] - cycle->own_increment[k][q];
                    for (int j = 0; j < k && !loop_option.corrupt_pattern; j++) {
                        int digit = pattern_digit(pattern, j);
                        if (digit == 0)
                            constant -= cycle->arrival[j].cells;
                        else if (digit == 1)
                            constant += cycle->arrival[j].cells;
                    }
                    cycle->pattern_constant[k][p][q][pattern] = constant;
                }
            }
        }
    }
}

static void free_prefix(const loop_state *state, loop_cycle *cycle)
{
    int free = state->free;
    for (int k = 0; k < cycle->count; k++) {
        const loop_arrival *arrival = &cycle->arrival[k];
        int visible = free - arrival->hold;
        if (visible > free)
            visible = free;
        if (visible < 0)
            visible = 0;
        cycle->free_before[k] = free;
        cycle->visible[k] = visible;
        cycle->admit[k] = visible >= arrival->cells;
        cycle->deficit[k] = cycle->admit[k] ? 0 : arrival->cells - visible;
        free -= cycle->admit[k] ? arrival->cells : visible;
    }
}

static void pair_compares(const loop_state *state, loop_cycle *cycle)
{
    for (int k = 0; k < cycle->count; k++) {
        for (int p = 0; p < LOOP_PORTS; p++) {
            for (int q = 0; q < LOOP_PORTS; q++) {
                if (p == q)
                    continue;
                int start = saturate(state->plen[p] - state->plen[q]);
                for (int pattern = 0; pattern < pattern_count(k); pattern++) {
                    int remainder = 0;
                    for (int j = 0; j < k; j++) {
                        int digit = pattern_digit(pattern, j);
                        int visible = cycle->admit[j] ? 0 : cycle->visible[j];
                        if (digit == 0)
                            remainder += visible;
                        else if (digit == 1)
                            remainder -= visible;
                    }
                    int difference = start + cycle->pattern_constant[k][p][q][pattern] + remainder;
                    cycle->beats[k][p][q][pattern] = difference > 0 || (difference == 0 && p < q);
                }
            }
        }
    }
}

static int selected_pattern(const loop_cycle *cycle, int k, int p, int q)
{
    int pattern = 0;
    int weight = 1;
    for (int j = 0; j < k; j++) {
        int digit = 2;
        if (cycle->victim[j] == p)
            digit = 0;
        else if (cycle->victim[j] == q)
            digit = 1;
        pattern += digit * weight;
        weight *= 3;
    }
    return pattern;
}

static void victim_chain(loop_cycle *cycle)
{
    for (int k = 0; k < cycle->count; k++) {
        cycle->victim[k] = -1;
        if (cycle->admit[k])
            continue;
        for (int p = 0; p < LOOP_PORTS; p++) {
            int wins = 1;
            for (int q = 0; q < LOOP_PORTS && wins; q++)
                if (q != p && !cycle->beats[k][p][q][selected_pattern(cycle, k, p, q)])
                    wins = 0;
            if (wins) {
                cycle->victim[k] = p;
                break;
            }
        }
    }
}

static int class_limit(const loop_arrival *arrival, int port)
{
    return port == arrival->port ? arrival->cls : LOOP_CLASSES;
}

static void lowest_classes(const loop_state *state, loop_cycle *cycle)
{
    for (int k = 0; k < cycle->count; k++) {
        for (int port = 0; port < LOOP_PORTS; port++) {
            int limit = class_limit(&cycle->arrival[k], port);
            cycle->lowest_class[k][port] = LOOP_CLASSES;
            for (int cls = 0; cls < limit; cls++) {
                int queue = port * LOOP_CLASSES + cls;
                const loop_queue *q = &state->queue[queue];
                if (loop_offer(state, queue, q->len + cycle->length_adjust[k][queue], q->elig) > 0) {
                    cycle->lowest_class[k][port] = cls;
                    break;
                }
            }
        }
    }
}

/* the take of position k on candidate port p, earlier positions of the
   cycle having taken taken[c] cells of each class c on p */
static void port_take(const loop_state *state, const loop_cycle *cycle, int k, int port,
                      const int *taken, int single_class, int allow_below, loop_cover *cover,
                      loop_result *result)
{
    const loop_arrival *arrival = &cycle->arrival[k];
    int limit = class_limit(arrival, port);
    int offer[LOOP_CLASSES];
    int len[LOOP_CLASSES];
    int elig[LOOP_CLASSES];
    int sum = 0;
    int deficit = cycle->deficit[k];

    memset(cover, 0, sizeof *cover);
    cover->cls = -1;
    for (int cls = 0; cls < limit; cls++) {
        int queue = port * LOOP_CLASSES + cls;
        len[cls] = state->queue[queue].len + cycle->length_adjust[k][queue] - taken[cls];
        elig[cls] = state->queue[queue].elig - taken[cls];
        offer[cls] = loop_offer(state, queue, len[cls], elig[cls]);
        sum += offer[cls];
    }

    if (result) {
        memset(result, 0, sizeof *result);
        result->visible = cycle->visible[k];
        result->deficit = deficit;
        result->victim_port = -1;
        result->victim_class = -1;
    }

    if (sum < deficit) {
        cover->drop = 1;
        if (result)
            result->verdict = LOOP_DROP;
        return;
    }

    int rest = deficit;
    int last_class = -1;
    int last_taken = 0;
    for (int cls = 0; cls < limit && rest > 0; cls++) {
        if (offer[cls] == 0)
            continue;
        if (cover->classes > 0 && single_class) {
            cover->complex = 1;
            return;
        }
        loop_walk walk;
        int queue = port * LOOP_CLASSES + cls;
        walk_class(state, queue, taken[cls], rest, offer[cls], allow_below, &walk, result);
        if (walk.bad) {
            cover->complex = 1;
            return;
        }
        if (walk.short_window) {
            cover->short_window = 1;
            cover->short_class = cls;
            cover->short_offset = taken[cls];
            return;
        }
        if (walk.taken == 0)
            continue;
        if (cover->cls < 0)
            cover->cls = cls;
        cover->classes++;
        cover->below += walk.below + walk.split_below;
        cover->take += walk.taken;
        rest = walk.rest;
        last_class = cls;
        last_taken = walk.taken;
        if (result) {
            loop_class_take *take = &result->classes[result->class_count++];
            take->queue = queue;
            take->entries = walk.entries;
            take->below = walk.below;
            take->split_cells = walk.split;
            take->split_below = walk.split_below;
            take->cells = walk.taken;
        }
    }

    if (rest > 0) {
        cover->complex = 1;
        return;
    }
    cover->surplus = -rest;
    cover->emptied = offer[last_class] > 0 &&
                     loop_offer(state, port * LOOP_CLASSES + last_class,
                                len[last_class] - last_taken, elig[last_class] - last_taken) == 0;
    if (result) {
        result->verdict = LOOP_PUSHOUT;
        result->victim_port = port;
        result->victim_class = cover->cls;
        result->take = cover->take;
        result->surplus = cover->surplus;
        result->fallback = cover->below > 0;
    }
}

/* predecessors of k that claim on port p, as a subset mask, with the class
   they take from; -1 when they take from different classes */
static int subset_base(const loop_cycle *cycle, int k, int port, int subset, int *offset)
{
    int base = -2;
    *offset = 0;
    for (int j = 0; j < k; j++) {
        if (!(subset & (1 << j)))
            continue;
        int cls = cycle->lowest_class[j][port];
        if (base == -2)
            base = cls;
        else if (base != cls)
            return -1;
        *offset += cycle->deficit[j];
    }
    return base == -2 ? cycle->lowest_class[k][port] : base;
}

static int subset_taken(const loop_cycle *cycle, int k, int port, int subset, int *taken)
{
    int offset;
    int base = subset_base(cycle, k, port, subset, &offset);
    memset(taken, 0, LOOP_CLASSES * sizeof *taken);
    if (base < 0)
        return -1;
    if (base < LOOP_CLASSES)
        taken[base] = offset;
    return base;
}

static void covers(const loop_state *state, loop_cycle *cycle)
{
    for (int k = 0; k < cycle->count; k++) {
        if (cycle->admit[k])
            continue;
        for (int port = 0; port < LOOP_PORTS; port++) {
            for (int subset = 0; subset < (1 << k); subset++) {
                loop_cover *cover = &cycle->cover[k][port][subset];
                int taken[LOOP_CLASSES];
                if (subset_taken(cycle, k, port, subset, taken) < 0) {
                    memset(cover, 0, sizeof *cover);
                    cover->complex = 1;
                    continue;
                }
                port_take(state, cycle, k, port, taken, k > 0, 0, cover, NULL);
            }
        }
    }
}

static int actual_subset(const loop_cycle *cycle, int k)
{
    int subset = 0;
    for (int j = 0; j < k; j++)
        if (!cycle->admit[j] && cycle->victim[j] == cycle->victim[k] &&
            !(cycle->dropped_mask & (1 << j)))
            subset |= 1 << j;
    return subset;
}

/* position 1 on the outcome of position 0

   the outcome is an admission or, for each candidate victim of position 0, the
   push-out or drop of that port's cover, all known from the start state, so
   the loop forms position 1 once per outcome and the victim of position 0
   selects one. Positions 0 and 1 therefore commit whatever position 0 does. */
static void second_position(const loop_state *state, loop_cycle *cycle)
{
    const loop_arrival *first = &cycle->arrival[0];
    const loop_arrival *second = &cycle->arrival[1];
    const loop_result *outcome = &cycle->result[0];
    int first_queue = first->port * LOOP_CLASSES + first->cls;
    int free = state->free;
    int score[LOOP_PORTS];

    for (int port = 0; port < LOOP_PORTS; port++)
        score[port] = state->plen[port];
    memset(cycle->second_taken, 0, sizeof cycle->second_taken);
    cycle->length_adjust[1][first_queue] = 0;

    if (outcome->verdict == LOOP_ADMIT) {
        free -= first->cells;
        score[first->port] += first->cells;
        cycle->length_adjust[1][first_queue] = first->cells;
    } else if (outcome->verdict == LOOP_PUSHOUT) {
        free += outcome->surplus - outcome->visible;
        score[first->port] += first->cells;
        score[outcome->victim_port] -= outcome->take;
        cycle->length_adjust[1][first_queue] = first->cells;
    }

    int visible = free - second->hold;
    if (visible > free)
        visible = free;
    if (visible < 0)
        visible = 0;
    cycle->free_before[1] = free;
    cycle->visible[1] = visible;
    cycle->admit[1] = visible >= second->cells;
    cycle->deficit[1] = cycle->admit[1] ? 0 : second->cells - visible;
    cycle->chain_victim = cycle->victim[1];
    cycle->victim[1] = -1;
    if (cycle->admit[1])
        return;

    int best = 0;
    for (int port = 0; port < LOOP_PORTS; port++) {
        int total = score[port] + (port == second->port ? second->cells : 0);
        if (port == 0 || total > best) {
            best = total;
            cycle->victim[1] = port;
        }
    }
    if (outcome->verdict == LOOP_PUSHOUT && outcome->victim_port == cycle->victim[1])
        for (int index = 0; index < outcome->class_count; index++)
            cycle->second_taken[outcome->classes[index].queue % LOOP_CLASSES] +=
                outcome->classes[index].cells;
}

static void position_take(const loop_state *state, const loop_cycle *cycle, int k,
                          int allow_below, loop_cover *cover, loop_result *result)
{
    int port = cycle->victim[k];
    int taken[LOOP_CLASSES];
    if (k == 1) {
        memcpy(taken, cycle->second_taken, sizeof taken);
    } else if (subset_taken(cycle, k, port, actual_subset(cycle, k), taken) < 0) {
        memset(cover, 0, sizeof *cover);
        cover->complex = 1;
        return;
    }
    port_take(state, cycle, k, port, taken, k > 1 && !allow_below, allow_below, cover, result);
}

static void commit_prefix(const loop_state *state, loop_cycle *cycle, int64_t now)
{
    int stop = CAUSE_NONE;
    int blocked_cause = CAUSE_NONE;

    cycle->committed = 0;
    cycle->dropped_mask = 0;
    cycle->blocked_ports = 0;
    cycle->fallback_position = -1;
    cycle->cause = CAUSE_NONE;
    cycle->chain_error = 0;
    cycle->short_queue = -1;
    cycle->extension_request = -1;
    cycle->extension_busy = 0;

    for (int k = 0; k < cycle->count; k++) {
        const loop_arrival *arrival = &cycle->arrival[k];
        loop_result *result = &cycle->result[k];

        /* positions 2 and 3 stand on the speculation */
        if (k >= 2 && stop != CAUSE_NONE) {
            cycle->cause = stop;
            return;
        }
        if (k == 1) {
            second_position(state, cycle);
            if (stop == CAUSE_NONE && cycle->chain_victim != cycle->victim[1])
                cycle->chain_error = 1;
        }

        if (cycle->admit[k]) {
            memset(result, 0, sizeof *result);
            result->verdict = LOOP_ADMIT;
            result->visible = cycle->visible[k];
            result->victim_port = -1;
            result->victim_class = -1;
            cycle->committed++;
            continue;
        }

        /* covers on a port whose class an earlier take emptied are stale */
        if (k >= 2 && (cycle->blocked_ports & (1 << cycle->victim[k]))) {
            cycle->cause = blocked_cause;
            return;
        }

        loop_cover cover;
        if (k == 1)
            position_take(state, cycle, k, 0, &cover, NULL);
        else
            cover = cycle->cover[k][cycle->victim[k]][actual_subset(cycle, k)];

        loop_cover taken;
        if (cover.short_window || cover.complex) {
            /* fall back at the last decision cycle, when an arrival held
               behind could miss its bound after one more deferral, or when
               the window is full, since a refill cannot add to it then */
            int urgent = now >= arrival->accept_cycle + LOOP_LAST_DECISION || !cycle->may_defer[k];
            int queue = cycle->victim[k] * LOOP_CLASSES + cover.short_class;
            if (cover.short_window && cover.short_offset == 0 &&
                state->queue[queue].window >= loop_window_limit(state, queue)) {
                if (state->extension_queue < 0)
                    cycle->extension_request = queue;
                else if (state->extension_queue != queue && !urgent)
                    urgent = cycle->extension_busy = 1;
                else
                    urgent = 1;
            }
            if (!urgent) {
                cycle->cause = cover.short_window ? CAUSE_WINDOW_SHORT : CAUSE_COMPLEX;
                cycle->short_queue = cover.short_window ? queue : -1;
                return;
            }
            cycle->extension_request = -1;

            position_take(state, cycle, k, 1, &taken, result);
            if (taken.complex || taken.short_window) {
                cycle->cause = CAUSE_COMPLEX;
                return;
            }
            cycle->fallback_position = k;
        } else {
            position_take(state, cycle, k, 0, &taken, result);
        }
        cycle->committed++;

        /* what the decision leaves of the speculation for positions 2 and 3.
           A drop on the own port with nothing visible and no reservation on
           its class changes nothing the successors assumed. An emptied class
           or a take of two classes without surplus changes only covers on
           its own port. */
        int cause = CAUSE_NONE;
        if (taken.drop) {
            if (cycle->victim[k] != arrival->port || cycle->visible[k] != 0 ||
                state->resv[arrival->cls] != 0)
                cause = CAUSE_DROP;
            else
                cycle->dropped_mask |= 1 << k;
        } else if (taken.surplus > 0) {
            cause = CAUSE_SURPLUS;
        } else if (taken.classes > 1 || taken.emptied) {
            cycle->blocked_ports |= 1 << cycle->victim[k];
            if (blocked_cause == CAUSE_NONE)
                blocked_cause = taken.classes > 1 ? CAUSE_TWO_CLASSES : CAUSE_CLASS_EMPTIED;
        }
        if (stop == CAUSE_NONE)
            stop = cause;
    }
}

void loop_evaluate(const loop_state *state, loop_cycle *cycle, int64_t now)
{
    upfront_terms(state, cycle);
    free_prefix(state, cycle);
    pair_compares(state, cycle);
    victim_chain(cycle);
    lowest_classes(state, cycle);
    covers(state, cycle);
    commit_prefix(state, cycle, now);
}

/* first steps of a serial decision: the visible free count, then the deficit
   and the victim port, or -1 for an admission */
static int serial_victim(int free, const int *plen, const loop_arrival *arrival,
                         loop_result *result)
{
    int n = arrival->cells;
    int visible = free - arrival->hold;
    if (visible < 0)
        visible = 0;
    if (visible > free)
        visible = free;
    result->visible = visible;
    if (visible >= n) {
        result->verdict = LOOP_ADMIT;
        return -1;
    }
    result->deficit = n - visible;

    int victim = 0;
    int best = -1;
    for (int port = 0; port < LOOP_PORTS; port++) {
        int score = plen[port] + (port == arrival->port ? n : 0);
        if (score > best) {
            best = score;
            victim = port;
        }
    }
    return victim;
}

/* serial reference, on the exact view: a straddler's uncovered cells are
   free at once and its packet is gone */

void loop_serial_decide(const loop_state *state, const loop_arrival *arrival, loop_result *result)
{
    int free = state->free;
    int plen[LOOP_PORTS];

    memset(result, 0, sizeof *result);
    result->victim_port = -1;
    result->victim_class = -1;

    for (int port = 0; port < LOOP_PORTS; port++)
        plen[port] = state->plen[port];
    for (int queue = 0; queue < LOOP_QUEUES; queue++) {
        free += state->queue[queue].partial_cells;
        plen[queue / LOOP_CLASSES] -= state->queue[queue].partial_cells;
    }

    int victim = serial_victim(free, plen, arrival, result);
    if (victim < 0)
        return;
    int deficit = result->deficit;

    int limit = victim == arrival->port ? arrival->cls : LOOP_CLASSES;
    int offer[LOOP_CLASSES] = {0};
    int sum = 0;
    for (int cls = 0; cls < limit; cls++) {
        const loop_queue *q = &state->queue[victim * LOOP_CLASSES + cls];
        offer[cls] = loop_offer(state, victim * LOOP_CLASSES + cls, q->len - q->partial_cells,
                                q->elig - q->partial_cells);
        sum += offer[cls];
    }
    if (sum < deficit) {
        result->verdict = LOOP_DROP;
        return;
    }

    int rest = deficit;
    for (int cls = 0; cls < limit && rest > 0; cls++) {
        const loop_queue *q = &state->queue[victim * LOOP_CLASSES + cls];
        int taken = 0;
        for (int64_t index = q->tail - 1; index >= q->head && rest > 0 && taken < offer[cls];
             index--) {
            const loop_entry *entry = loop_queue_at(q, index);
            if (entry->partial)
                continue;
            taken += entry->cells;
            rest -= entry->cells;
            if (result->taken_count < LOOP_MAX_TAKEN)
                result->taken[result->taken_count++] = entry->id;
        }
        if (taken > 0 && result->victim_class < 0)
            result->victim_class = cls;
        result->take += taken;
    }
    result->verdict = LOOP_PUSHOUT;
    result->victim_port = victim;
    result->surplus = -rest;
}

/* the same policy on the loop's own view: a straddler keeps its uncovered
   cells and is taken one cell at a time, and a fallback takes the packets
   below the window up to its offer in cells */
void loop_view_decide(const loop_state *state, const loop_arrival *arrival, int fallback,
                      loop_result *result)
{
    memset(result, 0, sizeof *result);
    result->victim_port = -1;
    result->victim_class = -1;

    int victim = serial_victim(state->free, state->plen, arrival, result);
    if (victim < 0)
        return;
    int deficit = result->deficit;

    int limit = victim == arrival->port ? arrival->cls : LOOP_CLASSES;
    int offer[LOOP_CLASSES] = {0};
    int sum = 0;
    for (int cls = 0; cls < limit; cls++) {
        const loop_queue *q = &state->queue[victim * LOOP_CLASSES + cls];
        offer[cls] = loop_offer(state, victim * LOOP_CLASSES + cls, q->len, q->elig);
        sum += offer[cls];
    }
    if (sum < deficit) {
        result->verdict = LOOP_DROP;
        return;
    }

    int rest = deficit;
    for (int cls = 0; cls < limit && rest > 0; cls++) {
        const loop_queue *q = &state->queue[victim * LOOP_CLASSES + cls];
        int64_t window_low = q->tail - q->window;
        int taken = 0;
        for (int64_t index = q->tail - 1; index >= q->head && rest > 0 && taken < offer[cls];
             index--) {
            const loop_entry *entry = loop_queue_at(q, index);
            int cells = entry->cells;
            if (fallback && index < window_low)
                cells = min_int(cells, min_int(rest, offer[cls] - taken));
            else if (entry->partial)
                cells = min_int(cells, rest);
            taken += cells;
            rest -= cells;
            if (result->taken_count < LOOP_MAX_TAKEN)
                result->taken[result->taken_count++] = entry->id;
        }
        if (taken > 0 && result->victim_class < 0)
            result->victim_class = cls;
        result->take += taken;
    }
    result->verdict = LOOP_PUSHOUT;
    result->victim_port = victim;
    result->surplus = rest < 0 ? -rest : 0;
    result->fallback = fallback;
}

int loop_results_differ(const loop_result *a, const loop_result *b)
{
    if (a->verdict != b->verdict)
        return 1;
    if (a->verdict != LOOP_PUSHOUT)
        return 0;
    if (a->victim_port != b->victim_port || a->victim_class != b->victim_class ||
        a->taken_count != b->taken_count)
        return 1;
    for (int index = 0; index < a->taken_count; index++)
        if (a->taken[index] != b->taken[index])
            return 1;
    return 0;
}

/* the same packets and the same cells of them */
int loop_results_differ_in_cells(const loop_result *a, const loop_result *b)
{
    if (loop_results_differ(a, b))
        return 1;
    return a->visible != b->visible || a->take != b->take || a->surplus != b->surplus;
}

void loop_result_format(const loop_result *result, char *text, int size)
{
    static const char *const verdict_name[] = {"admit", "pushout", "drop"};
    int used = snprintf(text, (size_t)size, "%s vis %d deficit %d", verdict_name[result->verdict],
                        result->visible, result->deficit);
    if (result->verdict == LOOP_PUSHOUT && used < size) {
        used += snprintf(text + used, (size_t)(size - used), " victim %d/%d take %d surplus %d [",
                         result->victim_port, result->victim_class, result->take, result->surplus);
        for (int index = 0; index < result->taken_count && used < size - 12; index++)
            used += snprintf(text + used, (size_t)(size - used), "%s%u", index ? " " : "",
                             result->taken[index]);
        if (used < size - 1)
            snprintf(text + used, (size_t)(size - used), "]");
    }
}
