// Port counts of each 100-cycle window, sampled on the falling edge. A run is counted where a
// packet's next cell does not follow its last one in the same chunk, so the counts are the runs
// that the push-out engine and the dequeue ports hand to the free-cell manager.
localparam int CONTENTION_WINDOW = 100;

// minimums per 100 cycles over the whole run, and eviction events in every round
localparam int CONTENTION_EVICTED_RUNS = 25;
localparam int CONTENTION_DEQUEUED_RUNS = 40;
localparam int CONTENTION_ALLOCATED_CELLS = 250;
localparam int CONTENTION_SHARED_CYCLES = 10;
localparam int CONTENTION_ROUND_EVENTS = 1;

bit contention_source = 0;
bit contention_measure = 0;
int contention_port_base = 4;
int contention_deq_min = 0;
int contention_deq_percent = 0;
int contention_deq_last[NUM_PORTS];
int contention_backlog = 0;

// current window
int contention_cycles = 0;
int contention_events = 0;
int contention_evicted_runs = 0;
int contention_dequeued_runs = 0;
int contention_allocated = 0;
int contention_shared = 0;

// finished windows
int contention_window_end[$];
int contention_window_events[$];
int contention_window_evicted[$];
int contention_window_dequeued[$];
int contention_window_allocated[$];
int contention_window_shared[$];

function automatic bit contention_new_run(int previous, int address);
  return address != previous + 1 || address / 4 != previous / 4;
endfunction

function automatic int contention_runs(sbm_packet pkt);
  int runs = 0;
  foreach (pkt.addresses[i])
    if (i == 0 || contention_new_run(pkt.addresses[i-1], pkt.addresses[i])) runs++;
  return runs;
endfunction

function automatic void contention_clear();
  contention_window_end.delete();
  contention_window_events.delete();
  contention_window_evicted.delete();
  contention_window_dequeued.delete();
  contention_window_allocated.delete();
  contention_window_shared.delete();
endfunction

function automatic void contention_close_window();
  contention_window_end.push_back(cycle + 1);
  contention_window_events.push_back(contention_events);
  contention_window_evicted.push_back(contention_evicted_runs);
  contention_window_dequeued.push_back(contention_dequeued_runs);
  contention_window_allocated.push_back(contention_allocated);
  contention_window_shared.push_back(contention_shared);
  contention_cycles = 0;
  contention_events = 0;
  contention_evicted_runs = 0;
  contention_dequeued_runs = 0;
  contention_allocated = 0;
  contention_shared = 0;
endfunction

always @(negedge clk) begin
  if (rst_n) begin
    automatic int events = 0;
    automatic int evicted_runs = 0;
    automatic int dequeued_runs = 0;
    automatic int allocated = 0;

    // evicted packets, still in the scoreboard until the next rising edge
    for (int k = 0; k < NUM_PIPES; k++) begin
      if (m_evict_valid[k]) begin
        automatic int first = m_evict_cell[k*CELL_W+:CELL_W];
        events++;
        if (cell_state[first] == CELL_QUEUED)
          evicted_runs += contention_runs(packets[cell_owner[first]]);
      end
    end

    // dequeue beats
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (m_deq_valid[j] && m_deq_ready[j] && !m_deq_empty[j]) begin
        automatic int address = m_deq_cell[j*CELL_W+:CELL_W];
        if (m_deq_first[j] || contention_new_run(contention_deq_last[j], address))
          dequeued_runs++;
        contention_deq_last[j] = address;
      end
    end

    // The free port takes at most one run a cycle, so the runs released at the events and not
    // yet drained at that rate are surely still waiting for it.
    if (contention_backlog > 0) contention_backlog--;
    contention_backlog += evicted_runs;

    // cells handed to the pipes
    for (int p = 0; p < NUM_PIPES; p++)
      if (m_wr_valid[p] && m_wr_ready[p]) allocated += m_wr_count[p*2+:2];

    if (contention_measure) begin
      contention_cycles++;
      contention_events += events;
      contention_evicted_runs += evicted_runs;
      contention_dequeued_runs += dequeued_runs;
      contention_allocated += allocated;
      if (contention_backlog > 1 && dequeued_runs != 0 && allocated != 0) contention_shared++;
      if (contention_cycles == CONTENTION_WINDOW) contention_close_window();
    end

    // requests to classes that hold packets
    if (contention_source) begin
      for (int j = contention_deq_min; j < NUM_PORTS; j++)
        if (directed_deq[j].size() == 0 && !s_deq_valid[j] && !deq_busy[j] &&
            $urandom_range(99) < contention_deq_percent)
          directed_deq[j].push_back(draw_deq_class(j));
    end

    // arrivals to four ports, two deep on every pipe
    if (contention_source) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        while (directed_desc[p].size() < 2) begin
          descriptor_t d;
          d.port = contention_port_base + $urandom_range(3);
          d.cls = $urandom_range(7);
          d.length = $urandom_range(($urandom_range(1) == 0) ? 3 * 128 : MAX_LENGTH, 1);
          directed_desc[p].push_back(d);
        end
      end
    end
  end
end

// Ports 0 to 3 take 72-cell packets in pairs, each pair to one queue on two pipes at once,
// so that the two packets share chunks and each spreads over some 36 runs.
task automatic contention_fill();
  int left = NUM_CELLS;
  int index = 0;
  while (left > 0) begin
    int queue = (index / 2) % 32;
    int cells = (left < MAX_CELLS) ? left : MAX_CELLS;
    send(index % NUM_PIPES, queue % 4, queue / 4, cells * 128);
    left -= cells;
    index++;
  end
  lane_settle();
endtask

function automatic int contention_sum(int values[$], int first, int count);
  int total = 0;
  for (int i = first; i < first + count; i++) total += values[i];
  return total;
endfunction

function automatic void contention_require(string part, string what, int values[$], int first,
                                           int count, int minimum);
  int total = contention_sum(values, first, count);
  int low = values[first];
  for (int i = first; i < first + count; i++) if (values[i] < low) low = values[i];
  $display("free port contention, %s: %s per %0d cycles: mean %0.1f, least %0d, required %0d",
           part, what, CONTENTION_WINDOW, real'(total) / count, low, minimum);
  check(count > 0 && total >= minimum * count, $sformatf(
        "free port contention, %s: not reached, %0d %s in %0d cycles, required %0d", part, total,
        what, count * CONTENTION_WINDOW, minimum * count));
endfunction

// A full buffer under arrivals on every pipe in every cycle, half of them of one to three
// cells, with dequeue on several ports. Ports 0 to 3 start full, and the claims of the
// arrivals evict packets whole, so the evicted runs reach the free port in bursts while
// dequeue runs reach the other sources and the arrivals take cells.
task automatic test_free_port_contention();
  int rounds = target_plusarg("CONTENTION_ROUNDS", 8);
  int round_cycles = target_plusarg("CONTENTION_CYCLES", 500);
  int windows = round_cycles / CONTENTION_WINDOW;
  int measured;
  int pushouts_before = verdict_count[ADMIT_PUSHOUT];
  int drops_before = verdict_count[DROP_POLICY];
  int admits_before = verdict_count[ADMIT];
  int events_before = evict_events;
  if (!need_cells(1024)) return;
  contention_clear();
  contention_fill();
  check(free_cell_count() == 0, $sformatf(
        "free port contention: %0d cells left free after the fill", free_cell_count()));

  // Arrivals go to ports 4 to 7 and 0 to 3 in turn, so that the ports filled in one round are
  // the victims of the next without a drain in between. Only the ports that take no arrivals
  // in a round are read in odd rounds.
  contention_deq_percent = 25;
  contention_source = 1;
  @(negedge clk);
  contention_measure = 1;
  for (int round = 0; round < rounds; round++) begin
    int first = contention_window_end.size();
    int pushouts = verdict_count[ADMIT_PUSHOUT];
    contention_port_base = (round % 2 == 0) ? 4 : 0;
    contention_deq_min = (round % 2 == 0) ? 0 : 4;
    while (contention_window_end.size() < first + windows) @(negedge clk);
    $display("[%0d] free port contention round %0d: %0d push-outs", cycle, round,
             verdict_count[ADMIT_PUSHOUT] - pushouts);
    contention_require($sformatf("round %0d", round), "eviction events", contention_window_events,
                       first, windows, CONTENTION_ROUND_EVENTS);
  end
  contention_measure = 0;
  contention_source = 0;
  @(negedge clk);
  for (int p = 0; p < NUM_PIPES; p++) directed_desc[p].delete();
  wait_ingress_idle();
  for (int j = 0; j < NUM_PORTS; j++) wait_port_idle(j);
  lane_wait_evictions("free port contention");

  measured = contention_window_end.size();
  contention_require("all rounds", "evicted runs", contention_window_evicted, 0, measured,
                     CONTENTION_EVICTED_RUNS);
  contention_require("all rounds", "dequeued runs", contention_window_dequeued, 0, measured,
                     CONTENTION_DEQUEUED_RUNS);
  contention_require("all rounds", "allocated cells", contention_window_allocated, 0, measured,
                     CONTENTION_ALLOCATED_CELLS);
  contention_require("all rounds",
                     "cycles with evicted runs waiting, a dequeue run and an allocation",
                     contention_window_shared, 0, measured, CONTENTION_SHARED_CYCLES);
  $display("free port contention: %0d admit, %0d push-out, %0d policy drop, %0d eviction events",
           verdict_count[ADMIT] - admits_before, verdict_count[ADMIT_PUSHOUT] - pushouts_before,
           verdict_count[DROP_POLICY] - drops_before, evict_events - events_before);
endtask

function automatic bit is_free_test(string name);
  case (name)
    "free_port_contention": return 1;
    default: return 0;
  endcase
endfunction

task automatic run_free_test(string name);
  $display("[%0d] test %s, NUM_CELLS %0d, READ_LATENCY %0d, PUSHOUT %0d", cycle, name, NUM_CELLS,
           READ_LATENCY, PUSHOUT);
  case (name)
    "free_port_contention": test_free_port_contention();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
  finish_test();
endtask
