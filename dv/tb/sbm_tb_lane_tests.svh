// rates the push-out engine must sustain, in evicted packets per cycle
localparam real CLAIM_RATE_129 = 1.68;
localparam real CLAIM_RATE_64 = 2.98;
localparam real LINE_READY_LIMIT = 99.9;

// descriptor source of these tests, kept two deep so that no cycle goes without an offer
bit lane_source = 0;
int lane_length = 64;
int lane_port_min = 0;
int lane_port_max = 7;
int lane_class_min = 0;
int lane_class_max = 7;

// port events, sampled on the falling edge and dated with the cycle of the next rising edge
bit lane_measure = 0;
longint lane_window_cycles = 0;
longint lane_ready_cycles = 0;
longint lane_window_evictions = 0;
int lane_events_max = 0;
int lane_events_histogram[NUM_PIPES+1];
int lane_events_at[4];
bit lane_used[NUM_PIPES];
int lane_claims_of_queue[NUM_QUEUES];
int lane_evictions_of_queue[NUM_QUEUES];
int lane_four_victims = 0;
int lane_last_beat_cycle[NUM_PORTS];
int lane_evict_cycle[int];
int lane_distinct_at[4];
int lane_distinct_max = 0;
int lane_distinct_four = 0;
bit [3:0] lane_victim_mask_at[4];
int lane_outstanding_at[4][4];

function automatic void lane_clear();
  lane_window_cycles = 0;
  lane_ready_cycles = 0;
  lane_window_evictions = 0;
  lane_events_max = 0;
  lane_four_victims = 0;
  lane_distinct_max = 0;
  lane_distinct_four = 0;
  for (int k = 0; k <= NUM_PIPES; k++) lane_events_histogram[k] = 0;
  for (int k = 0; k < NUM_PIPES; k++) lane_used[k] = 0;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    lane_claims_of_queue[q] = 0;
    lane_evictions_of_queue[q] = 0;
  end
endfunction

always @(negedge clk) begin
  if (!rst_n) begin
    for (int k = 0; k < 4; k++) lane_events_at[k] = 0;
  end else begin
    automatic int events = 0;
    automatic int victims = 0;
    automatic bit victim_port_seen[NUM_PORTS];

    // eviction lanes
    for (int k = 0; k < NUM_PIPES; k++) begin
      if (m_evict_valid[k]) begin
        events++;
        lane_used[k] = 1;
        lane_evictions_of_queue[m_evict_queue[k*6+:6]]++;
      end
    end
    lane_events_at[(cycle+1)%4] = events;
    lane_events_histogram[events]++;
    if (events > lane_events_max) lane_events_max = events;

    // claims per victim queue, four push-outs of a cycle on four victim ports
    for (int j = 0; j < NUM_PORTS; j++) victim_port_seen[j] = 0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (m_verdict_valid[p] && m_verdict_code[p*3+:3] == ADMIT_PUSHOUT) begin
        automatic int port = m_verdict_victim_port[p*3+:3];
        lane_claims_of_queue[port*8+m_verdict_victim_class[p*3+:3]]++;
        if (!victim_port_seen[port]) victims++;
        victim_port_seen[port] = 1;
      end
    end
    if (victims == NUM_PIPES) lane_four_victims++;
    for (int j = 0; j < 4; j++) lane_outstanding_at[(cycle+1)%4][j] = lane_outstanding(j * 8);

    for (int j = 0; j < NUM_PORTS; j++)
    if (m_deq_valid[j] && m_deq_ready[j] && m_deq_last[j]) lane_last_beat_cycle[j] = cycle + 1;

    if (lane_measure) begin
      lane_window_cycles++;
      lane_window_evictions += events;
      if (&s_desc_ready) lane_ready_cycles++;
    end

    if (lane_source) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        while (directed_desc[p].size() < 2) begin
          descriptor_t d;
          d.port = $urandom_range(lane_port_max, lane_port_min);
          d.cls = $urandom_range(lane_class_max, lane_class_min);
          d.length = lane_length;
          directed_desc[p].push_back(d);
        end
      end
    end
  end
end

// events of a cycle by queue, and the cycle each packet was evicted
always @(negedge clk) begin
  if (!rst_n) begin
    for (int k = 0; k < 4; k++) begin
      lane_distinct_at[k] = 0;
      lane_victim_mask_at[k] = 0;
    end
  end else begin
    automatic bit queue_seen[NUM_QUEUES];
    automatic int distinct = 0;
    automatic bit [3:0] victims = 0;
    for (int q = 0; q < NUM_QUEUES; q++) queue_seen[q] = 0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      if (m_evict_valid[k]) begin
        automatic int queue = m_evict_queue[k*6+:6];
        automatic int first = m_evict_cell[k*CELL_W+:CELL_W];
        if (cell_state[first] == CELL_QUEUED) lane_evict_cycle[cell_owner[first]] = cycle + 1;
        if (!queue_seen[queue]) distinct++;
        queue_seen[queue] = 1;
        if (queue % 8 == 0 && queue < 32) victims[queue/8] = 1;
      end
    end
    lane_distinct_at[(cycle+1)%4] = distinct;
    lane_victim_mask_at[(cycle+1)%4] = victims;
    if (distinct > lane_distinct_max) lane_distinct_max = distinct;
    if (distinct == NUM_PIPES) lane_distinct_four++;
  end
end

function automatic int lane_recent_events();
  int total = 0;
  for (int k = 0; k < 4; k++) total += lane_events_at[k];
  return total;
endfunction

function automatic int lane_outstanding(int queue);
  return lane_claims_of_queue[queue] - lane_evictions_of_queue[queue];
endfunction

task automatic lane_stop_source();
  lane_source = 0;
  @(negedge clk);
  for (int p = 0; p < NUM_PIPES; p++) directed_desc[p].delete();
endtask

// the fill leaves the buffer full, so settle only until the last commit
task automatic lane_settle();
  wait_ingress_idle();
  wait_cycles(READ_LATENCY + FREE_SETTLE);
endtask

// Reset in a falling edge at which claimed packets are still waiting for their events and an
// event has just been seen. The held descriptors and requests must be taken in the first cycle
// after initialization.
task automatic lane_reset_and_check(string what);
  int unsigned value;
  int resume;
  int first;
  int events;
  bit error;
  rst_n <= 1'b0;
  @(posedge clk);
  events = evict_events;
  forget_state();
  for (int p = 0; p < NUM_PIPES; p++) directed_desc[p].delete();
  first = next_packet_id;
  for (int p = 0; p < NUM_PIPES; p++) send(p, 2 * p, 7, (1 + 9 * p) * 128);
  for (int j = 0; j < NUM_PORTS; j++) directed_deq[j].delete();
  for (int j = 0; j < NUM_PORTS; j++) directed_deq[j].push_back(7);
  wait_cycles(3);
  forget_state();
  rst_n <= 1'b1;
  resume = cycle;
  apb_access(0, REG_ID, 0, value, error);
  check(!error && value == ID_VALUE, $sformatf("%s: first access after reset reads 0x%08x", what,
                                               value));
  apb_read(REG_FREE_CELLS, value);
  check(value == NUM_CELLS || desc_ready_cycle >= 0, $sformatf(
        "%s: FREE_CELLS reads %0d during the sweep", what, value));
  while (desc_ready_cycle < 0 || deq_ready_cycle < 0) @(posedge clk);
  apb_read(REG_STATUS, value);
  check(value[0] == 1'b1, $sformatf("%s: STATUS[0] low after initialization", what));
  wait_ingress_idle();
  for (int j = 0; j < NUM_PORTS; j++) wait_port_idle(j);
  $display("[%0d] %s: initialization after reset took %0d cycles", cycle, what,
           desc_ready_cycle - resume);
  check(desc_ready_cycle == deq_ready_cycle, $sformatf(
        "%s: descriptor ready rose in %0d, dequeue ready in %0d", what, desc_ready_cycle,
        deq_ready_cycle));
  for (int k = 0; k < NUM_PIPES; k++) begin
    check(packets.exists(first + k) && packets[first+k].handshake_cycle == desc_ready_cycle,
          $sformatf("%s: held descriptor %0d not taken in the first cycle after initialization",
                    what, k));
    if (packets.exists(first + k)) expect_verdict(first + k, ADMIT, 0, 0);
  end
  for (int j = 0; j < NUM_PORTS; j++)
    check(deq_request_cycle[j] == deq_ready_cycle, $sformatf(
          "%s: port %0d request held through reset taken in %0d, ready in %0d", what, j,
          deq_request_cycle[j], deq_ready_cycle));
  check(evict_events == events, $sformatf("%s: %0d eviction events after the reset", what,
                                          evict_events - events));
endtask

// the model's claimed packets all evicted, with the events it still holds matched
task automatic lane_wait_evictions(string what);
  int stop = cycle + START_WINDOW + NUM_CELLS;
  while (sbm_model_count(COUNT_PENDING_EVICTIONS) != 0 && cycle < stop) @(negedge clk);
  check(sbm_model_count(COUNT_PENDING_EVICTIONS) == 0, $sformatf(
        "%s: %0d claimed packets still unevicted after %0d cycles", what,
        sbm_model_count(COUNT_PENDING_EVICTIONS), START_WINDOW + NUM_CELLS));
  wait_cycles(8);
endtask

// wait in falling edges for claims still unevicted while an event is seen, then reset
task automatic lane_reset_in_flight(string what, int skip, int limit, output bit reached);
  int stop = cycle + limit;
  int pending;
  int found = 0;
  reached = 0;
  while (cycle < stop) begin
    @(negedge clk);
    if (lane_events_at[cycle%4] == 0) continue;
    pending = sbm_model_count(COUNT_PENDING_EVICTIONS);
    if (pending <= lane_recent_events()) continue;
    if (found++ < skip) continue;
    $display("[%0d] %s: reset with %0d claimed packets unevicted, %0d events in the last cycles",
             cycle, what, pending, lane_recent_events());
    reached = 1;
    break;
  end
  check(reached, $sformatf("%s: no cycle with evictions in flight within %0d cycles", what,
                           limit));
  lane_source = 0;
  desc_random = 0;
  deq_random = 0;
  target_source = 0;
endtask

// reset_full at full rate: the buffer filled by all four pipes in every cycle, then a reset
// while claimed packets are still being evicted, then traffic again
task automatic test_reset_full_rate();
  // the rounds of reset_full take too long to fill the full-size buffer
  if (NUM_CELLS < 65536) test_reset_full();
  for (int round = 0; round < 2; round++) begin
    bit reached;
    int pushouts_before;
    length_mode = 1;
    port_mode = 2;
    target_classes.delete();
    for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 100;
    target_load = 100;
    target_source = 1;
    begin
      int start = cycle;
      int stop = cycle + NUM_CELLS / 2 + 20000;
      while (sbm_model_free() != 0 && cycle < stop) @(posedge clk);
      check(sbm_model_free() == 0, $sformatf("full rate round %0d: the buffer never filled",
                                             round));
      $display("[%0d] full rate round %0d: buffer full after %0d cycles, %0d evictions so far",
               cycle, round, cycle - start, evict_events);
    end
    lane_reset_in_flight($sformatf("full rate round %0d", round), 4 * round,
                         NUM_CELLS / 2 + 20000, reached);
    target_load = 0;
    lane_reset_and_check($sformatf("full rate round %0d", round));

    // traffic again, filled at full rate until it pushes out, then with dequeues
    pushouts_before = pushout_verdicts;
    length_mode = 1;
    port_mode = 1;
    target_load = 100;
    target_source = 1;
    begin
      int stop = cycle + NUM_CELLS / 2 + 20000;
      while (pushout_verdicts == pushouts_before && cycle < stop) @(posedge clk);
    end
    target_stop_source();
    check(pushout_verdicts > pushouts_before, $sformatf(
          "full rate round %0d: no push-out in the traffic after reset", round));
    random_traffic(4000, 90, 90, 60, 40);
    drain();
    check_all_free($sformatf("full rate round %0d", round));
  end
endtask

// one hot queue, port 0 class 0, in one-cell packets, every arrival to another port
task automatic test_hot_queue(int length, real limit, string name);
  int hot = NUM_CELLS * 7 / 8;
  int rest = NUM_CELLS - hot;
  int window = target_plusarg("HOT_CYCLES", NUM_CELLS / 2);
  int admits_before;
  int pushouts_before;
  int drops_before;
  int pushouts;
  int drops;
  int evictions_before;
  real rate;
  fill_queue(0, 0, hot, 1);
  for (int p = 1; p < NUM_PORTS; p++) fill_queue(p, 1, rest / 7 + (p <= rest % 7 ? 1 : 0), 8);
  lane_settle();
  check(free_cell_count() == 0, $sformatf("%s: %0d cells left free", name, free_cell_count()));

  lane_clear();
  lane_length = length;
  lane_port_min = 1;
  lane_port_max = 7;
  lane_class_min = 0;
  lane_class_max = 7;
  evictions_before = evict_events;
  lane_source = 1;
  while (evict_events == evictions_before && cycle < cycle_limit) @(posedge clk);
  wait_cycles(64);

  // steady part, while the hot queue is still the longest port by far
  admits_before = verdict_count[ADMIT];
  pushouts_before = verdict_count[ADMIT_PUSHOUT];
  drops_before = verdict_count[DROP_POLICY];
  @(negedge clk);
  lane_measure = 1;
  while (lane_window_cycles < window && queue_cells(0) > NUM_CELLS / 4) @(negedge clk);
  lane_measure = 0;
  pushouts = verdict_count[ADMIT_PUSHOUT] - pushouts_before;
  drops = verdict_count[DROP_POLICY] - drops_before;
  lane_stop_source();
  lane_settle();
  lane_wait_evictions(name);

  rate = (lane_window_cycles == 0) ? 0.0 : real'(lane_window_evictions) / lane_window_cycles;
  $display("%s: %0d evictions in %0d cycles, at most %0d in one cycle, lanes used %0b%0b%0b%0b",
           name, lane_window_evictions, lane_window_cycles, lane_events_max, lane_used[3],
           lane_used[2], lane_used[1], lane_used[0]);
  $display("%s: %0d admit, %0d push-out, %0d policy drop in the window, %0d cells left in the hot queue",
           name, verdict_count[ADMIT] - admits_before, pushouts, drops, queue_cells(0));
  $display("RATIO %s_evictions %0.4f packets per cycle, required %0.2f", name, rate, limit);
  check(lane_window_cycles > 0 && lane_window_evictions > 0 && pushouts > 0, $sformatf(
        "%s: no eviction in the window, the measurement is void", name));
  check(rate >= limit, $sformatf("%s: %0.4f evicted packets per cycle, required %0.2f", name,
                                 rate, limit));
endtask

// 64-byte packets on all four pipes in every cycle with the buffer full
task automatic test_line_rate_64();
  int window = target_plusarg("LINE_CYCLES", 20000);
  longint cycles = 0;
  longint ready = 0;
  int arrivals = 0;
  int pushouts = 0;
  int drops = 0;
  int rounds = 0;
  int most = 0;
  real percent;

  // Each round fills every queue of ports 0 to 3 with one-cell packets and sends class 7 to
  // ports 4 to 7, so every claim names one packet from a window and leaves no surplus. A
  // round ends before the windows run dry, because a claim beyond a window holds back the
  // next claims on its queue.
  while (cycles < window) begin
    int admits_before;
    int pushouts_before;
    int drops_before;
    int pipe = 0;
    for (int k = 0; k < NUM_CELLS / 32; k++)
      for (int q = 0; q < 32; q++) begin
        send(pipe, q / 8, q % 8, 64);
        pipe = (pipe + 1) % NUM_PIPES;
      end
    lane_settle();
    check(free_cell_count() == 0, $sformatf("line rate: %0d cells free after the fill",
                                            free_cell_count()));
    lane_clear();
    lane_length = 64;
    lane_port_min = 4;
    lane_port_max = 7;
    lane_class_min = 7;
    lane_class_max = 7;
    pushouts_before = verdict_count[ADMIT_PUSHOUT];
    lane_source = 1;
    while (verdict_count[ADMIT_PUSHOUT] == pushouts_before) @(posedge clk);

    admits_before = verdict_count[ADMIT];
    pushouts_before = verdict_count[ADMIT_PUSHOUT];
    drops_before = verdict_count[DROP_POLICY];
    @(negedge clk);
    lane_measure = 1;
    while (cycles + lane_window_cycles < window &&
           verdict_count[ADMIT_PUSHOUT] - pushouts_before < NUM_CELLS * 3 / 8)
      @(negedge clk);
    lane_measure = 0;
    cycles += lane_window_cycles;
    ready += lane_ready_cycles;
    pushouts += verdict_count[ADMIT_PUSHOUT] - pushouts_before;
    drops += verdict_count[DROP_POLICY] - drops_before;
    arrivals += verdict_count[ADMIT_PUSHOUT] - pushouts_before + verdict_count[DROP_POLICY] -
        drops_before + verdict_count[ADMIT] - admits_before;
    if (lane_events_max > most) most = lane_events_max;
    rounds++;
    lane_stop_source();
    drain();
  end

  percent = (cycles == 0) ? 0.0 : 100.0 * ready / cycles;
  $display("line rate: %0d of %0d cycles with every pipe ready in %0d rounds, %0d arrivals: %0d push-out, %0d policy drop, at most %0d evictions in one cycle",
           ready, cycles, rounds, arrivals, pushouts, drops, most);
  $display("RATIO line_rate_64_ready %0.4f %% of cycles, required %0.1f %%", percent,
           LINE_READY_LIMIT);
  check(arrivals > 0 && pushouts > 0, "line rate: no push-out measured, the measurement is void");
  check(pushouts * 10 >= arrivals * 9, $sformatf(
        "line rate: %0d of %0d arrivals pushed out, the buffer was not kept full", pushouts,
        arrivals));
  check(percent >= LINE_READY_LIMIT, $sformatf(
        "line rate: every pipe ready in %0.4f %% of cycles, required %0.1f %%", percent,
        LINE_READY_LIMIT));
endtask

// four victim ports of equal length, arrivals to the other four, so the four claims of a
// cycle go to four queues
task automatic lane_four_victims_fill(int packet_cells);
  for (int j = 0; j < 4; j++) fill_queue(j, 0, NUM_CELLS / 4, packet_cells);
  lane_settle();
  check(free_cell_count() == 0, $sformatf("four queues: %0d cells left free", free_cell_count()));
endtask

task automatic lane_four_victims_burst(int cells, int rounds);
  for (int k = 0; k < rounds; k++) for (int p = 0; p < NUM_PIPES; p++) send(p, 4 + p, 7, cells * 128);
endtask

// dr-6 and dr-7: claims outstanding on four queues at once
task automatic test_four_queue_claims();
  int sizes[2] = '{8, 1};
  int best = 0;
  int best_queues = 0;
  int four_victims = 0;
  int four_queues = 0;
  if (!need_cells(1024)) return;
  foreach (sizes[variant]) begin
    int first = next_packet_id;
    int burst;
    int last_verdict = 0;
    int first_event = -1;
    int last_event = -1;
    lane_four_victims_fill(sizes[variant]);
    lane_clear();
    burst = next_packet_id;
    lane_four_victims_burst(sizes[variant], 12);
    wait_ingress_idle();
    lane_wait_evictions("four queues");
    for (int id = first; id < next_packet_id; id++)
      if (packets[id].port >= 4) check(packets[id].code == ADMIT_PUSHOUT, $sformatf(
            "four queues: arrival %0d got code %0d", id, packets[id].code));
    for (int j = 0; j < 4; j++)
      check(lane_claims_of_queue[j*8] == 12 && lane_evictions_of_queue[j*8] == 12, $sformatf(
            "four queues %0d-cell: queue %0d had %0d claims and %0d evictions, expected 12", sizes[variant],
            j * 8, lane_claims_of_queue[j*8], lane_evictions_of_queue[j*8]));
    for (int id = burst; id < next_packet_id; id++)
      if (packets[id].verdict_cycle > last_verdict) last_verdict = packets[id].verdict_cycle;
    for (int j = 0; j < 4; j++) begin
      for (int id = first; id < burst; id++) begin
        if (packets[id].queue == j * 8 && lane_evict_cycle.exists(id)) begin
          if (first_event < 0 || lane_evict_cycle[id] < first_event) first_event = lane_evict_cycle[id];
          if (lane_evict_cycle[id] > last_event) last_event = lane_evict_cycle[id];
        end
      end
    end
    $display("four queues %0d-cell: %0d cycles with push-outs on four victim ports, events per cycle: one %0d, two %0d, three %0d, four %0d, %0d cycles with events of four queues, lanes used %0b%0b%0b%0b",
             sizes[variant], lane_four_victims, lane_events_histogram[1], lane_events_histogram[2],
             lane_events_histogram[3], lane_events_histogram[4], lane_distinct_four, lane_used[3],
             lane_used[2], lane_used[1], lane_used[0]);
    $display("four queues %0d-cell: 48 claims, events from cycle %0d to %0d, last verdict in %0d",
             sizes[variant], first_event, last_event, last_verdict);

    // the claims of the four queues are served at once when one cycle carries events of all four
    check(lane_used[0] && lane_used[1] && lane_used[2] && lane_used[3], $sformatf(
          "four queues %0d-cell: lanes used %0b%0b%0b%0b, expected all four", sizes[variant],
          lane_used[3], lane_used[2], lane_used[1], lane_used[0]));
    check(lane_distinct_four > 0, $sformatf(
          "four queues %0d-cell: no cycle with events of the four claimed queues, at most %0d",
          sizes[variant], lane_distinct_max));
    if (lane_events_max > best) best = lane_events_max;
    if (lane_distinct_max > best_queues) best_queues = lane_distinct_max;
    four_victims += lane_four_victims;
    four_queues += lane_distinct_four;
    drain();
    check_all_free($sformatf("four queues %0d-cell", sizes[variant]));
  end
  $display("RATIO four_queue_claims %0d evictions at most in one cycle on %0d queues, %0d cycles with events of four queues, required 4",
           best, best_queues, four_queues);
  check(four_victims > 0, "four queues: no cycle with push-outs on four victim ports");
  check(best == NUM_PIPES, $sformatf(
        "four queues: at most %0d evictions in one cycle, never four on the four lanes", best));
endtask

// A queue's head starts while the buffer has almost no free cell, and a new packet for the
// same queue arrives as the head's cells return, so it is likely to reuse them and to commit
// while the head is still being read.
task automatic test_head_reuse();
  int heads[6] = '{1, 2, 5, 12, 40, 72};
  int offsets[4];
  int reused = 0;
  int first_reused = 0;
  int during = 0;
  int trials = 0;
  if (!need_cells(1024)) return;
  offsets = '{0, READ_LATENCY - 1, READ_LATENCY + 1, READ_LATENCY + 4};
  foreach (heads[h]) begin
    for (int second = 0; second < 2; second++) begin
      foreach (offsets[o]) begin
        int head;
        int behind = 0;
        int arrival;
        int request;
        int spare = (h + o) % 3;
        int used = heads[h] + (second ? 3 : 0);
        int arrival_cells = 1 + (o + second) % 2;
        sbm_packet head_packet;
        sbm_packet arrival_packet;
        bit hit = 0;
        bit first_hit = 0;
        send_and_wait(0, 0, 0, heads[h] * 128, head);
        if (second) send_and_wait(1, 0, 0, 3 * 128, behind);
        fill_queue(3, 0, NUM_CELLS - used - spare, MAX_CELLS);
        lane_settle();
        check(free_cell_count() == spare, $sformatf("head reuse: %0d cells free, expected %0d",
                                                    free_cell_count(), spare));

        request = cycle;
        directed_deq[0].push_back(0);
        @(posedge clk);
        while (deq_offer_cycle[0] <= request) @(posedge clk);
        check(deq_first_id[0] == head, $sformatf("head reuse: response %0d, expected head %0d",
                                                 deq_first_id[0], head));
        wait_cycles(offsets[o]);
        arrival = next_packet_id;
        send(2, 0, 0, arrival_cells * 128 - 32);
        wait_port_idle(0);
        wait_ingress_idle();
        wait_cycles(READ_LATENCY + FREE_SETTLE);

        head_packet = packets[head];
        arrival_packet = packets[arrival];
        check(arrival_packet.queue == 0 && arrival_packet.state == PKT_QUEUED, $sformatf(
              "head reuse: arrival %0d in state %0d", arrival, arrival_packet.state));
        foreach (arrival_packet.addresses[i]) begin
          foreach (head_packet.addresses[k]) if (arrival_packet.addresses[i] == head_packet.addresses[k]) hit = 1;
          if (arrival_packet.addresses[i] == head_packet.addresses[0]) first_hit = 1;
        end
        trials++;
        if (hit) reused++;
        if (first_hit) first_reused++;
        if (hit && arrival_packet.commit_cycle <= lane_last_beat_cycle[0]) during++;
        $display("[%0d] head reuse: head %0d cells, %0s, offset %0d, spare %0d: arrival code %0d, %0s, committed %0d, head read until %0d",
                 cycle, heads[h], second ? "one packet behind" : "alone", offsets[o], spare,
                 arrival_packet.code, first_hit ? "head's first cell" : hit ? "a head cell" :
                 "no head cell", arrival_packet.commit_cycle, lane_last_beat_cycle[0]);

        // the queue must then give the packet behind the head, then the arrival
        if (second) begin
          dequeue_one(0, 0);
          check(deq_first_id[0] == behind, $sformatf(
                "head reuse: response %0d, expected the packet behind the head %0d",
                deq_first_id[0], behind));
        end
        dequeue_one(0, 0);
        check(deq_first_id[0] == arrival, $sformatf("head reuse: response %0d, expected arrival %0d",
                                                    deq_first_id[0], arrival));
        drain();
        check_all_free("head reuse");
      end
    end
  end
  $display("head reuse: %0d trials, %0d arrivals took a cell of the started head, %0d its first cell, %0d of them committed while the head was read",
           trials, reused, first_reused, during);
  check(reused > 0, "head reuse: no arrival took a cell of the started head");
  check(during > 0, "head reuse: no arrival with a head cell committed while the head was read");
endtask

// dr-13: a start and a claim on a one-packet queue in consecutive cycles and in one cycle
task automatic test_start_claim_consecutive();
  int singles[5] = '{1, 4, 10, 33, 72};
  int seen[int];
  int latency = 2;
  int repeats = target_plusarg("MEETING_REPEATS", 2);
  if (!need_cells(1024)) return;
  foreach (singles[s]) begin
    int cells = singles[s];
    int claims[3];
    claims = '{1, cells, (cells + 5 > MAX_CELLS) ? MAX_CELLS : cells + 5};
    for (int repeat_index = 0; repeat_index < repeats; repeat_index++) begin
      foreach (claims[c]) begin
        for (int target = -1; target <= 1; target++) begin
          int single;
          int tail;
          int id;
          int offset = latency - 2 - target;
          int request;
          int start;
          int decision;
          int response;
          fill_queue(1, 0, cells, cells);
          single = next_packet_id - 1;
          fill_queue(1, 1, NUM_CELLS - cells - 6, MAX_CELLS);
          fill_queue(1, 1, 6, 6);
          lane_settle();
          check(free_cell_count() == 0, $sformatf("consecutive: %0d cells left free",
                                                  free_cell_count()));
          tail = queue_list[9][$].id;

          id = next_packet_id;
          if (offset <= 0) begin
            send(2, 2, 7, claims[c] * 128);
            wait_cycles(-offset);
            directed_deq[1].push_back(0);
          end else begin
            directed_deq[1].push_back(0);
            wait_cycles(offset);
            send(2, 2, 7, claims[c] * 128);
          end
          wait_port_idle(1);
          request = deq_request_cycle[1];
          start = deq_start_cycle[1];
          response = deq_first_id[1];
          wait_ingress_idle();
          lane_wait_evictions("consecutive");
          decision = packets[id].handshake_cycle + 2;
          if (response == single) latency = start - request;
          if (!seen.exists(start - decision)) seen[start-decision] = 0;
          seen[start-decision]++;

          // a start is applied before the arrivals of its cycle
          if (start <= decision) begin
            check(response == single, $sformatf(
                  "consecutive %0d-cell single, %0d-cell claim, start %0d decision %0d: response %0d, expected %0d",
                  cells, claims[c], start, decision, response, single));
            expect_verdict(id, ADMIT_PUSHOUT, 1, 1);
            expect_state(single, PKT_STARTED, "consecutive, start first");
            expect_state(tail, PKT_EVICTED, "consecutive, start first");
          end else begin
            check(response == -1, $sformatf(
                  "consecutive %0d-cell single, %0d-cell claim, start %0d decision %0d: response %0d, expected empty",
                  cells, claims[c], start, decision, response));
            expect_verdict(id, ADMIT_PUSHOUT, 1, 0);
            expect_state(single, PKT_EVICTED, "consecutive, claim first");
            if (claims[c] <= cells) expect_state(tail, PKT_QUEUED, "consecutive, claim first");
          end
          drain();
          check_all_free("consecutive");
        end
      end
    end
  end
  foreach (seen[k]) $display("consecutive: start minus claim decision %0d seen %0d times", k, seen[k]);
  for (int k = -1; k <= 1; k++)
    check(seen.exists(k) && seen[k] >= 5, $sformatf(
          "consecutive: start minus claim decision %0d seen %0d times, expected at least 5", k,
          seen.exists(k) ? seen[k] : 0));
endtask

// reset while claims on four queues are being evicted
task automatic test_reset_lanes();
  if (!need_cells(1024)) return;
  for (int round = 0; round < 3; round++) begin
    bit reached = 0;
    bit fallback = 0;
    int found = 0;
    int stop;
    int pushouts_before;
    lane_four_victims_fill(round == 1 ? 1 : 8);
    lane_clear();
    lane_four_victims_burst(round == 1 ? 1 : 8, 12);

    // Four walks are under way, as far as the ports show, in a cycle that carries events of the
    // four victim queues while each of them still has claims to evict. Round 0 resets at the
    // first such cycle and later rounds further in, but never after a queue is down to its last
    // two claims, and then a cycle with events and claims on all four queues is taken instead.
    stop = cycle + 2000;
    while (cycle < stop && !reached && !fallback) begin
      int busy = 0;
      int least = 1 << 30;
      int slot;
      @(negedge clk);
      slot = cycle % 4;
      for (int j = 0; j < 4; j++) begin
        if (lane_outstanding_at[slot][j] > 0) busy++;
        if (lane_outstanding_at[slot][j] < least) least = lane_outstanding_at[slot][j];
      end
      if (busy == 4 && lane_victim_mask_at[slot] == 4'hF) begin
        if (found++ >= round || least <= 2) reached = 1;
      end else if (busy == 4 && lane_events_at[slot] != 0 && least <= 2) begin
        fallback = 1;
      end
      if (reached || fallback)
        $display("[%0d] reset lanes round %0d: events of %0d queues (victim queues %b) in cycle %0d, claims left %0d/%0d/%0d/%0d, lanes used %0b%0b%0b%0b",
                 cycle, round, lane_distinct_at[slot], lane_victim_mask_at[slot], cycle,
                 lane_outstanding_at[slot][0], lane_outstanding_at[slot][1],
                 lane_outstanding_at[slot][2], lane_outstanding_at[slot][3], lane_used[3],
                 lane_used[2], lane_used[1], lane_used[0]);
    end
    check(reached || fallback, $sformatf(
          "reset lanes round %0d: claims on four queues never in flight together", round));
    check(reached, $sformatf(
          "reset lanes round %0d: no cycle with events of the four victim queues while all four had claims left, at most %0d queues in one cycle",
          round, lane_distinct_max));
    lane_reset_and_check($sformatf("reset lanes round %0d", round));

    // traffic again, with push-out
    pushouts_before = pushout_verdicts;
    length_mode = 1;
    port_mode = 1;
    random_traffic(5000, 90, 90, 60, 20);
    check(pushout_verdicts > pushouts_before, $sformatf(
          "reset lanes round %0d: no push-out in the traffic after reset", round));
    drain();
    check_all_free($sformatf("reset lanes round %0d", round));
  end
endtask

// The class 0 queue of each of ports 0 to 3 is claimed down to its head by four arrivals of one
// cycle while requests for those queues are made before, with or after the claims. Variants:
// three 4-cell packets named, one 10-cell packet named, a 10-cell head under 20 one-cell packets
// taken beyond the window whole, and the same head left as the straddler. The surplus of an
// earlier arrival of the cycle, at most 7 cells of a class 1 packet, may lower a deficit, and
// the arrival sizes allow for it.
task automatic walk_meets_fill(int variant, int port, output int head);
  int used;
  head = next_packet_id;
  case (variant)
    0: begin
      fill_queue(port, 0, 12, 4);
      used = 12;
    end
    1: begin
      fill_queue(port, 0, 10, 10);
      used = 10;
    end
    default: begin
      fill_queue(port, 0, 10, 10);
      fill_queue(port, 0, 20, 1);
      used = 30;
    end
  endcase
  fill_queue(port, 1, NUM_CELLS / 4 - used, 8);
endtask

task automatic test_walk_meets_dequeue();
  int offsets[11] = '{-6, -3, -2, -1, 0, 1, 2, 3, 5, 8, 12};
  int claim_cells[4] = '{20, 20, 40, 29};
  string names[4] = '{"named", "single", "beyond", "straddler"};
  int start_first[4];
  int walk_pending[4];
  int walk_waited[4];
  int walk_before[4];
  int wait_max = 0;
  if (!need_cells(1024)) return;
  foreach (names[v]) begin
    start_first[v] = 0;
    walk_pending[v] = 0;
    walk_waited[v] = 0;
    walk_before[v] = 0;
  end
  foreach (names[variant]) begin
    foreach (offsets[o]) begin
      int heads[4];
      int first;
      int decision;
      int offset = offsets[o];
      for (int p = 0; p < 4; p++) walk_meets_fill(variant, p, heads[p]);
      lane_settle();
      check(free_cell_count() == 0, $sformatf("walk meets dequeue: %0d cells left free",
                                              free_cell_count()));
      for (int p = 0; p < 4; p++)
        check(queue_list[p*8].size() != 0 && queue_list[p*8][0].id == heads[p], $sformatf(
              "walk meets dequeue: packet %0d is not the head of queue %0d", heads[p], p * 8));

      // requests of the four class 0 queues against four claims of one cycle
      first = next_packet_id;
      if (offset <= 0) begin
        for (int p = 0; p < 4; p++) directed_deq[p].push_back(0);
        wait_cycles(-offset);
        for (int p = 0; p < NUM_PIPES; p++) send(p, 4 + p, 7, claim_cells[variant] * 128);
      end else begin
        for (int p = 0; p < NUM_PIPES; p++) send(p, 4 + p, 7, claim_cells[variant] * 128);
        wait_cycles(offset);
        for (int p = 0; p < 4; p++) directed_deq[p].push_back(0);
      end
      for (int p = 0; p < 4; p++) wait_port_idle(p);
      wait_ingress_idle();
      lane_wait_evictions("walk meets dequeue");
      check(same_cycle(first, 4), "walk meets dequeue: the four claims were not made in one cycle");
      decision = packets[first].handshake_cycle + 2;
      for (int k = 0; k < 4; k++)
        check(packets[first+k].code == ADMIT_PUSHOUT, $sformatf(
              "walk meets dequeue: arrival %0d got code %0d", first + k, packets[first+k].code));
      $display("[%0d] walk meets dequeue %s, offset %0d: victims %0d/%0d, %0d/%0d, %0d/%0d, %0d/%0d",
               cycle, names[variant], offset, packets[first].victim_port,
               packets[first].victim_class, packets[first+1].victim_port,
               packets[first+1].victim_class, packets[first+2].victim_port,
               packets[first+2].victim_class, packets[first+3].victim_port,
               packets[first+3].victim_class);

      // the head either started before the claims or was evicted and never started
      for (int p = 0; p < 4; p++) begin
        int request = deq_request_cycle[p];
        int start = deq_start_cycle[p];
        int response = deq_first_id[p];
        sbm_packet head = packets[heads[p]];
        string what = $sformatf("walk meets dequeue %s, offset %0d, port %0d", names[variant],
                                offset, p);
        check(queue_list[p*8].size() == 0, $sformatf(
              "%s: %0d packets left in queue %0d, the oldest %0d of %0d cells committed in %0d",
              what, queue_list[p*8].size(), p * 8, queue_list[p*8].size() ? queue_list[p*8][0].id :
              0, queue_list[p*8].size() ? queue_list[p*8][0].cells : 0,
              queue_list[p*8].size() ? queue_list[p*8][0].commit_cycle : 0));
        if (response == heads[p]) begin
          $display("[%0d] %s: request %0d, start %0d, claims %0d, head started", cycle, what,
                   request, start, decision);
          start_first[variant]++;
          check(start <= decision, $sformatf("%s: head started in %0d after the claims of %0d",
                                             what, start, decision));
          check(head.state == PKT_STARTED && !lane_evict_cycle.exists(head.id), $sformatf(
                "%s: started head %0d in state %0d", what, head.id, head.state));
        end else begin
          int evicted = lane_evict_cycle.exists(head.id) ? lane_evict_cycle[head.id] : -1;
          check(response == -1, $sformatf("%s: response %0d, expected empty", what, response));
          check(start > decision, $sformatf(
                "%s: start in %0d with the claims of %0d, and the head did not start", what, start,
                decision));
          expect_state(head.id, PKT_EVICTED, what);
          check(evicted > decision + 2, $sformatf("%s: head evicted in %0d, claim verdicts in %0d",
                                                  what, evicted, decision + 2));
          if (evicted >= 0 && request <= evicted) begin
            walk_pending[variant]++;
            if (start + 2 >= evicted) walk_waited[variant]++;
            else walk_before[variant]++;
            if (start - request > wait_max) wait_max = start - request;
          end
          $display("[%0d] %s: request %0d, start %0d, claims %0d, head evicted %0d", cycle, what,
                   request, start, decision, evicted);
        end
      end
      drain();
      check_all_free($sformatf("walk meets dequeue %s offset %0d", names[variant], offset));
    end
  end

  foreach (names[v]) begin
    $display("walk meets dequeue %s: %0d heads started ahead of the claims, %0d evicted with the request pending (%0d starts after the head's event, %0d before it)",
             names[v], start_first[v], walk_pending[v], walk_waited[v], walk_before[v]);
    check(start_first[v] > 0, $sformatf("walk meets dequeue %s: no head started ahead of its claim",
                                        names[v]));
    check(walk_pending[v] > 0, $sformatf(
          "walk meets dequeue %s: no walk reached a head with its request pending", names[v]));
  end
  $display("RATIO walk_meets_dequeue_start_wait %0d cycles at most from a request to its start behind a walk",
           wait_max);
endtask

// Claims seen from the ports: each decision's take on a queue is the fall of len(q) not
// explained by starts, admissions and straddler surplus, and the events of a queue pay its
// claims in decision order. A straddler is found where the beyond count falls by less than
// the cells of the events that ended it.
bit lr_on = 0;
bit lr_measure = 0;
int lr_len[NUM_QUEUES];
int lr_beyond[NUM_QUEUES];
int lr_next_id[8];
int lr_event_cycle[8];
int lr_event_queue[8][$];
int lr_event_cells[8][$];
int lr_claim_verdict[NUM_QUEUES][$];
int lr_claim_left[NUM_QUEUES][$];
int lr_claims = 0;
int lr_claims_done = 0;
longint lr_latency_sum = 0;
int lr_latency_max = 0;
int lr_latency_queue = -1;
int lr_latency_verdict = -1;
int lr_errors = 0;
int lr_ambiguous = 0;
int lr_skipped = 0;
int lr_straddlers = 0;
longint lr_cycles = 0;
int lr_histogram[NUM_PIPES+1];
int lr_four_queues = 0;
int lr_four_victim_queues = 0;
int lr_latency_over[4];

function automatic void lr_error(string message);
  lr_errors++;
  if (lr_errors <= 5) $display("[%0d] lanes random: %s", cycle, message);
endfunction

function automatic void lr_start();
  for (int q = 0; q < NUM_QUEUES; q++) begin
    lr_len[q] = sbm_model_queue_len(q);
    lr_beyond[q] = sbm_model_queue_beyond(q);
    lr_claim_verdict[q].delete();
    lr_claim_left[q].delete();
  end
  for (int k = 0; k < 8; k++) begin
    lr_next_id[k] = next_packet_id;
    lr_event_cycle[k] = -1;
    lr_event_queue[k].delete();
    lr_event_cells[k].delete();
  end
  lr_on = 1;
endfunction

// straddler surplus of the events of one queue whose reports lowered its beyond count by fall
function automatic int lr_surplus(int slot, int queue, int fall);
  int cells[$];
  int best = -1;
  int choices = 0;
  for (int i = 0; i < lr_event_queue[slot].size(); i++) if (lr_event_queue[slot][i] == queue)
    cells.push_back(lr_event_cells[slot][i]);
  for (int mask = 1; mask < (1 << cells.size()); mask++) begin
    int sum = 0;
    int largest = 0;
    foreach (cells[i]) if (mask[i]) begin
      sum += cells[i];
      if (cells[i] > largest) largest = cells[i];
    end
    if (sum >= fall && sum - fall < largest) begin
      if (best >= 0 && best != sum - fall) lr_ambiguous++;
      if (best < 0 || sum - fall < best) best = sum - fall;
      choices++;
    end
  end
  if (best < 0) begin
    lr_error($sformatf("queue %0d beyond count fell by %0d, no event of cycle %0d covers it",
                       queue, fall, lr_event_cycle[slot]));
    return 0;
  end
  return best;
endfunction

always @(negedge clk) begin
  if (!rst_n) begin
    lr_on = 0;
  end else if (lr_on) begin
    automatic int next = (cycle + 1) % 8;
    automatic int slot = (cycle - 3 + 8) % 8;
    automatic int decision = cycle - 2;
    automatic int start_cells[NUM_QUEUES];
    automatic int admitted[NUM_QUEUES];
    automatic int distinct = 0;
    automatic int events = 0;
    automatic int victims = 0;
    automatic bit seen[NUM_QUEUES];

    // events that the next rising edge samples
    lr_event_cycle[next] = cycle + 1;
    lr_event_queue[next].delete();
    lr_event_cells[next].delete();
    for (int q = 0; q < NUM_QUEUES; q++) seen[q] = 0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      if (m_evict_valid[k]) begin
        automatic int queue = m_evict_queue[k*6+:6];
        lr_event_queue[next].push_back(queue);
        lr_event_cells[next].push_back(m_evict_cells[k*7+:7]);
        events++;
        if (!seen[queue]) distinct++;
        seen[queue] = 1;
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) seen[q] = 0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (m_verdict_valid[p] && m_verdict_code[p*3+:3] == ADMIT_PUSHOUT) begin
        automatic int queue = m_verdict_victim_port[p*3+:3] * 8 + m_verdict_victim_class[p*3+:3];
        if (!seen[queue]) victims++;
        seen[queue] = 1;
      end
    end
    if (lr_measure) begin
      lr_cycles++;
      lr_histogram[events]++;
      if (distinct == NUM_PIPES) lr_four_queues++;
      if (victims == NUM_PIPES) lr_four_victim_queues++;
    end

    // decision cycle cycle - 2, whose verdicts and first beats were sampled in this cycle
    for (int q = 0; q < NUM_QUEUES; q++) begin
      start_cells[q] = 0;
      admitted[q] = 0;
    end
    for (int j = 0; j < NUM_PORTS; j++)
      if (deq_offer_cycle[j] == cycle && deq_start_cycle[j] == decision && deq_first_id[j] > 0)
        start_cells[j*8+deq_class_of[j]] += packets[deq_first_id[j]].cells;
    for (int id = lr_next_id[(cycle-5+8)%8]; id < lr_next_id[(cycle-4+8)%8]; id++)
      if (packets.exists(id) && (packets[id].code == ADMIT || packets[id].code == ADMIT_PUSHOUT))
        admitted[packets[id].queue] += packets[id].cells;
    lr_next_id[cycle%8] = next_packet_id;

    if (sbm_model_cycle() != decision) begin
      lr_skipped++;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        lr_len[q] = sbm_model_queue_len(q);
        lr_beyond[q] = sbm_model_queue_beyond(q);
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        automatic int len = sbm_model_queue_len(q);
        automatic int beyond = sbm_model_queue_beyond(q);
        automatic int surplus = 0;
        automatic int paid = 0;
        automatic int take;
        if (lr_event_cycle[slot] == cycle - 3) begin
          for (int i = 0; i < lr_event_queue[slot].size(); i++) if (lr_event_queue[slot][i] == q)
            paid += lr_event_cells[slot][i];
          if (beyond < lr_beyond[q]) begin
            surplus = lr_surplus(slot, q, lr_beyond[q] - beyond);
            if (surplus > 0) lr_straddlers++;
          end
        end
        paid -= surplus;

        // events of cycle - 3 pay the oldest claims of their queue
        while (paid > 0 && lr_claim_left[q].size() != 0) begin
          automatic int part = (paid < lr_claim_left[q][0]) ? paid : lr_claim_left[q][0];
          lr_claim_left[q][0] -= part;
          paid -= part;
          if (lr_claim_left[q][0] == 0) begin
            automatic int latency = cycle - 3 - lr_claim_verdict[q][0];
            lr_claims_done++;
            lr_latency_sum += latency;
            if (latency > lr_latency_max) begin
              lr_latency_max = latency;
              lr_latency_queue = q;
              lr_latency_verdict = lr_claim_verdict[q][0];
            end
            for (int k = 0; k < 4; k++) if (latency > (64 << (2 * k))) lr_latency_over[k]++;
            void'(lr_claim_verdict[q].pop_front());
            void'(lr_claim_left[q].pop_front());
          end
        end
        if (paid > 0)
          lr_error($sformatf("%0d evicted cells of queue %0d in cycle %0d pay no claim", paid, q,
                             cycle - 3));

        take = lr_len[q] - len - start_cells[q] + admitted[q] - surplus;
        if (take < 0)
          lr_error($sformatf("queue %0d grew by %0d cells more than its admissions in decision %0d",
                             q, -take, decision));
        if (take > 0) begin
          lr_claim_verdict[q].push_back(cycle);
          lr_claim_left[q].push_back(take);
          lr_claims++;
        end
        lr_len[q] = len;
        lr_beyond[q] = beyond;
      end
    end
  end
end

function automatic int lr_cells_unpaid();
  int total = 0;
  for (int q = 0; q < NUM_QUEUES; q++)
    for (int i = 0; i < lr_claim_left[q].size(); i++) total += lr_claim_left[q][i];
  return total;
endfunction

// Random traffic on many hot queues of every port with the buffer full, so that the claims of a
// cycle name several victim queues. Figures only, besides the missing evictions.
task automatic test_lanes_random();
  int phase_cycles = target_plusarg("LANES_CYCLES", 6000);
  int pushouts_before;
  int events_before;
  int verdicts_four = 0;
  real mean;
  lr_start();
  lane_clear();
  pushouts_before = pushout_verdicts;
  events_before = evict_events;
  for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 100;
  for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 100;

  // one request at a time, so that every first beat comes two cycles after its start
  deq_single = 1;
  deq_random = 1;
  target_load = 100;
  target_source = 1;
  lr_measure = 1;
  for (int phase = 0; phase < 4; phase++) begin
    case (phase)
      0: begin
        port_mode = 0;
        length_mode = 1;
        target_classes = '{0, 1, 2, 3, 7};
        deq_load = 20;
      end
      1: begin
        port_mode = 0;
        length_mode = 2;
        fixed_length = 64;
        target_classes = '{0, 1, 7};
        deq_load = 10;
      end
      2: begin
        port_mode = 2;
        length_mode = 0;
        target_classes = '{0, 0, 1, 2, 3, 4, 5, 6, 7};
        deq_load = 30;
      end
      default: begin
        port_mode = 1;
        length_mode = 2;
        fixed_length = 129;
        target_classes = '{0, 1, 2, 7};
        deq_load = 15;
      end
    endcase
    wait_cycles(phase_cycles);
  end
  lr_measure = 0;
  verdicts_four = lr_four_victim_queues;
  target_stop_source();
  deq_single = 0;
  target_classes.delete();
  for (int j = 0; j < NUM_PORTS; j++) wait_port_idle(j);
  lane_wait_evictions("lanes random");
  wait_cycles(8);
  lr_on = 0;

  mean = (lr_claims_done == 0) ? 0.0 : real'(lr_latency_sum) / lr_claims_done;
  $display("lanes random: %0d push-out verdicts, %0d eviction events, %0d claims on queues seen, %0d paid, %0d straddlers, %0d cycles with push-outs on four victim queues",
           pushout_verdicts - pushouts_before, evict_events - events_before, lr_claims,
           lr_claims_done, lr_straddlers, verdicts_four);
  $display("WINDOW lanes_random %0d cycles, events per cycle: none %0d, one %0d, two %0d, three %0d, four %0d, four queues in one cycle %0d",
           lr_cycles, lr_histogram[0], lr_histogram[1], lr_histogram[2], lr_histogram[3],
           lr_histogram[4], lr_four_queues);
  $display("RATIO lanes_random_events_per_cycle %0.4f, at most %0d in one cycle on %0d queues",
           ratio(lr_histogram[1] + 2 * lr_histogram[2] + 3 * lr_histogram[3] + 4 * lr_histogram[4],
                 lr_cycles), lane_events_max, lane_distinct_max);
  $display("RATIO lanes_random_eviction_time %0d cycles at most from a push-out verdict to the last event its claim implies (queue %0d, verdict in %0d), mean %0.1f, over 64/256/1024/4096 cycles %0d/%0d/%0d/%0d, limit %0d",
           lr_latency_max, lr_latency_queue, lr_latency_verdict, mean, lr_latency_over[0],
           lr_latency_over[1], lr_latency_over[2], lr_latency_over[3], evict_window);
  check(pushout_verdicts > pushouts_before && lr_claims > 0,
        "lanes random: no push-out, the measurement is void");
  check(verdicts_four > 0, "lanes random: no cycle with push-outs on four victim queues");
  check(lr_skipped == 0, $sformatf("lanes random: the model skipped %0d decision cycles",
                                   lr_skipped));
  check(lr_errors == 0, $sformatf("lanes random: %0d events or lengths no claim explains",
                                  lr_errors));
  check(lr_cells_unpaid() == 0, $sformatf(
        "lanes random: %0d claimed cells never evicted at the end", lr_cells_unpaid()));
  check(lr_claims_done == lr_claims, $sformatf("lanes random: %0d of %0d claims fully evicted",
                                               lr_claims_done, lr_claims));
endtask

function automatic bit is_lane_test(string name);
  case (name)
    "reset_full_rate", "hot_queue_129", "hot_queue_64", "line_rate_64", "four_queue_claims",
        "head_reuse", "start_claim_consecutive", "reset_lanes", "walk_meets_dequeue",
        "lanes_random":
    return 1;
    default: return 0;
  endcase
endfunction

task automatic run_lane_test(string name);
  $display("[%0d] test %s, NUM_CELLS %0d, READ_LATENCY %0d, PUSHOUT %0d", cycle, name, NUM_CELLS,
           READ_LATENCY, PUSHOUT);
  case (name)
    "reset_full_rate": test_reset_full_rate();
    "hot_queue_129": test_hot_queue(129, CLAIM_RATE_129, "hot_queue_129");
    "hot_queue_64": test_hot_queue(64, CLAIM_RATE_64, "hot_queue_64");
    "line_rate_64": test_line_rate_64();
    "four_queue_claims": test_four_queue_claims();
    "head_reuse": test_head_reuse();
    "start_claim_consecutive": test_start_claim_consecutive();
    "reset_lanes": test_reset_lanes();
    "walk_meets_dequeue": test_walk_meets_dequeue();
    "lanes_random": test_lanes_random();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
  finish_test();
endtask
