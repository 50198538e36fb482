// arrivals of one cycle, pipe order
function automatic bit same_cycle(int first, int count);
  for (int k = 1; k < count; k++)
    if (packets[first+k].handshake_cycle != packets[first].handshake_cycle) return 0;
  return 1;
endfunction

function automatic void expect_state(int packet_id, packet_state_e state, string what);
  check(packets[packet_id].state == state, $sformatf("%s: packet %0d in state %0d, expected %0d",
                                                     what, packet_id, packets[packet_id].state,
                                                     state));
endfunction

task automatic wait_verdict_of(int packet_id);
  while (!packets.exists(packet_id) || packets[packet_id].code < 0) @(posedge clk);
endtask

task automatic wait_handshake_of(int packet_id);
  while (!packets.exists(packet_id)) @(posedge clk);
endtask

task automatic wait_port_idle(int port);
  @(posedge clk);
  while (directed_deq[port].size() != 0 || s_deq_valid[port] || deq_busy[port]) @(posedge clk);
endtask

// arrival 0 names a 72-cell packet, arrivals 1 to 3 of its cycle fit in the surplus
task automatic test_surplus_same_cycle();
  int first;
  int id;
  int events_before;
  sbm_packet newest;
  sbm_packet second;
  if (!need_cells(1024)) return;
  fill_queue(1, 0, 14 * MAX_CELLS, MAX_CELLS);
  fill_queue(3, 0, NUM_CELLS - 14 * MAX_CELLS, 16);
  settle();
  check(free_cell_count() == 0, $sformatf("surplus: %0d cells left free", free_cell_count()));
  newest = queue_list[8][$];
  second = queue_list[8][$-1];

  // 8 cells claim 72, so 64 are left for 20 + 20 + 24
  events_before = evict_events;
  first = next_packet_id;
  send(0, 5, 7, 8 * 128);
  send(1, 5, 6, 20 * 128);
  send(2, 6, 7, 20 * 128 - 100);
  send(3, 2, 3, 24 * 128);
  wait_ingress_idle();
  settle();
  check(same_cycle(first, 4), "surplus: the four arrivals were not handshaken in one cycle");
  expect_verdict(first, ADMIT_PUSHOUT, 1, 0);
  for (int k = 1; k < 4; k++) expect_verdict(first + k, ADMIT, 0, 0);
  check(evict_events - events_before == 1, $sformatf(
        "surplus: %0d packets evicted, expected one", evict_events - events_before));
  check(newest.state == PKT_EVICTED, "surplus: the newest packet of queue 8 was not evicted");

  // the surplus is used up, so one more cell names the next packet
  send_and_wait(0, 5, 7, 64, id);
  settle();
  expect_verdict(id, ADMIT_PUSHOUT, 1, 0);
  check(second.state == PKT_EVICTED, "surplus: the second newest packet was not evicted next");
  check(evict_events - events_before == 2, $sformatf(
        "surplus: %0d packets evicted, expected two", evict_events - events_before));
endtask

// every decision of the cycle moves the longest port, ties go to the lower index
task automatic test_equal_ports_in_cycle();
  int first;
  int expected_ports[4] = '{2, 1, 2, 4};
  int round_ports[2][4] = '{'{6, 6, 6, 6}, '{2, 0, 0, 4}};
  int port_after[2][4] = '{'{240, 240, 240, 240}, '{224, 224, 240, 240}};
  if (!need_cells(1024)) return;
  fill_queue(1, 0, 256, 16);
  fill_queue(2, 0, 272, 16);
  fill_queue(3, 0, 240, 16);
  fill_queue(4, 0, NUM_CELLS - 768, 16);
  settle();
  check(free_cell_count() == 0, $sformatf("equal ports: %0d cells left free", free_cell_count()));

  // round 0 from port 6, round 1 with the arrival's own port in the tie
  for (int round = 0; round < 2; round++) begin
    first = next_packet_id;
    for (int p = 0; p < NUM_PIPES; p++) send(p, round_ports[round][p], 7, 16 * 128);
    wait_ingress_idle();
    settle();
    check(same_cycle(first, 4), $sformatf("equal ports round %0d: arrivals in several cycles",
                                          round));
    for (int k = 0; k < 4; k++) expect_verdict(first + k, ADMIT_PUSHOUT, expected_ports[k], 0);
    for (int p = 1; p <= 4; p++)
      check(sbm_model_port_len(p) == port_after[round][p-1], $sformatf(
            "equal ports round %0d: model holds %0d cells on port %0d, expected %0d", round,
            sbm_model_port_len(p), p, port_after[round][p-1]));
  end
endtask

// dr-13: a start and a claim reach a one-packet queue in the same or consecutive cycles
task automatic test_start_claim_meeting();
  bit seen[int];
  if (!need_cells(1024)) return;
  for (int offset = -10; offset <= 6; offset++) begin
    int id;
    int single;
    int tail;
    int start;
    int decision;
    int response;
    fill_queue(1, 0, 10, 10);
    single = next_packet_id - 1;
    fill_queue(1, 1, NUM_CELLS - 16, MAX_CELLS);
    fill_queue(1, 1, 6, 6);
    settle();
    tail = queue_list[9][$].id;
    check(queue_list[9][$].cells == 6, "dr-13: the newest class 1 packet is not the 6-cell one");

    if (offset < 0) begin
      directed_deq[1].push_back(0);
      wait_cycles(-offset);
    end
    id = next_packet_id;
    send(2, 2, 7, 5 * 128);
    if (offset >= 0) begin
      wait_cycles(offset);
      directed_deq[1].push_back(0);
    end
    wait_port_idle(1);
    start = deq_start_cycle[1];
    response = deq_first_id[1];
    wait_ingress_idle();
    settle();
    decision = packets[id].handshake_cycle + 2;
    seen[start-decision] = 1;
    $display("[%0d] dr-13 offset %0d: start in cycle %0d, claim decided in %0d, response %0d",
             cycle, offset, start, decision, response);

    // a start is applied before the arrivals of its cycle
    if (start <= decision) begin
      check(response == single, $sformatf(
            "dr-13 start %0d decision %0d: response %0d, expected packet %0d", start, decision,
            response, single));
      expect_verdict(id, ADMIT_PUSHOUT, 1, 1);
      expect_state(tail, PKT_EVICTED, "dr-13 start first");
      expect_state(single, PKT_STARTED, "dr-13 start first");
    end else begin
      check(response == -1, $sformatf(
            "dr-13 start %0d decision %0d: response %0d, expected empty", start, decision,
            response));
      expect_verdict(id, ADMIT_PUSHOUT, 1, 0);
      expect_state(single, PKT_EVICTED, "dr-13 claim first");
      expect_state(tail, PKT_QUEUED, "dr-13 claim first");
    end
    drain();
    check_all_free($sformatf("dr-13 offset %0d", offset));
  end
  check(seen.exists(-1) && seen.exists(0) && seen.exists(1), $sformatf(
        "dr-13: start minus claim cycle seen as -1 %0b, 0 %0b, +1 %0b", seen.exists(-1),
        seen.exists(0), seen.exists(1)));
endtask

// a commit to the victim queue lands while the claim's packets are evicted
task automatic test_commit_during_eviction();
  bit named_case = 0;
  bit walk_case = 0;
  if (!need_cells(1024)) return;
  for (int offset = -6; offset <= 8; offset++) begin
    int late;
    int claimer;
    int decision;
    int commit;
    int events_before;
    int walk_end;
    sbm_packet newest[$];
    fill_queue(0, 0, NUM_CELLS - 16, 8);
    settle();
    for (int i = 0; i < 8; i++) newest.push_back(queue_list[0][queue_list[0].size()-1-i]);

    // the late packet waits for its addresses
    wr_ready_percent[1] = 0;
    late = next_packet_id;
    send(1, 0, 0, 2 * 128);
    wait_verdict_of(late);
    wait_cycles(4);
    events_before = evict_events;
    if (offset < 0) begin
      wr_ready_percent[1] = 100;
      wait_cycles(-offset);
    end
    claimer = next_packet_id;
    send(0, 3, 7, MAX_LENGTH);
    if (offset >= 0) begin
      wait_handshake_of(claimer);
      wait_cycles(offset);
      wr_ready_percent[1] = 100;
    end
    wait_ingress_idle();
    settle();
    decision = packets[claimer].handshake_cycle + 2;
    commit = packets[late].commit_cycle;
    walk_end = last_evict_cycle;
    $display("[%0d] commit offset %0d: late packet committed in %0d, claim decided in %0d, last eviction %0d",
             cycle, offset, commit, decision, walk_end);
    expect_verdict(claimer, ADMIT_PUSHOUT, 0, 0);
    check(evict_events - events_before == 8, $sformatf(
          "commit offset %0d: %0d packets evicted, expected 8", offset,
          evict_events - events_before));

    // a commit counts from the decisions two cycles later
    if (commit <= decision - 2) begin
      named_case = 1;
      expect_state(late, PKT_EVICTED, "commit before the claim");
      for (int i = 0; i < 7; i++) check(newest[i].state == PKT_EVICTED, $sformatf(
            "commit before the claim: packet %0d not evicted", newest[i].id));
      expect_state(newest[7].id, PKT_QUEUED, "commit before the claim");
      check(evicted_cells_of_queue[0] == 58, $sformatf(
            "commit before the claim: %0d cells evicted, expected 58", evicted_cells_of_queue[0]));
    end else begin
      if (commit <= walk_end) walk_case = 1;
      expect_state(late, PKT_QUEUED, "commit after the claim");
      foreach (newest[i]) check(newest[i].state == PKT_EVICTED, $sformatf(
            "commit after the claim: packet %0d not evicted", newest[i].id));
      check(evicted_cells_of_queue[0] == 64, $sformatf(
            "commit after the claim: %0d cells evicted, expected 64", evicted_cells_of_queue[0]));
    end
    drain();
    check_all_free($sformatf("commit offset %0d", offset));
    evicted_cells_of_queue[0] = 0;
  end
  check(named_case, "commit during eviction: no commit was seen by the claim");
  check(walk_case, "commit during eviction: no commit landed before the last eviction event");
endtask

// dr-14: a jumbo arrival against one-cell packets above a 10-cell head, then a
// dequeue request for that queue
task automatic test_dr14_beyond_window();
  int ones[2] = '{70, 80};
  if (!need_cells(1024)) return;
  foreach (ones[variant]) begin
    int head;
    int id;
    int response;
    int beyond_before;
    sbm_packet oldest[$];
    fill_queue(1, 0, 10, 10);
    head = next_packet_id - 1;
    fill_queue(1, 0, ones[variant], 1);
    fill_queue(1, 3, NUM_CELLS - 10 - ones[variant], MAX_CELLS);
    settle();
    check(free_cell_count() == 0, $sformatf("dr-14: %0d cells left free", free_cell_count()));
    for (int i = 1; i <= 8; i++) oldest.push_back(queue_list[8][i]);
    beyond_before = sbm_model_count(COUNT_BEYOND_DECISIONS);

    // 16 one-cell packets in the window, 56 cells beyond it
    id = next_packet_id;
    send(0, 0, 7, MAX_LENGTH);
    wait_verdict_of(id);
    directed_deq[1].push_back(0);
    wait_port_idle(1);
    response = deq_first_id[1];
    wait_ingress_idle();
    settle();
    expect_verdict(id, ADMIT_PUSHOUT, 1, 0);
    check(sbm_model_count(COUNT_BEYOND_DECISIONS) > beyond_before,
          "dr-14: the model counted no beyond-window decision");
    if (variant == 0) begin
      // 8 cells below the region, so the head may not start and straddles the region
      check(response == -1, $sformatf("dr-14 variant 0: response %0d, expected empty",
                                      response));
      expect_state(head, PKT_EVICTED, "dr-14 variant 0");
      check(queue_list[8].size() == 0, $sformatf("dr-14 variant 0: %0d packets left in queue 8",
                                                 queue_list[8].size()));
      check(evicted_cells_of_queue[8] == 80, $sformatf(
            "dr-14 variant 0: %0d cells evicted", evicted_cells_of_queue[8]));
    end else begin
      // 18 cells below the region, the head starts and the eight oldest one-cell packets stay
      check(response == head, $sformatf("dr-14 variant 1: response %0d, expected packet %0d",
                                        response, head));
      check(queue_list[8].size() == 8, $sformatf("dr-14 variant 1: %0d packets left in queue 8",
                                                 queue_list[8].size()));
      foreach (oldest[i]) check(oldest[i].state == PKT_QUEUED, $sformatf(
            "dr-14 variant 1: old packet %0d in state %0d", oldest[i].id, oldest[i].state));
      check(evicted_cells_of_queue[8] == 72, $sformatf(
            "dr-14 variant 1: %0d cells evicted", evicted_cells_of_queue[8]));
    end
    drain();
    check_all_free($sformatf("dr-14 variant %0d", variant));
    evicted_cells_of_queue[8] = 0;
  end
endtask

// a beyond-window claim over tracked packets, then commits above the region refill the window
task automatic test_window_refill_region();
  int id;
  int first;
  int committed;
  int beyond_before;
  int refilled_before;
  int refilled;
  if (!need_cells(1024)) return;
  fill_queue(1, 0, MAX_CELLS, 1);
  fill_queue(1, 3, NUM_CELLS - 2 * MAX_CELLS - 24, MAX_CELLS);
  settle();
  check(free_cell_count() == MAX_CELLS + 24, $sformatf(
        "refill region: %0d cells left free, expected %0d", free_cell_count(), MAX_CELLS + 24));
  check(sbm_model_queue_tracked(8) == 32 && sbm_model_queue_window(8) == 16, $sformatf(
        "refill region: model tracks %0d packets of queue 8 with %0d in the window",
        sbm_model_queue_tracked(8), sbm_model_queue_window(8)));

  // the class 5 reservations hide the free cells
  apb_write(REG_RESV + 4 * 5, (MAX_CELLS + 24) / 8, 0);
  wait_cycles(8);
  beyond_before = sbm_model_count(COUNT_BEYOND_DECISIONS);
  refilled_before = sbm_model_count(COUNT_REFILLED_CLAIMS);

  // 16 one-cell packets named, 56 beyond over the 16 tracked below the window and 40 older ones
  id = next_packet_id;
  send(0, 0, 7, MAX_LENGTH);
  wait_verdict_of(id);
  apb_write(REG_RESV + 4 * 5, 0, 0);
  expect_verdict(id, ADMIT_PUSHOUT, 1, 0);

  // free cells admit 24 one-cell commits while the claim is evicted, 8 end below the window
  wait_cycles(8);
  first = next_packet_id;
  for (int k = 0; k < 24; k++) send(1 + k % 3, 1, 0, 64);
  do begin
    @(posedge clk);
    committed = 0;
    for (int i = 0; i < queue_list[8].size(); i++) if (queue_list[8][i].id >= first) committed++;
  end while (committed < 24);
  wait_cycles(4);
  $display("[%0d] refill region: commits done with %0d beyond-window cells outstanding", cycle,
           sbm_model_queue_beyond(8));

  // one more arrival uses up the free cells
  send(0, 0, 6, MAX_LENGTH);
  wait_cycles(8);
  check(sbm_model_count(COUNT_BEYOND_DECISIONS) == beyond_before + 1,
        "refill region: the model counted no beyond-window decision");
  check(sbm_model_queue_tracked(8) == 24 && sbm_model_queue_window(8) == 16, $sformatf(
        "refill region: model tracks %0d packets of queue 8 with %0d in the window",
        sbm_model_queue_tracked(8), sbm_model_queue_window(8)));

  // two-cell claims, one a cycle, drain the window down to the refilled packets
  for (int k = 0; k < 12; k++) send(0, 0, 7, 2 * 128);
  wait_ingress_idle();
  settle();
  refilled = sbm_model_count(COUNT_REFILLED_CLAIMS) - refilled_before;
  $display("[%0d] refill region: %0d packets named after a refill, %0d left in queue 8", cycle,
           refilled, queue_list[8].size());
  check(refilled == 8, $sformatf("refill region: %0d packets named after a refill, expected 8",
                                 refilled));
  drain();
  check_all_free("refill region");
endtask

// claims drain the window of a hot queue, commits and the tracked packets below refill it
task automatic test_hot_queue_window();
  int first;
  int beyond_before;
  int refilled_before;
  int claims = 0;
  int late_commits = 0;
  int late_evicted = 0;
  if ($test$plusargs("REGION")) begin
    test_window_refill_region();
    return;
  end
  if (!need_cells(1024)) return;
  fill_queue(1, 0, NUM_CELLS - 200, 2);
  fill_queue(0, 0, 200, 8);
  settle();
  check(sbm_model_queue_tracked(8) == 32 && sbm_model_queue_window(8) == 16, $sformatf(
        "hot queue: model tracks %0d packets of queue 8 with %0d in the window",
        sbm_model_queue_tracked(8), sbm_model_queue_window(8)));
  beyond_before = sbm_model_count(COUNT_BEYOND_DECISIONS);
  refilled_before = sbm_model_count(COUNT_REFILLED_CLAIMS);
  first_beyond_cycle = -1;
  first = next_packet_id;

  // dequeues of port 0 free the cells that admit the commits, claims take two cells exactly
  for (int phase = 0; phase < 3; phase++) begin
    if (phase == 1) begin
      // claims alone empty the tracked list, so the window runs dry
      for (int k = 0; k < 48; k++) send(1 + k % 2, 2 + k % 6, 7, 2 * 128);
    end else begin
      for (int k = 0; k < 12 + phase / 2; k++) directed_deq[0].push_back(0);
      for (int k = 0; k < 30; k++) begin
        send(0, 1, 0, 2 * 128);
        send(1, 2 + k % 6, 7, 2 * 128);
        if (k % 2 == 0) send(2, 2 + (k + 3) % 6, 7, 2 * 128);
      end
    end
    wait_ingress_idle();
    wait_port_idle(0);
  end
  settle();
  for (int id = first; id < next_packet_id; id++) begin
    if (packets[id].code == ADMIT_PUSHOUT && packets[id].victim_port == 1) claims++;
    if (packets[id].queue == 8 && packets[id].commit_cycle > first_beyond_cycle &&
        first_beyond_cycle >= 0) begin
      late_commits++;
      if (packets[id].state == PKT_EVICTED) late_evicted++;
    end
  end
  $display("[%0d] hot queue: %0d claims on port 1, %0d beyond the window, %0d refilled packets named",
           cycle, claims, sbm_model_count(COUNT_BEYOND_DECISIONS) - beyond_before,
           sbm_model_count(COUNT_REFILLED_CLAIMS) - refilled_before);
  $display("[%0d] hot queue: %0d commits after the first beyond decision, %0d of them evicted",
           cycle, late_commits, late_evicted);
  check(claims > 0, "hot queue: no claim on port 1");
  check(sbm_model_count(COUNT_REFILLED_CLAIMS) > refilled_before,
        "hot queue: no claim named a packet refilled from the tracked list");
  check(sbm_model_count(COUNT_BEYOND_DECISIONS) > beyond_before,
        "hot queue: the window never ran dry");
  check(late_evicted > 0, "hot queue: no packet committed after the window ran dry was evicted");
endtask

// reset with claims outstanding, then arrivals and requests in the first cycle after initialization
task automatic test_reset_claims();
  for (int round = 0; round < 3; round++) begin
    int first;
    int events;
    int resume;
    int unsigned value;
    bit error;
    fill_queue(1, 0, 300, 1);
    fill_queue(1, 1, 400, 4);
    fill_queue(2, 0, NUM_CELLS - 700, 36);
    settle();
    check(free_cell_count() == 0, $sformatf("reset claims: %0d cells left free",
                                            free_cell_count()));

    // two claims beyond their windows, two drops
    first = next_packet_id;
    send(0, 3, 7, MAX_LENGTH);
    send(1, 4, 7, MAX_LENGTH);
    send(2, 5, 7, 8 * 128);
    send(3, 6, 7, 64);
    wait_handshake_of(first);
    wait_cycles(2 + 2 * round);
    rst_n <= 1'b0;
    @(posedge clk);
    events = evict_events;
    $display("[%0d] reset claims round %0d: reset %0d cycles after the handshake, %0d evictions before",
             cycle, round, cycle - packets[first].handshake_cycle, evict_events);
    forget_state();
    for (int p = 0; p < NUM_PIPES; p++) send(p, 2 * p, 7, (1 + 20 * p) * 128);
    for (int j = 0; j < NUM_PORTS; j++) directed_deq[j].push_back(7);
    first = next_packet_id;
    wait_cycles(3);
    rst_n <= 1'b1;
    resume = cycle;
    csr_access(0, REG_ID, 0, 0, value, error);
    check(!error && value == ID_VALUE, $sformatf("reset claims: first access reads 0x%08x", value));
    while (desc_ready_cycle < 0 || deq_ready_cycle < 0) @(posedge clk);
    wait_ingress_idle();
    for (int j = 0; j < NUM_PORTS; j++) wait_port_idle(j);
    settle();
    $display("[%0d] initialization after reset took %0d cycles", cycle, desc_ready_cycle - resume);
    for (int k = 0; k < 4; k++) begin
      check(packets[first+k].handshake_cycle == desc_ready_cycle, $sformatf(
            "reset claims: arrival %0d handshaken in %0d, initialization ended in %0d", k,
            packets[first+k].handshake_cycle, desc_ready_cycle));
      expect_verdict(first + k, ADMIT, 0, 0);
    end
    for (int j = 0; j < NUM_PORTS; j++)
      check(deq_request_cycle[j] == deq_ready_cycle, $sformatf(
            "reset claims: port %0d request handshaken in %0d, ready in %0d", j,
            deq_request_cycle[j], deq_ready_cycle));
    check(evict_events == events, $sformatf("reset claims: %0d evictions after the reset",
                                            evict_events - events));
    drain();
    check_all_free($sformatf("reset claims round %0d", round));
  end
endtask

// dr-15: port 0 far longer than port 1, then drained below the others' sum of changes
task automatic test_dr15();
  int first;
  int expected_ports[4] = '{0, 0, 1, 2};
  int id;
  if (!need_cells(8192)) return;
  fill_queue(0, 0, 5000, 8);
  settle();
  while (queue_cells(0) > 1192) begin
    if (directed_deq[0].size() == 0 && !deq_busy[0] && !s_deq_valid[0])
      directed_deq[0].push_back(0);
    @(posedge clk);
  end
  wait_port_idle(0);
  for (int p = 1; p < NUM_PORTS; p++) fill_queue(p, 0, 1000, 40);
  settle();
  check(queue_cells(0) == 1192 && free_cell_count() == NUM_CELLS - 8192, $sformatf(
        "dr-15: port 0 holds %0d cells with %0d free", queue_cells(0), free_cell_count()));

  // 1192 against 1000 + 72, then ties among the others
  first = next_packet_id;
  for (int k = 0; k < 4; k++) send_and_wait(k, k + 1, 7, MAX_LENGTH, id);
  settle();
  for (int k = 0; k < 4; k++) expect_verdict(first + k, ADMIT_PUSHOUT, expected_ports[k], 0);
endtask

function automatic int code_of(string name);
  case (name)
    "ADMIT": return ADMIT;
    "ADMIT_PUSHOUT": return ADMIT_PUSHOUT;
    "DROP_POLICY": return DROP_POLICY;
    "DROP_THRESHOLD": return DROP_THRESHOLD;
    "DROP_MALFORMED": return DROP_MALFORMED;
    default: return -1;
  endcase
endfunction

// directed cases from a file, see dv/tests/cases/decisions.tsv
task automatic test_cases();
  string path;
  string line;
  string keyword;
  string name = "";
  string code_name;
  int file;
  int number = 0;
  int cases = 0;
  int first = 0;
  int fields[7];
  int expected[$][3];
  bit resv_set[8];
  if (!$value$plusargs("CASES=%s", path)) path = "dv/tests/cases/decisions.tsv";
  if (!need_cells(1024)) return;
  file = $fopen(path, "r");
  check(file != 0, $sformatf("cases: cannot open %s", path));
  if (file == 0) return;
  while ($fgets(line, file) != 0) begin
    number++;
    if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
    keyword = "";
    void'($sscanf(line, "%s", keyword));
    case (keyword)
      "case": begin
        void'($sscanf(line, "%s %s", keyword, name));
        $display("[%0d] case %s", cycle, name);
        expected.delete();
        for (int c = 0; c < 8; c++) resv_set[c] = 0;
      end
      "fill": begin
        check($sscanf(line, "%s %d %d %d %d", keyword, fields[0], fields[1], fields[2], fields[3])
              == 5, $sformatf("%s line %0d: want port, class, cells, packet cells", path, number));
        fill_queue(fields[0], fields[1], fields[2], fields[3]);
      end
      "resv": begin
        check($sscanf(line, "%s %d %d", keyword, fields[0], fields[1]) == 3, $sformatf(
              "%s line %0d: want class and cells", path, number));
        apb_write(REG_RESV + 4 * fields[0], fields[1], 0);
        resv_set[fields[0]] = 1;
        wait_cycles(8);
      end
      "arrive": begin
        check($sscanf(line, "%s %d %d %d %d %s %d %d", keyword, fields[0], fields[1], fields[2],
                      fields[3], code_name, fields[4], fields[5]) == 8, $sformatf(
              "%s line %0d: want pipe, port, class, length, code and victim", path, number));
        check(code_of(code_name) >= 0, $sformatf("%s line %0d: unknown code %s", path, number,
                                                 code_name));
        if (expected.size() == 0) begin
          settle();
          check(free_cell_count() == 0, $sformatf("case %s: %0d cells free before the arrivals",
                                                  name, free_cell_count()));
        end
        check(fields[0] == expected.size(), $sformatf(
              "%s line %0d: arrivals go to pipes 0 to 3 in order", path, number));
        send(fields[0], fields[1], fields[2], fields[3]);
        expected.push_back('{code_of(code_name), fields[4], fields[5]});
      end
      "send": begin
        first = next_packet_id;
        wait_ingress_idle();
        settle();
        check(same_cycle(first, expected.size()), $sformatf(
              "case %s: arrivals in several cycles", name));
        foreach (expected[k]) begin
          check(packets[first+k].code == expected[k][0], $sformatf(
                "case %s arrival %0d: code %0d, expected %0d", name, k, packets[first+k].code,
                expected[k][0]));
          if (expected[k][0] == ADMIT_PUSHOUT) expect_verdict(first + k, ADMIT_PUSHOUT,
                                                               expected[k][1], expected[k][2]);
        end
        expected.delete();
      end
      "end": begin
        for (int c = 0; c < 8; c++) if (resv_set[c]) apb_write(REG_RESV + 4 * c, 0, 0);
        drain();
        check_all_free($sformatf("case %s", name));
        cases++;
      end
      default: check(0, $sformatf("%s line %0d: unknown keyword '%s'", path, number, keyword));
    endcase
  end
  $fclose(file);
  $display("[%0d] %0d cases from %s", cycle, cases, path);
  check(cases > 0, $sformatf("cases: none in %s", path));
endtask

// a reservation or alpha write counts from the decisions two cycles after its
// access, and the held-back total follows RESV_LAG cycles later still
task automatic test_config_timing();
  bit seen_old = 0;
  bit seen_new = 0;
  if (!need_cells(1024)) return;
  for (int offset = -3; offset <= 10; offset++) begin
    int id;
    int decision;
    int delay;
    bit new_value;
    if (PUSHOUT != 0) fill_queue(1, 0, NUM_CELLS - 64, MAX_CELLS);
    else fill_queue(2, 4, 100, 50);
    settle();
    id = next_packet_id;
    if (offset < 0) begin
      send(0, 5, 3, 8 * 128);
      wait_cycles(-offset);
    end
    fork
      if (PUSHOUT != 0) apb_write(REG_RESV, 64, 0);
      else apb_write(REG_ALPHA + 4 * 4, 'hC, 0);
    join_none
    if (offset >= 0) begin
      wait_cycles(offset);
      if (PUSHOUT != 0) send(0, 5, 3, 8 * 128);
      else send(0, 2, 4, 8 * 128);
    end
    wait_ingress_idle();
    settle();
    decision = packets[id].handshake_cycle + 2;
    delay = (PUSHOUT != 0) ? CONFIG_DELAY + RESV_LAG : CONFIG_DELAY;
    new_value = decision >= last_config_write + delay;
    $display("[%0d] config offset %0d: write in cycle %0d, decision in %0d, code %0d", cycle,
             offset, last_config_write, decision, packets[id].code);
    if (new_value) seen_new = 1;
    else seen_old = 1;

    // the reservations of the seven empty class 0 queues hide the 64 free cells
    if (PUSHOUT != 0) begin
      if (new_value) expect_verdict(id, ADMIT_PUSHOUT, 1, 0);
      else expect_verdict(id, ADMIT, 0, 0);
      apb_write(REG_RESV, 0, 0);
    end else begin
      // alpha 1/16 of 924 free cells is 57, below the 108 the queue would hold
      if (new_value) expect_verdict(id, DROP_THRESHOLD, 0, 0);
      else expect_verdict(id, ADMIT, 0, 0);
      apb_write(REG_ALPHA + 4 * 4, 0, 0);
    end
    drain();
    check_all_free($sformatf("config offset %0d", offset));
  end
  check(seen_old && seen_new, $sformatf("config timing: old value seen %0b, new value seen %0b",
                                        seen_old, seen_new));
endtask
