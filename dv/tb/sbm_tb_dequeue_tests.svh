// cases the held requests of a port must reach, counted from the ports
int held_full_cycles = 0;
int held_late_first = 0;
int held_empty = 0;
int held_after_reset = 0;
bit held_watch_reset = 0;

always @(negedge clk) begin
  if (rst_n) begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (deq_held_class[j].size() == DEQ_REQUESTS) held_full_cycles++;
      if (deq_offer_cycle[j] == cycle && deq_start_cycle[j] >= 0 &&
          cycle > deq_start_cycle[j] + 2)
        held_late_first++;
      if (deq_offer_cycle[j] == cycle && deq_first_id[j] < 0) held_empty++;
      if (held_watch_reset && (m_deq_valid[j] || m_deq_start[j])) held_after_reset++;
    end
  end
end

function automatic bit ports_idle();
  for (int j = 0; j < NUM_PORTS; j++)
    if (deq_busy[j] || s_deq_valid[j] || directed_deq[j].size() != 0) return 0;
  return 1;
endfunction

// packets of one to five cells in classes 0 to 3 of every port
task automatic held_fill(int per_class);
  int pipe = 0;
  for (int k = 0; k < per_class; k++)
    for (int q = 0; q < NUM_QUEUES; q++)
      if (q % 8 < 4) begin
        send(pipe, q / 8, q % 8, $urandom_range(640, 1));
        pipe = (pipe + 1) % NUM_PIPES;
      end
  wait_ingress_idle();
  wait_cycles(8);
endtask

// Requests to full and empty classes under backpressure, so that ports hold four requests,
// first beats wait for the response ahead of them, and empty responses sit between packets.
// Then every port holds four requests with a beat waiting when a reset comes, and nothing of
// them may appear after it.
task automatic test_deq_held_requests();
  string name = "deq_held_requests";
  held_fill(6);
  for (int round = 0; round < 3; round++) begin
    for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 10 + 30 * round;
    for (int k = 0; k < 24; k++)
      for (int j = 0; j < NUM_PORTS; j++) directed_deq[j].push_back((k + j + round) % 8);
    while (!ports_idle()) @(posedge clk);
  end
  $display("%s: %0d port cycles with %0d requests held, %0d first beats after the response ahead, %0d empty responses",
           name, held_full_cycles, DEQ_REQUESTS, held_late_first, held_empty);
  check(held_full_cycles > 0, $sformatf("%s: no port held %0d requests", name, DEQ_REQUESTS));
  check(held_late_first > 0, $sformatf("%s: no first beat waited for the response ahead",
                                       name));
  check(held_empty > 0, $sformatf("%s: no empty response", name));
  drain();

  // a reset with four requests held on every port and their first beats not taken
  held_fill(2);
  for (int j = 0; j < NUM_PORTS; j++) begin
    deq_ready_percent[j] = 0;
    for (int k = 0; k < DEQ_REQUESTS; k++) directed_deq[j].push_back(k);
  end
  begin
    bit waiting = 1;
    int stop = cycle + 2 * START_WINDOW;
    while (waiting && cycle < stop) begin
      @(negedge clk);
      waiting = 0;
      for (int j = 0; j < NUM_PORTS; j++)
        if (deq_held_class[j].size() != DEQ_REQUESTS || s_deq_valid[j] || !m_deq_valid[j])
          waiting = 1;
    end
    check(!waiting, $sformatf("%s: the ports never held %0d requests with a beat waiting", name,
                              DEQ_REQUESTS));
  end
  $display("[%0d] %s: reset with %0d requests held on every port", cycle, name, DEQ_REQUESTS);
  apply_reset(3);
  held_watch_reset = 1;
  wait_initialization();
  for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 100;
  wait_cycles(START_WINDOW / 8);
  held_watch_reset = 0;
  check(held_after_reset == 0, $sformatf(
        "%s: %0d beats or starts after the reset that dropped the held requests", name,
        held_after_reset));
endtask

function automatic bit is_dequeue_test(string name);
  return name == "deq_held_requests";
endfunction

task automatic run_dequeue_test(string name);
  $display("[%0d] test %s, NUM_CELLS %0d, READ_LATENCY %0d, PUSHOUT %0d", cycle, name, NUM_CELLS,
           READ_LATENCY, PUSHOUT);
  case (name)
    "deq_held_requests": test_deq_held_requests();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
  finish_test();
endtask
