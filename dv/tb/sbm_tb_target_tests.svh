// ideal model for the throughput comparison
import "DPI-C" function void sbm_ideal_init(
  input int num_cells,
  input int read_latency
);
import "DPI-C" function void sbm_ideal_reset();
import "DPI-C" function void sbm_ideal_tick(input int cycle);
import "DPI-C" function int sbm_ideal_arrival(
  input int cycle,
  input int port,
  input int cls,
  input int length
);
import "DPI-C" function int sbm_ideal_request(
  input int cycle,
  input int port,
  input int cls
);
import "DPI-C" function int sbm_ideal_check();
import "DPI-C" function string sbm_ideal_error();
import "DPI-C" function int sbm_ideal_count(input int which);
import "DPI-C" function int sbm_ideal_queue_len(input int queue_index);

localparam int IDEAL_ARRIVALS = 0;
localparam int IDEAL_ADMITTED_CELLS = 1;
localparam int IDEAL_DELIVERED_CELLS = 2;
localparam int IDEAL_DELIVERED = 3;
localparam int IDEAL_PUSHOUT_VERDICTS = 4;
localparam int IDEAL_POLICY_DROPS = 5;
localparam int IDEAL_REQUESTS = 9;

// target figures are reported against these limits, never asserted
localparam real INGRESS_READY_LIMIT = 99.9;
localparam real FRAGMENTATION_UNIFORM_LIMIT = 0.5;
localparam real FRAGMENTATION_SKEWED_LIMIT = 0.2;
localparam real INVERSION_LIMIT = 0.5;
localparam real THROUGHPUT_LIMIT = 1.0;
localparam int REQUIRED_INGRESS_CYCLES = 1000000;

// dequeue load of the burst workloads, below their arrival rate so the buffer stays full
localparam int FRAGMENTATION_DEQ_LOAD = 2;

// a pipe's 200 Gb/s at 400 MHz in thousandths of a byte a cycle, with 20 bytes of
// preamble and gap a packet
localparam int PIPE_RATE = 62500;
localparam int WIRE_OVERHEAD = 20;

// descriptor source
bit target_source = 0;
int target_load = 0;
int target_classes[$];

// window counters
bit target_measure = 0;
int target_cycle = 0;
longint target_window_cycles = 0;
longint target_ready_cycles = 0;
int target_arrivals = 0;
int target_pushouts = 0;
int target_policy_drops = 0;
int target_fragmented = 0;
int target_full_arrivals = 0;
int target_latency_max = 0;
int target_free_seen = 0;

// ideal comparison
bit target_ideal_on = 0;
bit target_request_open[NUM_PORTS];
longint target_delivered_cells = 0;
longint target_admitted_cells = 0;
int target_requests = 0;
int target_ideal_errors = 0;

// offered trace of the ideal comparison
bit target_trace = 0;
int target_request_rate = 0;
int target_credit[NUM_PIPES];
descriptor_t target_next[NUM_PIPES];
descriptor_t target_offers[$];
int target_request_offers[$];
int target_offered = 0;
int target_lost = 0;
longint target_lost_cells = 0;
longint target_offered_cells = 0;
int target_empty_responses = 0;
int target_request_backlog = 0;

// descriptors waiting for their verdicts
int target_handshake[NUM_PIPES][$];
int target_cells[NUM_PIPES][$];

function automatic int target_draw_class();
  if (target_classes.size() == 0) return $urandom_range(7);
  return target_classes[$urandom_range(target_classes.size() - 1)];
endfunction

// the model's free count at the start of the decision cycle whose verdicts come next
always @(negedge clk) if (rst_n) target_free_seen = sbm_model_free();

always @(posedge clk) begin
  if (!rst_n) begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      target_handshake[p].delete();
      target_cells[p].delete();
    end
  end else begin
    automatic int free_cells = target_free_seen;
    target_cycle++;
    if (target_measure) begin
      target_window_cycles++;
      if (s_desc_ready[0]) target_ready_cycles++;
    end

    // verdicts in pipe order, each one seeing the cells taken before it
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (m_verdict_valid[p] && target_handshake[p].size() != 0) begin
        automatic int code = m_verdict_code[p*3+:3];
        automatic int cells = target_cells[p].pop_front();
        automatic int latency = target_cycle - target_handshake[p].pop_front();
        if (latency > target_latency_max) target_latency_max = latency;
        if (target_measure && code != DROP_MALFORMED) begin
          target_arrivals++;
          if (free_cells < MAX_CELLS) target_full_arrivals++;
          if (code == ADMIT_PUSHOUT) target_pushouts++;
          if (code == DROP_POLICY) target_policy_drops++;
          if ((code == ADMIT_PUSHOUT || code == DROP_POLICY) && free_cells >= cells) begin
            target_fragmented++;
            $display("[%0d] pipe %0d: code %0d for %0d cells with %0d cells free", cycle, p, code,
                     cells, free_cells);
          end
        end
        if (target_ideal_on && (code == ADMIT || code == ADMIT_PUSHOUT))
          target_admitted_cells += cells;
        if (code == ADMIT || code == ADMIT_PUSHOUT) free_cells -= cells;
        if (free_cells < 0) free_cells = 0;
      end
    end

    // offered trace into the ideal model in its offer cycle, requests ahead of arrivals
    if (target_ideal_on) begin
      sbm_ideal_tick(target_cycle);
      while (target_request_offers.size() != 0) begin
        automatic int request = target_request_offers.pop_front();
        void'(sbm_ideal_request(target_cycle, request / 8, request % 8));
      end
      while (target_offers.size() != 0) begin
        automatic descriptor_t d = target_offers.pop_front();
        void'(sbm_ideal_arrival(target_cycle, d.port, d.cls, d.length));
      end
      if (sbm_ideal_check() != 0) target_ideal_errors++;
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (s_deq_valid[j] && s_deq_ready[j]) begin
          target_request_open[j] = 1;
          target_requests++;
        end
      end
    end

    // cells delivered for the trace's requests
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (m_deq_valid[j] && m_deq_ready[j] && m_deq_first[j] && target_request_open[j]) begin
        if (!m_deq_empty[j]) target_delivered_cells += (m_deq_length[j*14+:14] + 127) / 128;
        else if (target_ideal_on) target_empty_responses++;
        target_request_open[j] = 0;
      end
    end

    for (int p = 0; p < NUM_PIPES; p++) begin
      if (s_desc_valid[p] && s_desc_ready[p]) begin
        automatic int length = s_desc_length[p*14+:14];
        target_handshake[p].push_back(target_cycle);
        target_cells[p].push_back((length + 127) / 128);
      end
    end

    // a full load keeps one descriptor in reserve, so no cycle goes without an offer
    if (target_source) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (directed_desc[p].size() < ((target_load >= 100) ? 2 : 1) &&
            $urandom_range(99) < target_load) begin
          descriptor_t d;
          d.port = draw_port();
          d.cls = target_draw_class();
          d.length = draw_length();
          directed_desc[p].push_back(d);
        end
      end
    end
  end
end

// The scheduler serves the ideal model's queues and so never asks it for an empty one while
// the port holds cells. The block's state has no part in the choice.
function automatic int target_request_class(int port);
  int start = $urandom_range(7);
  for (int k = 0; k < 8; k++)
    if (sbm_ideal_queue_len(port * 8 + (start + k) % 8) != 0) return (start + k) % 8;
  return start;
endfunction

// Offers for the next cycle are made at the falling edge, where this cycle's handshakes are
// known. A descriptor offered while its pipe still holds an earlier one, which valid must keep
// until its handshake, goes to the ideal model only and is lost to the block.
always @(negedge clk) begin
  if (rst_n && target_trace) begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      target_credit[p] += PIPE_RATE / 100 * target_load;
      if (target_credit[p] >= (target_next[p].length + WIRE_OVERHEAD) * 1000) begin
        target_credit[p] -= (target_next[p].length + WIRE_OVERHEAD) * 1000;
        target_offers.push_back(target_next[p]);
        target_offered++;
        target_offered_cells += (target_next[p].length + 127) / 128;
        if (directed_desc[p].size() == 0 && !(s_desc_valid[p] && !s_desc_ready[p]))
          directed_desc[p].push_back(target_next[p]);
        else begin
          target_lost++;
          target_lost_cells += (target_next[p].length + 127) / 128;
        end
        target_next[p].port = draw_port();
        target_next[p].cls = $urandom_range(7);
        target_next[p].length = draw_length();
      end
    end

    // requests wait in order for their port, the ideal model takes them at once
    for (int j = 0; j < NUM_PORTS; j++) begin
      if ($urandom_range(9999) < target_request_rate) begin
        automatic int cls = target_request_class(j);
        target_request_offers.push_back(j * 8 + cls);
        directed_deq[j].push_back(cls);
        if (directed_deq[j].size() > target_request_backlog)
          target_request_backlog = directed_deq[j].size();
      end
    end
  end
end

function automatic int target_plusarg(string name, int fallback);
  int value;
  if (!$value$plusargs({name, "=%d"}, value)) value = fallback;
  return value;
endfunction

function automatic void target_clear();
  target_window_cycles = 0;
  target_ready_cycles = 0;
  target_arrivals = 0;
  target_pushouts = 0;
  target_policy_drops = 0;
  target_fragmented = 0;
  target_full_arrivals = 0;
endfunction

// A figure whose set-up did not hold is void. It prints as missed with the reason and fails the
// run, while a valid figure above its limit is only reported.
function automatic void target_line(string name, real value, string unit, real limit, bit met,
                                    string void_reason = "");
  if (void_reason != "") begin
    $display("TARGET %s %0.4f %s limit %0.4f missed, void: %s", name, value, unit, limit,
             void_reason);
    check(0, $sformatf("%s: %s", name, void_reason));
  end else begin
    $display("TARGET %s %0.4f %s limit %0.4f %s", name, value, unit, limit,
             met ? "met" : "missed");
  end
endfunction

// every verdict is also checked against the exact latency as it arrives
function automatic void target_latency_line();
  $display("WINDOW verdict_latency %0d verdicts, %0d to %0d cycles, specified %0d", verdicts_seen,
           verdict_latency_min, verdict_latency_max, VERDICT_LATENCY);
  target_line("verdict_latency", verdict_latency_max, "cycles", VERDICT_WINDOW,
              verdict_latency_max <= VERDICT_WINDOW && verdict_latency_min == VERDICT_LATENCY &&
              verdict_latency_max == VERDICT_LATENCY,
              (verdicts_seen > 0) ? "" : "no verdict seen");
endfunction

function automatic real target_percent(longint part, longint whole);
  return (whole == 0) ? 0.0 : 100.0 * part / whole;
endfunction

task automatic target_stop_source();
  target_source = 0;
  target_load = 0;
  deq_random = 0;
  desc_random = 0;
  wait_ingress_idle();
endtask

// ingress ready with a full buffer and every arrival pushing out
task automatic test_target_ingress();
  int window = target_plusarg("TARGET_CYCLES", 20000);
  longint ready = 0;
  longint cycles = 0;
  int arrivals = 0;
  int pushouts = 0;
  int drops = 0;
  int rounds = 0;
  longint counted_ready = 0;
  string reason = "";

  // Every round refills the buffer with a class 0 backlog in two-cell packets
  // and ends before that backlog runs low. Class 1 to 7 arrivals then always
  // find a victim class, also on their own port, which becomes the victim
  // port once the port lengths are level.
  while (cycles < window) begin
    for (int j = 0; j < NUM_PORTS; j++) fill_queue(j, 0, NUM_CELLS / NUM_PORTS, 2);
    settle();
    check(free_cell_count() == 0, $sformatf("target_ingress: %0d cells free after the fill",
                                            free_cell_count()));

    target_classes = '{1, 2, 3, 4, 5, 6, 7};
    port_mode = 0;
    length_mode = 2;
    fixed_length = 129;
    target_load = 100;
    target_source = 1;
    begin
      int verdicts_before = pushout_verdicts;
      while (sbm_model_free() != 0 || pushout_verdicts == verdicts_before)
        @(posedge clk);
    end

    target_clear();
    target_measure = 1;
    counted_ready -= desc_ready_cycles;
    while (cycles + target_window_cycles < window && target_class0_cells() > NUM_CELLS / 16)
      @(posedge clk);
    target_measure = 0;
    counted_ready += desc_ready_cycles;
    ready += target_ready_cycles;
    cycles += target_window_cycles;
    arrivals += target_arrivals;
    pushouts += target_pushouts;
    drops += target_policy_drops;
    rounds++;
    $display("[%0d] target_ingress round %0d: %0d of %0d cycles measured, %0d ready", cycle,
             rounds, cycles, window, ready);
    target_stop_source();
    target_classes.delete();
    if (cycles < window) drain();
  end

  $display("target_ingress: %0d of %0d cycles ready in %0d rounds, %0d arrivals: %0d push-out, %0d policy drop",
           ready, cycles, rounds, arrivals, pushouts, drops);
  $display("WINDOW ingress_ready %0d cycles measured, %0d required, %0.2f%% of arrivals pushed out",
           cycles, REQUIRED_INGRESS_CYCLES, target_percent(pushouts, arrivals));
  // the testbench's own count may differ by the edge at each end of a round
  if (counted_ready < ready - 2 * rounds || counted_ready > ready + 2 * rounds)
    reason = $sformatf("%0d ready cycles counted, the testbench counted %0d", ready,
                       counted_ready);
  else if (arrivals == 0 || pushouts == 0) reason = "no push-out in the window";
  target_line("ingress_ready", target_percent(ready, cycles), "%", INGRESS_READY_LIMIT,
              target_percent(ready, cycles) >= INGRESS_READY_LIMIT, reason);
  target_latency_line();
endtask

function automatic int target_class0_cells();
  int total = 0;
  for (int j = 0; j < NUM_PORTS; j++) total += 2 * queue_list[j*8].size();
  return total;
endfunction

// arrivals dropped or pushed out although the free cells covered them
task automatic test_target_fragmentation(int mode, string name, real limit);
  int bursts = target_plusarg("TARGET_BURSTS", 120);
  int fill_start;
  real overhead;
  real full_share;
  string reason = "";

  length_mode = 1;
  target_classes.delete();
  for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 100;
  for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 100;

  // fill at full load without dequeue, ports from the profile, not measured
  fill_start = cycle;
  deq_random = 0;
  port_mode = mode;
  target_load = 100;
  target_source = 1;
  while (sbm_model_free() >= MAX_CELLS) @(posedge clk);
  target_load = 0;
  $display("[%0d] %s: buffer filled in %0d cycles", cycle, name, cycle - fill_start);

  deq_random = 1;
  deq_load = FRAGMENTATION_DEQ_LOAD;
  target_clear();
  target_measure = 1;

  // each burst sends the four pipes at full load to one port drawn from the profile
  for (int k = 0; k < bursts; k++) begin
    port_mode = mode;
    fixed_port = draw_port();
    port_mode = 3;
    target_load = 100;
    wait_cycles($urandom_range(400, 100));
    target_load = 0;
    wait_cycles($urandom_range(150, 30));
  end
  target_stop_source();
  settle();
  target_measure = 0;

  overhead = target_percent(target_fragmented, target_arrivals);
  full_share = target_percent(target_full_arrivals, target_arrivals);
  $display("%s: %0d arrivals, %0d push-out, %0d policy drop, %0d with free cells to cover them",
           name, target_arrivals, target_pushouts, target_policy_drops, target_fragmented);
  $display("WINDOW %s %0d bursts, %0d arrivals, %0.2f%% of them with fewer than %0d cells free",
           name, bursts, target_arrivals, full_share, MAX_CELLS);
  if (target_arrivals == 0) reason = "no arrival measured";
  else if (2 * target_full_arrivals < target_arrivals)
    reason = $sformatf("only %0.2f%% of arrivals met a full buffer, at least half must", full_share);
  target_line(name, overhead, "%", limit, overhead <= limit, reason);
  target_latency_line();
endtask

// evictions that exact LQD would not choose, in a three-class mix
task automatic test_target_inversions();
  int cycles = target_plusarg("TARGET_CYCLES", 60000);
  int pushouts_before = sbm_model_count(COUNT_PUSHOUT_VERDICTS);
  int evictions_before = sbm_model_count(COUNT_EVICTIONS);
  int inversions_before = sbm_model_count(COUNT_INVERSIONS);
  int deviations_before = sbm_model_count(COUNT_PORT_DEVIATIONS);
  int beyond_before = sbm_model_count(COUNT_BEYOND_DECISIONS);
  int events_before = evict_events;
  int pushouts;
  int evictions;
  int inversions;
  int deviations;
  int beyond;
  real rate;
  real beyond_rate;
  string reason = "";

  target_classes = '{0, 3, 7};
  deq_random = 1;
  deq_load = 10;
  target_load = 90;
  target_source = 1;

  // skewed ports make own-port and cross-port victims, lengths alternate between phases
  for (int phase = 0; phase < 4; phase++) begin
    port_mode = (phase % 2 == 0) ? 1 : 2;
    length_mode = (phase < 2) ? 1 : 0;
    wait_cycles(cycles / 4);
  end
  target_stop_source();
  target_classes.delete();
  settle();

  pushouts = sbm_model_count(COUNT_PUSHOUT_VERDICTS) - pushouts_before;
  evictions = sbm_model_count(COUNT_EVICTIONS) - evictions_before;
  inversions = sbm_model_count(COUNT_INVERSIONS) - inversions_before;
  deviations = sbm_model_count(COUNT_PORT_DEVIATIONS) - deviations_before;
  beyond = sbm_model_count(COUNT_BEYOND_DECISIONS) - beyond_before;
  rate = target_percent(inversions, pushouts);
  beyond_rate = target_percent(beyond, pushouts);
  $display("target_inversions: %0d push-out verdicts, %0d evictions, %0d inverted evictions, %0d victim port deviations, %0d beyond-window decisions",
           pushouts, evictions, inversions, deviations, beyond);
  $display("WINDOW inversions %0d cycles of arrivals, %0d push-out verdicts", cycles, pushouts);
  if (pushouts == 0 || evictions == 0) reason = "no push-out";
  else if (evictions != evict_events - events_before)
    reason = $sformatf("model saw %0d evictions, the ports %0d", evictions,
                       evict_events - events_before);
  target_line("inversions", rate, "% of push-outs", INVERSION_LIMIT, rate <= INVERSION_LIMIT,
              reason);
  check(reason != "" || rate <= INVERSION_LIMIT, $sformatf(
        "target_inversions: priority inversions %0.4f %% of push-outs (%0d of %0d), limit %0.1f %%",
        rate, inversions, pushouts, INVERSION_LIMIT));
  $display("RATIO beyond_window_decisions %0.4f %% of push-outs (%0d of %0d), no limit stated",
           beyond_rate, beyond, pushouts);
  target_latency_line();
endtask

// aggregate throughput against the ideal model on the same offered trace
task automatic test_target_throughput();
  int cycles = target_plusarg("TARGET_CYCLES", 60000);
  int first_packet = next_packet_id;
  int trace_end;
  real ideal_cells;
  real deviation;
  string reason = "";

  sbm_ideal_init(NUM_CELLS, READ_LATENCY);
  for (int j = 0; j < NUM_PORTS; j++) target_request_open[j] = 0;
  target_delivered_cells = 0;
  target_admitted_cells = 0;
  target_requests = 0;
  target_ideal_errors = 0;
  target_offered = 0;
  target_lost = 0;
  target_lost_cells = 0;
  target_offered_cells = 0;
  target_empty_responses = 0;
  target_request_backlog = 0;
  target_offers.delete();
  target_request_offers.delete();
  deq_random = 0;
  desc_random = 0;
  target_classes.delete();
  for (int p = 0; p < NUM_PIPES; p++) begin
    wr_ready_percent[p] = 90;
    target_credit[p] = 0;
    target_next[p].port = draw_port();
    target_next[p].cls = $urandom_range(7);
    target_next[p].length = draw_length();
  end
  for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 90;
  target_ideal_on = 1;
  target_trace = 1;

  // Arrivals are given in percent of a pipe's line rate. Requests per 10,000 cycles and port
  // are 75 %, 75 %, 30 % and 100 % of a port's 100 Gb/s at the phase's mean packet of 2,103
  // or 4,629 bytes on the wire.
  for (int phase = 0; phase < 4; phase++) begin
    port_mode = phase % 3;
    length_mode = (phase == 1) ? 0 : 1;
    target_load = (phase == 3) ? 50 : 100;
    target_request_rate = (phase == 0) ? 111 : (phase == 1) ? 51 : (phase == 2) ? 45 : 148;
    wait_cycles(cycles / 4);
  end
  target_trace = 0;
  target_load = 0;
  target_request_rate = 0;
  trace_end = cycle;

  // the block serves the requests still waiting, then the last responses end
  wait_ingress_idle();
  for (int j = 0; j < NUM_PORTS; j++)
    while (s_deq_valid[j] || deq_busy[j] || directed_deq[j].size() != 0) @(posedge clk);
  wait_cycles(4);
  target_ideal_on = 0;

  ideal_cells = sbm_ideal_count(IDEAL_DELIVERED_CELLS);
  deviation = (ideal_cells == 0) ? 0.0 :
      100.0 * (target_delivered_cells - ideal_cells) / ideal_cells;
  $display("target_throughput: %0d descriptors of %0d cells offered, %0d of them of %0d cells lost to the block",
           target_offered, target_offered_cells, target_lost, target_lost_cells);
  $display("target_throughput: %0d requests, %0d answered empty by the block, %0d by the ideal model",
           target_requests, target_empty_responses,
           sbm_ideal_count(IDEAL_REQUESTS) - sbm_ideal_count(IDEAL_DELIVERED));
  $display("target_throughput: cells delivered %0d, ideal %0d", target_delivered_cells,
           sbm_ideal_count(IDEAL_DELIVERED_CELLS));
  $display("target_throughput: cells admitted %0d, ideal %0d, ideal push-outs %0d, ideal policy drops %0d",
           target_admitted_cells, sbm_ideal_count(IDEAL_ADMITTED_CELLS),
           sbm_ideal_count(IDEAL_PUSHOUT_VERDICTS), sbm_ideal_count(IDEAL_POLICY_DROPS));
  $display("WINDOW throughput %0d cycles of trace, the block's last response %0d cycles later, at most %0d requests waiting for a port",
           cycles / 4 * 4, cycle - trace_end, target_request_backlog);
  $display("RATIO throughput_difference %0.4f %% of the ideal cells (block minus ideal)",
           deviation);
  if (target_ideal_errors != 0) reason = $sformatf("ideal model: %s", sbm_ideal_error());
  else if (sbm_ideal_count(IDEAL_ARRIVALS) != target_offered)
    reason = $sformatf("ideal model saw %0d arrivals, %0d were offered",
                       sbm_ideal_count(IDEAL_ARRIVALS), target_offered);
  else if (next_packet_id - first_packet != target_offered - target_lost)
    reason = $sformatf("the block took %0d descriptors, %0d were offered and %0d lost",
                       next_packet_id - first_packet, target_offered, target_lost);
  else if (target_requests != sbm_ideal_count(IDEAL_REQUESTS))
    reason = $sformatf("the block took %0d requests, the ideal model %0d", target_requests,
                       sbm_ideal_count(IDEAL_REQUESTS));
  else if (ideal_cells == 0) reason = "the ideal model delivered nothing";
  if (deviation < 0) deviation = -deviation;
  target_line("throughput_deviation", deviation, "%", THROUGHPUT_LIMIT,
              deviation <= THROUGHPUT_LIMIT, reason);
  target_latency_line();
endtask
