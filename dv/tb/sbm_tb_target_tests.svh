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

localparam int IDEAL_ARRIVALS = 0;
localparam int IDEAL_ADMITTED_CELLS = 1;
localparam int IDEAL_DELIVERED_CELLS = 2;
localparam int IDEAL_PUSHOUT_VERDICTS = 4;
localparam int IDEAL_POLICY_DROPS = 5;

// target figures are reported against these limits, never asserted
localparam real INGRESS_READY_LIMIT = 99.9;
localparam real FRAGMENTATION_UNIFORM_LIMIT = 0.5;
localparam real FRAGMENTATION_SKEWED_LIMIT = 0.2;
localparam real INVERSION_LIMIT = 0.5;
localparam real THROUGHPUT_LIMIT = 1.0;
localparam int REQUIRED_INGRESS_CYCLES = 1000000;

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
int target_latency_max = 0;
int target_free_seen = 0;

// ideal comparison
bit target_ideal_on = 0;
bit target_request_open[NUM_PORTS];
longint target_delivered_cells = 0;
longint target_admitted_cells = 0;
int target_requests = 0;
int target_ideal_errors = 0;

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

    // same trace into the ideal model, requests ahead of arrivals
    if (target_ideal_on) begin
      sbm_ideal_tick(target_cycle);
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (s_deq_valid[j] && s_deq_ready[j]) begin
          void'(sbm_ideal_request(target_cycle, j, s_deq_class[j*3+:3]));
          target_request_open[j] = 1;
          target_requests++;
        end
      end
      for (int p = 0; p < NUM_PIPES; p++)
        if (s_desc_valid[p] && s_desc_ready[p])
          void'(sbm_ideal_arrival(target_cycle, s_desc_port[p*3+:3], s_desc_class[p*3+:3],
                                  s_desc_length[p*14+:14]));
      if (sbm_ideal_check() != 0) target_ideal_errors++;
    end

    // cells delivered for the requests the ideal model saw
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (m_deq_valid[j] && m_deq_ready[j] && m_deq_first[j] && target_request_open[j]) begin
        if (!m_deq_empty[j]) target_delivered_cells += (m_deq_length[j*14+:14] + 127) / 128;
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
endfunction

function automatic void target_line(string name, real value, string unit, real limit, bit met);
  $display("TARGET %s %0.4f %s limit %0.4f %s", name, value, unit, limit, met ? "met" : "missed");
endfunction

// every verdict is also checked against the exact latency as it arrives
function automatic void target_latency_line();
  check(verdicts_seen > 0, "no verdict seen, the verdict latency was not measured");
  $display("WINDOW verdict_latency %0d verdicts, %0d to %0d cycles, specified %0d", verdicts_seen,
           verdict_latency_min, verdict_latency_max, VERDICT_LATENCY);
  target_line("verdict_latency", verdict_latency_max, "cycles", VERDICT_WINDOW,
              verdict_latency_max <= VERDICT_WINDOW && verdict_latency_min == VERDICT_LATENCY &&
              verdict_latency_max == VERDICT_LATENCY);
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
  check(counted_ready >= ready - 2 * rounds && counted_ready <= ready + 2 * rounds, $sformatf(
        "target_ingress: %0d ready cycles counted, the testbench counted %0d", ready,
        counted_ready));
  check(arrivals > 0 && pushouts > 0,
        "target_ingress: no push-out in the window, the measurement is void");
  target_line("ingress_ready", target_percent(ready, cycles), "%", INGRESS_READY_LIMIT,
              target_percent(ready, cycles) >= INGRESS_READY_LIMIT);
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
  real overhead;

  length_mode = 1;
  target_classes.delete();
  deq_random = 1;
  deq_load = 70;
  for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 100;
  for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 100;
  target_clear();
  target_measure = 1;
  target_source = 1;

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
  $display("%s: %0d arrivals, %0d push-out, %0d policy drop, %0d with free cells to cover them",
           name, target_arrivals, target_pushouts, target_policy_drops, target_fragmented);
  check(target_arrivals > 0, $sformatf("%s: no arrival measured", name));
  check(target_pushouts + target_policy_drops > 0, $sformatf(
        "%s: the buffer never filled, the measurement is void", name));
  target_line(name, overhead, "%", limit, overhead <= limit);
  target_latency_line();
endtask

// decisions that exact LQD without window limits would take differently, in a three-class mix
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
  $display("target_inversions: %0d push-out verdicts, %0d evictions, %0d inversions, %0d victim port deviations, %0d beyond-window decisions",
           pushouts, evictions, inversions, deviations, beyond);
  $display("WINDOW inversions %0d cycles of arrivals, %0d push-out verdicts", cycles, pushouts);
  check(pushouts > 0 && evictions > 0, "target_inversions: no push-out, the measurement is void");
  check(evictions == evict_events - events_before, $sformatf(
        "target_inversions: model saw %0d evictions, the ports %0d", evictions,
        evict_events - events_before));
  target_line("inversions", rate, "% of push-outs", INVERSION_LIMIT, rate <= INVERSION_LIMIT);
  $display("RATIO beyond_window_decisions %0.4f %% of push-outs (%0d of %0d), no limit stated",
           beyond_rate, beyond, pushouts);
  target_latency_line();
endtask

// cells delivered against the ideal model on the same trace
task automatic test_target_throughput();
  int cycles = target_plusarg("TARGET_CYCLES", 60000);
  int first_packet = next_packet_id;
  real ideal_cells;
  real shortfall;

  sbm_ideal_init(NUM_CELLS, READ_LATENCY);
  for (int j = 0; j < NUM_PORTS; j++) target_request_open[j] = 0;
  target_delivered_cells = 0;
  target_admitted_cells = 0;
  target_requests = 0;
  target_ideal_errors = 0;
  target_ideal_on = 1;

  // mixed traffic, the dequeue side at various loads
  target_source = 1;
  target_classes.delete();
  for (int phase = 0; phase < 4; phase++) begin
    port_mode = phase % 3;
    length_mode = (phase == 1) ? 0 : 1;
    target_load = (phase == 3) ? 50 : 85;
    deq_random = 1;
    deq_load = (phase == 2) ? 25 : 60;
    for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 90;
    for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 90;
    wait_cycles(cycles / 4);
  end
  target_stop_source();
  for (int j = 0; j < NUM_PORTS; j++)
    while (s_deq_valid[j] || deq_busy[j] || directed_deq[j].size() != 0) @(posedge clk);
  wait_cycles(4);
  target_ideal_on = 0;

  ideal_cells = sbm_ideal_count(IDEAL_DELIVERED_CELLS);
  shortfall = (ideal_cells == 0) ? 0.0 :
      100.0 * (ideal_cells - target_delivered_cells) / ideal_cells;
  $display("target_throughput: %0d requests, cells delivered %0d, ideal %0d",
           target_requests, target_delivered_cells, sbm_ideal_count(IDEAL_DELIVERED_CELLS));
  $display("target_throughput: cells admitted %0d, ideal %0d, ideal push-outs %0d, ideal policy drops %0d",
           target_admitted_cells, sbm_ideal_count(IDEAL_ADMITTED_CELLS),
           sbm_ideal_count(IDEAL_PUSHOUT_VERDICTS), sbm_ideal_count(IDEAL_POLICY_DROPS));
  check(target_ideal_errors == 0, $sformatf("ideal model: %s", sbm_ideal_error()));
  check(sbm_ideal_count(IDEAL_ARRIVALS) == next_packet_id - first_packet, $sformatf(
        "ideal model saw %0d arrivals, the testbench %0d", sbm_ideal_count(IDEAL_ARRIVALS),
        next_packet_id - first_packet));
  check(target_requests > 0, "target_throughput: no dequeue request");
  check(ideal_cells > 0, "target_throughput: the ideal model delivered nothing");
  target_line("throughput_shortfall", shortfall, "%", THROUGHPUT_LIMIT,
              shortfall <= THROUGHPUT_LIMIT);
  target_latency_line();
endtask
