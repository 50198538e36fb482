// required rates
localparam real RATE_JUMBO_ADDRESSES = 2.00;
localparam real RATE_JUMBO_PASS = 1.99;
localparam real RATE_DEQUEUE_64 = 0.372;
localparam real RATE_DEQUEUE_129 = 0.21;

// offered descriptors that may still wait in the pipes at the window's end
localparam int RATE_BACKLOG_SLACK = 2;

// packets a queue keeps beyond those the scheduler may still have asked for
localparam int RATE_REQUEST_MARGIN = 8;

// shortest dequeue window, which ends early once a port runs short of packets
localparam int RATE_MIN_CYCLES = 1000;

// sources
bit rate_fill_pipes = 0;
int rate_fill_length = 0;
bit rate_line_source = 0;
int rate_line_length = 0;
int rate_credit[NUM_PIPES];
int rate_queues[$];
bit rate_commit_requests = 0;
int rate_requested[NUM_QUEUES];
bit rate_scheduler = 0;
int rate_pick;
int rate_starved_ports = 0;

// window counters, sampled at the rising edge
bit rate_measure = 0;
int rate_window_cycles = 0;
int rate_ready_cycles = 0;
int rate_offered = 0;
int rate_decisions = 0;
int rate_addresses[NUM_PIPES];
int rate_packets[NUM_PORTS];
int rate_empty[NUM_PORTS];

always @(posedge clk) begin
  if (rst_n && rate_measure) begin
    rate_window_cycles++;
    if (s_desc_ready == 4'hF) rate_ready_cycles++;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (s_desc_valid[p] && s_desc_ready[p]) rate_decisions++;
      if (m_wr_valid[p] && m_wr_ready[p]) rate_addresses[p] += m_wr_count[p*2+:2];
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (m_deq_valid[j] && m_deq_ready[j] && m_deq_last[j]) begin
        if (m_deq_empty[j]) rate_empty[j]++;
        else rate_packets[j]++;
      end
    end
  end
end

function automatic void rate_clear();
  rate_window_cycles = 0;
  rate_ready_cycles = 0;
  rate_offered = 0;
  rate_decisions = 0;
  for (int p = 0; p < NUM_PIPES; p++) rate_addresses[p] = 0;
  for (int j = 0; j < NUM_PORTS; j++) begin
    rate_packets[j] = 0;
    rate_empty[j] = 0;
  end
endfunction

// a random queue of rate_queues, or of all 64 while it is empty
function automatic descriptor_t rate_descriptor(int length);
  descriptor_t d;
  if (rate_queues.size() != 0) begin
    int queue = rate_queues[$urandom_range(rate_queues.size() - 1)];
    d.port = queue / 8;
    d.cls = queue % 8;
  end else begin
    d.port = $urandom_range(NUM_PORTS - 1);
    d.cls = $urandom_range(7);
  end
  d.length = length;
  return d;
endfunction

// count queues of distinct ports, each of a random class
function automatic void rate_pick_queues(int count);
  int ports[NUM_PORTS];
  for (int j = 0; j < NUM_PORTS; j++) ports[j] = j;
  for (int j = NUM_PORTS - 1; j > 0; j--) begin
    int other = $urandom_range(j);
    int swap = ports[j];
    ports[j] = ports[other];
    ports[other] = swap;
  end
  rate_queues.delete();
  for (int k = 0; k < count; k++) rate_queues.push_back(ports[k] * 8 + $urandom_range(7));
endfunction

function automatic string rate_queue_names();
  string names = "";
  foreach (rate_queues[k])
    names = {names, (k == 0) ? "" : " ", $sformatf("%0d/%0d", rate_queues[k] / 8,
                                                   rate_queues[k] % 8)};
  return names;
endfunction

// a random class of the port with packets to spare, -1 for none
function automatic int rate_pick_class(int port);
  int classes[$];
  for (int c = 0; c < 8; c++)
    if (queue_list[port*8+c].size() > RATE_REQUEST_MARGIN) classes.push_back(c);
  return (classes.size() == 0) ? -1 : classes[$urandom_range(classes.size() - 1)];
endfunction

// Offers for the next cycle are made at the falling edge, after drive_inputs has taken this
// cycle's handshakes into account.
always @(negedge clk) begin
  if (rst_n) begin
    // a descriptor in reserve on every pipe, so valid never falls
    if (rate_fill_pipes)
      for (int p = 0; p < NUM_PIPES; p++)
        while (directed_desc[p].size() < 2) directed_desc[p].push_back(rate_descriptor(
              rate_fill_length));

    // a pipe's line rate by a credit, unoffered descriptors wait in the source
    if (rate_line_source) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        rate_credit[p] += PIPE_RATE;
        if (rate_credit[p] >= (rate_line_length + WIRE_OVERHEAD) * 1000) begin
          rate_credit[p] -= (rate_line_length + WIRE_OVERHEAD) * 1000;
          directed_desc[p].push_back(rate_descriptor(rate_line_length));
          if (rate_measure) rate_offered++;
        end
      end
    end

    // every committed packet is asked for on its port at once
    if (rate_commit_requests) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        while (rate_requested[q] < commits_of_queue[q]) begin
          directed_deq[q/8].push_back(q % 8);
          rate_requested[q]++;
        end
      end
    end

    // a request in reserve on every port, for a class that still holds packets
    if (rate_scheduler) begin
      rate_starved_ports = 0;
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (directed_deq[j].size() == 0) begin
          rate_pick = rate_pick_class(j);
          if (rate_pick >= 0) directed_deq[j].push_back(rate_pick);
          else rate_starved_ports++;
        end
      end
    end
  end
end

function automatic int rate_backlog();
  int total = 0;
  for (int p = 0; p < NUM_PIPES; p++) total += directed_desc[p].size() + (s_desc_valid[p] ? 1 : 0);
  return total;
endfunction

function automatic int rate_unadmitted(int codes_before[8]);
  return verdict_count[ADMIT_PUSHOUT] - codes_before[ADMIT_PUSHOUT] + verdict_count[DROP_POLICY] -
      codes_before[DROP_POLICY] + verdict_count[DROP_THRESHOLD] - codes_before[DROP_THRESHOLD] +
      verdict_count[DROP_MALFORMED] - codes_before[DROP_MALFORMED];
endfunction

task automatic rate_stop_ingress();
  rate_fill_pipes = 0;
  rate_line_source = 0;
  @(negedge clk);
  for (int p = 0; p < NUM_PIPES; p++) directed_desc[p].delete();
  wait_ingress_idle();
endtask

// Jumbo descriptors on every pipe in every cycle and no dequeue. Two addresses a beat and a
// beat a cycle give 2.00 addresses a cycle on each pipe while cells are free.
task automatic test_rate_ingress_jumbo();
  string name = "rate_ingress_jumbo";
  int window = target_plusarg("RATE_CYCLES", 1200);
  int codes_before[8] = verdict_count;
  int first_address[NUM_PIPES];
  int started = 0;
  int free_model;
  int free_cells;
  for (int p = 0; p < NUM_PIPES; p++) begin
    wr_ready_percent[p] = 100;
    first_address[p] = -1;
  end
  rate_fill_length = MAX_LENGTH;
  rate_fill_pipes = 1;

  // start-up: every pipe's first beat, then a few packets of each
  while (started < NUM_PIPES) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PIPES; p++)
      if (first_address[p] < 0 && m_wr_valid[p] && m_wr_ready[p]) begin
        first_address[p] = cycle;
        started++;
      end
  end
  wait_cycles(2 * MAX_CELLS);
  @(negedge clk);
  rate_clear();
  rate_measure = 1;
  while (rate_window_cycles < window) @(negedge clk);
  rate_measure = 0;
  free_model = sbm_model_free();
  free_cells = free_cell_count();
  rate_stop_ingress();

  $display("%s: first addresses in cycles %0d %0d %0d %0d, window of %0d cycles, %0d cells free in the scoreboard and %0d in the model at its end",
           name, first_address[0], first_address[1], first_address[2], first_address[3],
           rate_window_cycles, free_cells, free_model);
  check(rate_unadmitted(codes_before) == 0, $sformatf(
        "%s: %0d descriptors not admitted into free cells, the measurement is void", name,
        rate_unadmitted(codes_before)));
  check(free_model >= MAX_CELLS && free_cells >= 2 * NUM_PIPES, $sformatf(
        "%s: the buffer ran out of cells in the window, the measurement is void", name));
  for (int p = 0; p < NUM_PIPES; p++) begin
    real rate = ratio(rate_addresses[p], rate_window_cycles);
    $display("RATIO %s_pipe%0d %0.4f addresses a cycle, required %0.2f", name, p, rate,
             RATE_JUMBO_ADDRESSES);
    check(rate >= RATE_JUMBO_PASS, $sformatf("%s: pipe %0d %0.4f addresses a cycle, required %0.2f",
                                             name, p, rate, RATE_JUMBO_ADDRESSES));
  end
endtask

// Every pipe offered descriptors of one length at its line rate on an empty buffer, every
// packet asked for on its port once committed. The block must keep up with the offer.
task automatic test_rate_ingress_line(int length, string name);
  int window = target_plusarg("RATE_CYCLES", 6000);
  int codes_before[8] = verdict_count;
  int backlog;
  int free_cells;
  int dequeued = 0;
  real offered_rate;
  real decision_rate;
  real ready_percent;
  for (int p = 0; p < NUM_PIPES; p++) begin
    wr_ready_percent[p] = 100;
    rate_credit[p] = 0;
  end
  for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 100;
  for (int q = 0; q < NUM_QUEUES; q++) rate_requested[q] = commits_of_queue[q];
  rate_commit_requests = 1;
  rate_line_length = length;
  rate_line_source = 1;

  wait_cycles(200);
  @(negedge clk);
  rate_clear();
  rate_measure = 1;
  while (rate_window_cycles < window) @(negedge clk);
  rate_measure = 0;
  backlog = rate_backlog();
  free_cells = free_cell_count();
  rate_stop_ingress();
  rate_commit_requests = 0;

  offered_rate = ratio(rate_offered, rate_window_cycles);
  decision_rate = ratio(rate_decisions, rate_window_cycles);
  ready_percent = 100.0 * ratio(rate_ready_cycles, rate_window_cycles);
  for (int j = 0; j < NUM_PORTS; j++) dequeued += rate_packets[j];
  $display("%s: %0d descriptors offered and %0d decided in %0d cycles, %0d waiting at the end, descriptor ready in %0d cycles",
           name, rate_offered, rate_decisions, rate_window_cycles, backlog, rate_ready_cycles);
  $display("%s: %0d packets dequeued in the window, %0d of %0d cells free at its end", name,
           dequeued, free_cells, NUM_CELLS);
  $display("RATIO %s_decisions %0.4f a cycle, offered %0.4f", name, decision_rate, offered_rate);
  $display("RATIO %s_ready %0.4f %% of cycles, required %0.1f %%", name, ready_percent,
           INGRESS_READY_LIMIT);
  check(rate_unadmitted(codes_before) == 0, $sformatf(
        "%s: %0d descriptors not admitted into free cells, the measurement is void", name,
        rate_unadmitted(codes_before)));
  check(rate_decisions + RATE_BACKLOG_SLACK * NUM_PIPES >= rate_offered, $sformatf(
        "%s: %0.4f decisions a cycle, offered %0.4f, %0d descriptors backed up", name,
        decision_rate, offered_rate, backlog));
  check(ready_percent >= INGRESS_READY_LIMIT, $sformatf(
        "%s: descriptor ready in %0.4f %% of cycles, required %0.1f %%", name, ready_percent,
        INGRESS_READY_LIMIT));
endtask

// The line source names count queues of distinct ports, drawn once, in place of all 64. One
// port drains what the window stored far slower than four pipes filled it, so a reset ends the
// round instead of a drain.
task automatic test_rate_ingress_queues(int length, int count, string name);
  rate_pick_queues(count);
  $display("[%0d] %s: queues %s (port/class)", cycle, name, rate_queue_names());
  test_rate_ingress_line(length, name);
  rate_queues.delete();
  for (int j = 0; j < NUM_PORTS; j++) directed_deq[j].delete();
  while (s_deq_valid != 0) @(posedge clk);
  apply_reset(8);
  wait_initialization();
endtask

// Rounds of two, three and four queues, each ended by a reset.
task automatic test_rate_ingress_few_queues(int length, string name);
  for (int count = 2; count <= 4; count++)
    test_rate_ingress_queues(length, count, $sformatf("%s_%0d_queues", name, count));
endtask

// Every port holds many packets of one length, the scheduler asks whenever a port is ready.
task automatic test_rate_dequeue(int length, bit one_class, real required, string name);
  int window = target_plusarg("RATE_CYCLES", 2500);
  int packets_per_port = NUM_CELLS * 3 / 4 / ((length + 127) / 128) / NUM_PORTS;
  int codes_before[8] = verdict_count;
  int pipe = 0;
  int slowest = 0;
  for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 100;
  for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 100;

  // three quarters of the buffer, so the threshold of the drop-tail build admits every packet
  for (int k = 0; k < packets_per_port; k++)
    for (int j = 0; j < NUM_PORTS; j++) begin
      send(pipe, j, one_class ? j : $urandom_range(7), length);
      pipe = (pipe + 1) % NUM_PIPES;
    end
  wait_ingress_idle();
  wait_cycles(16);
  check(rate_unadmitted(codes_before) == 0, $sformatf(
        "%s: %0d packets of the fill not admitted, the measurement is void", name,
        rate_unadmitted(codes_before)));
  $display("[%0d] %s: %0d packets of %0d bytes on each port", cycle, name, packets_per_port,
           length);

  rate_scheduler = 1;
  wait_cycles(64);
  @(negedge clk);
  rate_clear();
  rate_measure = 1;
  while (rate_window_cycles < window && rate_starved_ports == 0) @(negedge clk);
  rate_measure = 0;
  rate_scheduler = 0;

  $display("%s: window of %0d cycles, %0d ports short of packets at its end", name,
           rate_window_cycles, rate_starved_ports);
  check(rate_window_cycles >= RATE_MIN_CYCLES, $sformatf(
        "%s: a port ran out of packets after %0d cycles, the measurement is void", name,
        rate_window_cycles));
  for (int j = 0; j < NUM_PORTS; j++) begin
    real rate = ratio(rate_packets[j], rate_window_cycles);
    $display("%s: port %0d %0d packets and %0d empty responses in %0d cycles", name, j,
             rate_packets[j], rate_empty[j], rate_window_cycles);
    if (rate_packets[j] < rate_packets[slowest]) slowest = j;
    check(rate >= required, $sformatf("%s: port %0d %0.4f packets a cycle, required %0.3f", name,
                                      j, rate, required));
  end
  $display("RATIO %s_packets %0.4f a cycle on the slowest port, required %0.3f", name, ratio(
           rate_packets[slowest], rate_window_cycles), required);
endtask

function automatic bit is_rate_test(string name);
  case (name)
    "rate_ingress_jumbo", "rate_ingress_64", "rate_ingress_129", "rate_ingress_one_queue_64",
        "rate_ingress_one_queue_129", "rate_ingress_few_queues_64", "rate_ingress_few_queues_129",
        "rate_dequeue_64", "rate_dequeue_129", "rate_dequeue_64_one_class":
    return 1;
    default: return 0;
  endcase
endfunction

task automatic run_rate_test(string name);
  $display("[%0d] test %s, NUM_CELLS %0d, READ_LATENCY %0d, PUSHOUT %0d", cycle, name, NUM_CELLS,
           READ_LATENCY, PUSHOUT);
  case (name)
    "rate_ingress_jumbo": test_rate_ingress_jumbo();
    "rate_ingress_64": test_rate_ingress_line(64, name);
    "rate_ingress_129": test_rate_ingress_line(129, name);
    "rate_ingress_one_queue_64": test_rate_ingress_queues(64, 1, name);
    "rate_ingress_one_queue_129": test_rate_ingress_queues(129, 1, name);
    "rate_ingress_few_queues_64": test_rate_ingress_few_queues(64, name);
    "rate_ingress_few_queues_129": test_rate_ingress_few_queues(129, name);
    "rate_dequeue_64": test_rate_dequeue(64, 0, RATE_DEQUEUE_64, name);
    "rate_dequeue_129": test_rate_dequeue(129, 0, RATE_DEQUEUE_129, name);
    "rate_dequeue_64_one_class": test_rate_dequeue(64, 1, RATE_DEQUEUE_64, name);
    default: check(0, $sformatf("unknown test %s", name));
  endcase
  finish_test();
endtask
