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

function automatic void lane_clear();
  lane_window_cycles = 0;
  lane_ready_cycles = 0;
  lane_window_evictions = 0;
  lane_events_max = 0;
  lane_four_victims = 0;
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
  int four_victims = 0;
  if (!need_cells(1024)) return;
  foreach (sizes[variant]) begin
    int first = next_packet_id;
    lane_four_victims_fill(sizes[variant]);
    lane_clear();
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
    $display("four queues %0d-cell: %0d cycles with push-outs on four victim ports, events per cycle: one %0d, two %0d, three %0d, four %0d",
             sizes[variant], lane_four_victims, lane_events_histogram[1], lane_events_histogram[2],
             lane_events_histogram[3], lane_events_histogram[4]);
    if (lane_events_max > best) best = lane_events_max;
    four_victims += lane_four_victims;
    drain();
    check_all_free($sformatf("four queues %0d-cell", sizes[variant]));
  end
  $display("RATIO four_queue_claims %0d evictions at most in one cycle, required 4", best);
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
          start = deq_offer_cycle[1] - 2;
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
    int stop;
    int pushouts_before;
    lane_four_victims_fill(round == 1 ? 1 : 8);
    lane_clear();
    lane_four_victims_burst(round == 1 ? 1 : 8, 12);

    // claims outstanding on all four victim queues, an event in this cycle
    stop = cycle + 2000;
    while (cycle < stop && !reached) begin
      int busy = 0;
      @(negedge clk);
      for (int j = 0; j < 4; j++) if (lane_outstanding(j * 8) > 0) busy++;
      if (busy == 4 && lane_events_at[cycle%4] != 0 &&
          sbm_model_count(COUNT_PENDING_EVICTIONS) > lane_recent_events())
        if (lane_evictions_of_queue[0] + lane_evictions_of_queue[8] + lane_evictions_of_queue[16] +
            lane_evictions_of_queue[24] >= 2 * round)
          reached = 1;
    end
    check(reached, $sformatf("reset lanes round %0d: claims on four queues never in flight together",
                             round));
    $display("[%0d] reset lanes round %0d: outstanding claims %0d/%0d/%0d/%0d, lanes used %0b%0b%0b%0b",
             cycle, round, lane_outstanding(0), lane_outstanding(8), lane_outstanding(16),
             lane_outstanding(24), lane_used[3], lane_used[2], lane_used[1], lane_used[0]);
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

function automatic bit is_lane_test(string name);
  case (name)
    "reset_full_rate", "hot_queue_129", "hot_queue_64", "line_rate_64", "four_queue_claims",
        "head_reuse", "start_claim_consecutive", "reset_lanes":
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
    default: check(0, $sformatf("unknown test %s", name));
  endcase
  finish_test();
endtask
