// model counters of the inversions and the deviations by kind
localparam int COUNT_SURPLUS_EVICTIONS = 21;
localparam int COUNT_DEVIATING_DROPS = 22;
localparam int COUNT_VICTIM_DEVIATIONS = 24;
localparam int COUNT_CLAIMED_PACKETS = 25;

// packet lengths and classes of the stress mix, in equal shares
localparam int STRESS_LENGTHS[5] = '{64, 129, 576, 1500, 9216};
localparam int STRESS_CLASSES[3] = '{0, 3, 7};
localparam int STRESS_PHASES = 4;

// model counters at the start of a measured window
typedef struct {
  int verdicts;
  int pushouts;
  int inverted;
  int claimed;
  int victim;
  int surplus;
  int drops;
  int policy_drops;
  int beyond;
} policy_counts_t;

function automatic policy_counts_t policy_counts();
  policy_counts_t counts;
  counts.verdicts = sbm_model_count(COUNT_VERDICTS);
  counts.pushouts = sbm_model_count(COUNT_PUSHOUT_VERDICTS);
  counts.inverted = sbm_model_count(COUNT_INVERSIONS);
  counts.claimed = sbm_model_count(COUNT_CLAIMED_PACKETS);
  counts.victim = sbm_model_count(COUNT_VICTIM_DEVIATIONS);
  counts.surplus = sbm_model_count(COUNT_SURPLUS_EVICTIONS);
  counts.drops = sbm_model_count(COUNT_DEVIATING_DROPS);
  counts.policy_drops = sbm_model_count(COUNT_POLICY_DROPS);
  counts.beyond = sbm_model_count(COUNT_BEYOND_DECISIONS);
  return counts;
endfunction

function automatic policy_counts_t policy_since(policy_counts_t baseline);
  policy_counts_t now = policy_counts();
  now.verdicts -= baseline.verdicts;
  now.pushouts -= baseline.pushouts;
  now.inverted -= baseline.inverted;
  now.claimed -= baseline.claimed;
  now.victim -= baseline.victim;
  now.surplus -= baseline.surplus;
  now.drops -= baseline.drops;
  now.policy_drops -= baseline.policy_drops;
  now.beyond -= baseline.beyond;
  return now;
endfunction

function automatic void policy_inversion_line(string name, policy_counts_t counts);
  $display("RATIO %s_inversions %0.4f %% of %0d push-outs: %0d of %0d evicted packets not evicted by exact LQD",
           name, target_percent(counts.inverted, counts.pushouts), counts.pushouts,
           counts.inverted, counts.claimed);
  $display("RATIO %s_deviations victim %0d (%0.4f %%), surplus eviction %0d (%0.4f %%), deviating drop %0d (%0.4f %%) of push-outs, %0d policy drops, %0d beyond-window decisions",
           name, counts.victim, target_percent(counts.victim, counts.pushouts), counts.surplus,
           target_percent(counts.surplus, counts.pushouts), counts.drops,
           target_percent(counts.drops, counts.pushouts), counts.policy_drops, counts.beyond);
endfunction

// ingress ready over a window of cycles
bit policy_watch = 0;
int policy_cycles = 0;
int policy_ready = 0;

always @(posedge clk) begin
  if (rst_n && policy_watch) begin
    policy_cycles++;
    if (s_desc_ready[0]) policy_ready++;
  end
end

// the victim port of the exact policy, ties to the lower index
function automatic int policy_victim(int plen[NUM_PORTS], int port, int cells);
  int victim = 0;
  int best = -1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    int len = plen[p] + ((p == port) ? cells : 0);
    if (len > best) begin
      best = len;
      victim = p;
    end
  end
  return victim;
endfunction

function automatic int policy_ties(int plen[NUM_PORTS], int port, int cells);
  int best = plen[policy_victim(plen, port, cells)] +
      ((policy_victim(plen, port, cells) == port) ? cells : 0);
  int count = 0;
  for (int p = 0; p < NUM_PORTS; p++) if (plen[p] + ((p == port) ? cells : 0) == best) count++;
  return count;
endfunction

// dr-16: ports 0 and 1 tie as the longest and four class 7 arrivals a cycle go to ports 2 to 7
task automatic test_dr16_tied(int length);
  string name = $sformatf("dr16_tied_%0d", length);
  int cells = (length + 127) / 128;
  int rounds = target_plusarg("POLICY_ROUNDS", 48);
  int plen[NUM_PORTS];
  int taken[2] = '{0, 0};
  int first;
  int last;
  int matched = 0;
  int alternations = 0;
  int previous = -1;
  int span;
  int rest;
  policy_counts_t baseline;
  policy_counts_t counts;
  if (!need_cells(1024)) return;

  // every class of ports 0 and 1 holds 32 packets of the arrival's size, all of them tracked,
  // so the window never limits an offer
  for (int port = 0; port < 2; port++)
    for (int c = 0; c < 8; c++) fill_queue(port, c, 32 * cells, cells);
  rest = NUM_CELLS - 2 * 8 * 32 * cells;
  for (int port = 2; port < NUM_PORTS; port++)
    if (rest > 0) fill_queue(port, 0, rest / 6 + ((port - 2 < rest % 6) ? 1 : 0), 8);
  settle();
  check(free_cell_count() == 0, $sformatf("%s: %0d cells left free", name, free_cell_count()));
  for (int p = 0; p < NUM_PORTS; p++) plen[p] = sbm_model_port_len(p);
  check(plen[0] == plen[1] && plen[0] > plen[2], $sformatf(
        "%s: ports 0 and 1 hold %0d and %0d cells, port 2 %0d", name, plen[0], plen[1], plen[2]));

  baseline = policy_counts();
  first = next_packet_id;
  last = first + 4 * rounds - 1;
  for (int r = 0; r < rounds; r++)
    for (int p = 0; p < NUM_PIPES; p++) send(p, 2 + (4 * r + p) % 6, 7, length);
  wait_handshake_of(first);
  policy_cycles = 0;
  policy_ready = 0;
  policy_watch = 1;
  wait_handshake_of(last);
  policy_watch = 0;
  wait_ingress_idle();
  settle();
  counts = policy_since(baseline);
  span = packets[last].handshake_cycle - packets[first].handshake_cycle + 1;

  // packet ids follow decision order, and every arrival names one packet of the victim
  for (int id = first; id <= last; id++) begin
    sbm_packet pkt = packets[id];
    int victim = policy_victim(plen, pkt.port, cells);
    int cls = (victim < 2) ? taken[victim] / 32 : -1;
    check(victim < 2, $sformatf("%s: set-up lost, port %0d is the longest for packet %0d", name,
                                victim, id));
    if (victim >= 2) break;
    check(pkt.code == ADMIT_PUSHOUT && pkt.victim_port == victim && pkt.victim_class == cls,
          $sformatf("%s: packet %0d (decision %0d): code %0d victim %0d/%0d, expected push-out %0d/%0d",
                    name, id, id - first, pkt.code, pkt.victim_port, pkt.victim_class, victim,
                    cls));
    if (pkt.code == ADMIT_PUSHOUT && pkt.victim_port == victim && pkt.victim_class == cls)
      matched++;
    if (previous >= 0 && victim != previous) alternations++;
    previous = victim;
    plen[victim] -= cells;
    plen[pkt.port] += cells;
    taken[victim]++;
  end
  check(counts.victim == 0, $sformatf("%s: %0d push-outs differ from the exact victim", name,
                                      counts.victim));
  check(counts.pushouts == 4 * rounds, $sformatf("%s: model counts %0d push-outs of %0d arrivals",
                                                 name, counts.pushouts, 4 * rounds));
  $display("%s: %0d of %0d push-outs name the exact victim, the victim port changed %0d times",
           name, matched, 4 * rounds, alternations);
  $display("RATIO %s_decisions_per_cycle %0.4f, %0d verdicts in %0d cycles of arrivals", name,
           real'(4 * rounds) / span, 4 * rounds, span);
  $display("RATIO %s_ingress_ready %0.2f %% of %0d cycles", name,
           target_percent(policy_ready, policy_cycles), policy_cycles);
  policy_inversion_line(name, counts);
endtask

// four arrivals of one cycle to the longest port, each taking from the classes below its own
task automatic test_four_longest_pushout();
  int first;
  int classes[4] = '{7, 5, 3, 2};
  int victim_classes[4] = '{0, 0, 1, 1};
  policy_counts_t baseline;
  policy_counts_t counts;
  if (!need_cells(1024)) return;
  fill_queue(6, 0, 30, 10);
  fill_queue(6, 1, 300, 10);
  fill_queue(6, 2, 200, 20);
  fill_queue(2, 0, NUM_CELLS - 530, 72);
  settle();
  check(free_cell_count() == 0, $sformatf("four longest: %0d cells left free",
                                          free_cell_count()));

  baseline = policy_counts();
  first = next_packet_id;
  for (int p = 0; p < NUM_PIPES; p++) send(p, 6, classes[p], 20 * 128);
  wait_ingress_idle();
  lane_wait_evictions("four longest");
  counts = policy_since(baseline);
  check(same_cycle(first, 4), "four longest: the arrivals were not handshaken in one cycle");
  for (int k = 0; k < 4; k++) expect_verdict(first + k, ADMIT_PUSHOUT, 6, victim_classes[k]);
  check(evicted_cells_of_queue[48] == 30 && evicted_cells_of_queue[49] == 50, $sformatf(
        "four longest: %0d and %0d cells evicted from classes 0 and 1, expected 30 and 50",
        evicted_cells_of_queue[48], evicted_cells_of_queue[49]));
  check(counts.pushouts == 4 && counts.victim == 0, $sformatf(
        "four longest: %0d push-outs, %0d with another victim than the exact policy's",
        counts.pushouts, counts.victim));
  $display("four longest: %0d push-outs in cycle %0d, victim classes %0d %0d %0d %0d",
           counts.pushouts, packets[first].handshake_cycle + 2, packets[first].victim_class,
           packets[first+1].victim_class, packets[first+2].victim_class,
           packets[first+3].victim_class);
  policy_inversion_line("four_longest_pushout", counts);
endtask

// Ports 0 to 6 hold equal lengths. The arrivals' own port is shorter, because an arrival
// counts itself on its own port and so always names it when all eight are equal.
task automatic test_equal_ports_pushout();
  int rounds[2][2] = '{'{7, 16}, '{0, 8}};
  int plen[NUM_PORTS];
  int ties = 0;
  int matched = 0;
  policy_counts_t baseline;
  policy_counts_t counts;
  if (!need_cells(1024)) return;
  for (int p = 0; p < 7; p++) fill_queue(p, 0, 136, 8);
  fill_queue(7, 0, NUM_CELLS - 7 * 136, 8);
  settle();
  check(free_cell_count() == 0, $sformatf("equal ports: %0d cells left free",
                                          free_cell_count()));
  for (int p = 0; p < NUM_PORTS; p++) plen[p] = sbm_model_port_len(p);
  baseline = policy_counts();

  foreach (rounds[r]) begin
    int port = rounds[r][0];
    int cells = rounds[r][1];
    int first = next_packet_id;
    string victims = "";
    for (int p = 0; p < NUM_PIPES; p++) send(p, port, 7, cells * 128);
    wait_ingress_idle();
    settle();
    check(same_cycle(first, 4), $sformatf("equal ports round %0d: arrivals in several cycles", r));

    // victims hold 8-cell packets, so a claim leaves no surplus
    for (int k = 0; k < 4; k++) begin
      int victim = policy_victim(plen, port, cells);
      if (policy_ties(plen, port, cells) > 1) ties++;
      expect_verdict(first + k, ADMIT_PUSHOUT, victim, 0);
      if (packets[first+k].code == ADMIT_PUSHOUT && packets[first+k].victim_port == victim)
        matched++;
      victims = {victims, $sformatf(" %0d", packets[first+k].victim_port)};
      plen[victim] -= cells;
      plen[port] += cells;
    end
    $display("equal ports round %0d: four %0d-cell arrivals to port %0d, victims%s", r, cells,
             port, victims);
  end
  for (int p = 0; p < NUM_PORTS; p++)
    check(sbm_model_port_len(p) == plen[p], $sformatf(
          "equal ports: model holds %0d cells on port %0d, expected %0d", sbm_model_port_len(p), p,
          plen[p]));
  counts = policy_since(baseline);
  check(ties >= 6, $sformatf("equal ports: only %0d decisions met a tie", ties));
  check(counts.victim == 0, $sformatf("equal ports: %0d push-outs differ from the exact victim",
                                      counts.victim));
  $display("equal ports: %0d of 8 push-outs as expected, %0d of them decided on a tie", matched,
           ties);
  policy_inversion_line("equal_ports_pushout", counts);
endtask

// a 72-cell arrival takes one-cell packets from the two lowest classes of the victim port
task automatic test_jumbo_one_cell_victims();
  int id;
  policy_counts_t baseline;
  policy_counts_t counts;
  if (!need_cells(1024)) return;
  fill_queue(3, 0, 40, 1);
  fill_queue(3, 1, 60, 1);
  fill_queue(3, 2, 648, 72);
  fill_queue(0, 0, NUM_CELLS - 748, 72);
  settle();
  check(free_cell_count() == 0, $sformatf("jumbo one-cell: %0d cells left free",
                                          free_cell_count()));
  baseline = policy_counts();
  send_and_wait(0, 5, 7, MAX_LENGTH, id);
  lane_wait_evictions("jumbo one-cell");
  counts = policy_since(baseline);
  expect_verdict(id, ADMIT_PUSHOUT, 3, 0);
  check(evicted_cells_of_queue[24] == 40 && evicted_cells_of_queue[25] == 32 &&
        evicted_cells_of_queue[26] == 0, $sformatf(
        "jumbo one-cell: evicted cells per class %0d/%0d/%0d, expected 40/32/0",
        evicted_cells_of_queue[24], evicted_cells_of_queue[25], evicted_cells_of_queue[26]));
  check(counts.victim == 0, "jumbo one-cell: the push-out differs from the exact victim");
  $display("jumbo one-cell: %0d one-cell packets evicted from classes 0 and 1, %0d beyond-window decision",
           evicted_cells_of_queue[24] + evicted_cells_of_queue[25], counts.beyond);
  policy_inversion_line("jumbo_one_cell_victims", counts);
endtask

// dr-17: eight one-cell packets are the whole window of queue 8, above P, S and H and older
// packets that have left the tracked list
task automatic dr17_case(int older);
  string name = $sformatf("dr-17 with %0d older cells", older);
  int others = 94;
  int h_id;
  int s_id;
  int p_id;
  int jumbo;
  int late_drop;
  int late_pushout;
  int head_id;
  int response;
  int second;
  int request;
  int start;
  int second_start;
  policy_counts_t baseline;
  policy_counts_t counts;

  // queue 8 from its head: the older packets, H, S, P, then 32 one-cell packets
  if (older > 0) fill_queue(1, 0, older, 16);
  send_and_wait(0, 1, 0, 5 * 128, h_id);
  send_and_wait(0, 1, 0, 72 * 128, s_id);
  send_and_wait(0, 1, 0, 54 * 128, p_id);
  fill_queue(1, 0, 32, 1);
  fill_queue(1, 1, 40, 8);
  fill_queue(1, 2, NUM_CELLS - 7 * others - older - 203, 8);
  for (int port = 0; port < NUM_PORTS; port++) if (port != 1) fill_queue(port, 0, others, 8);
  settle();
  check(free_cell_count() == 0, $sformatf("%s: %0d cells left free", name, free_cell_count()));

  // 24 one-cell claims pop the newest tracked entries, leaving eight
  for (int k = 0; k < 24; k++) send(k % NUM_PIPES, 2 + k % 6, 7, 64);
  wait_ingress_idle();
  lane_wait_evictions("dr-17 set-up");
  check(sbm_model_queue_tracked(8) == 8 && sbm_model_queue_window(8) == 8, $sformatf(
        "%s: queue 8 tracks %0d packets with a window of %0d, expected 8 and 8", name,
        sbm_model_queue_tracked(8), sbm_model_queue_window(8)));
  check(sbm_model_queue_elig(8) == 8 + 54 + 72 + 5 + older, $sformatf(
        "%s: queue 8 holds %0d eligible cells, expected %0d", name, sbm_model_queue_elig(8),
        8 + 54 + 72 + 5 + older));

  // the jumbo names the window and takes 64 cells beyond it, P and 10 cells of S
  head_id = queue_list[8][0].id;
  baseline = policy_counts();
  jumbo = next_packet_id;
  send(0, 2, 7, MAX_LENGTH);
  wait_handshake_of(jumbo);
  late_drop = next_packet_id;
  late_pushout = late_drop + 1;
  directed_deq[1].push_back(0);
  send(1, 1, 0, 40 * 128);
  send(2, 3, 7, 16 * 128);
  wait_port_idle(1);
  request = deq_request_cycle[1];
  start = deq_start_cycle[1];
  response = deq_first_id[1];
  directed_deq[1].push_back(0);
  wait_port_idle(1);
  second = deq_first_id[1];
  second_start = deq_start_cycle[1];
  wait_ingress_idle();
  lane_wait_evictions("dr-17");
  counts = policy_since(baseline);

  $display("%s: jumbo decided in %0d: code %0d victim %0d/%0d", name,
           packets[jumbo].handshake_cycle + 2, packets[jumbo].code, packets[jumbo].victim_port,
           packets[jumbo].victim_class);
  $display("%s: class 0 arrival to port 1 decided in %0d: code %0d", name,
           packets[late_drop].handshake_cycle + 2, packets[late_drop].code);
  $display("%s: class 7 arrival to port 3 decided in %0d: code %0d victim %0d/%0d", name,
           packets[late_pushout].handshake_cycle + 2, packets[late_pushout].code,
           packets[late_pushout].victim_port, packets[late_pushout].victim_class);
  $display("%s: start on queue 8 requested in %0d, granted in %0d, returned packet %0d (%0d cells), the head is %0d (H is %0d), the next start granted in %0d returned %0d",
           name, request, start, response, (response > 0) ? packets[response].cells : 0, head_id,
           h_id, second_start, second);
  expect_verdict(jumbo, ADMIT_PUSHOUT, 1, 0);
  expect_state(p_id, PKT_EVICTED, "dr-17 P");
  expect_state(s_id, PKT_EVICTED, "dr-17 S");
  check(packets[late_drop].handshake_cycle <= packets[jumbo].handshake_cycle + 4,
        "dr-17: the later arrivals came too late to meet the region");

  // S's 62 cells are not free before its report. The class 0 arrival to port 1 has no lower
  // class to take, and class 0 of port 1 still offers its cells to the class 7 arrival, beyond
  // the window again.
  expect_verdict(late_drop, DROP_POLICY, 0, 0);
  expect_verdict(late_pushout, ADMIT_PUSHOUT, 1, 0);
  check(response == head_id, $sformatf("%s: the start returned packet %0d, expected %0d", name,
                                      response, head_id));
  if (older == 0)
    check(second == -1, $sformatf("%s: the start after H returned packet %0d, expected empty",
                                  name, second));
  check(counts.beyond == 2 && counts.victim == 0 && counts.surplus == 1 && counts.drops == 1,
        $sformatf("%s: beyond-window %0d, victim %0d, surplus eviction %0d, deviating drop %0d, expected 2, 0, 1 and 1",
                  name, counts.beyond, counts.victim, counts.surplus, counts.drops));
  policy_inversion_line($sformatf("dr17_straddler_older_%0d", older), counts);
endtask

task automatic test_dr17_straddler();
  if (!need_cells(1024)) return;
  dr17_case(160);
  drain();
  check_all_free("dr-17");
  dr17_case(0);
endtask

// stress mix: descriptor and dequeue sources
bit stress_source = 0;
int stress_phase = 0;
int stress_deq_load = 1;
int stress_victims[STRESS_PHASES][NUM_PORTS];

// In phase 1 a descriptor goes to the shorter of ports 0 and 1 only while that one is not
// clearly the longest, so the pair stays tied at the top and the other six feed on it.
function automatic int stress_pair_port();
  int top = 0;
  int shorter = (sbm_model_port_len(1) < sbm_model_port_len(0)) ? 1 : 0;
  for (int p = 2; p < NUM_PORTS; p++) if (sbm_model_port_len(p) > top) top = sbm_model_port_len(p);
  if (sbm_model_port_len(shorter) < top + 2 * MAX_CELLS) return shorter;
  return 2 + $urandom_range(5);
endfunction

function automatic int stress_port();
  case (stress_phase)
    1: return stress_pair_port();
    2: return ($urandom_range(1) == 0) ? 0 : 1 + $urandom_range(6);
    3: begin
      port_mode = 2;
      return draw_port();
    end
    default: return $urandom_range(NUM_PORTS - 1);
  endcase
endfunction

always @(posedge clk) begin
  if (rst_n && stress_source) begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (directed_desc[p].size() < 2) begin
        descriptor_t d;
        d.port = stress_port();
        d.cls = STRESS_CLASSES[$urandom_range(2)];
        d.length = STRESS_LENGTHS[$urandom_range(4)];
        directed_desc[p].push_back(d);
      end
    end

    // strict priority, and ports 0 and 1 are not served in phase 1
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (stress_phase == 1 && j < 2) continue;
      if (!deq_busy[j] && !s_deq_valid[j] && directed_deq[j].size() == 0 &&
          $urandom_range(99) < stress_deq_load) begin
        for (int c = 7; c >= 0; c--) begin
          if (queue_list[j*8+c].size() != 0) begin
            directed_deq[j].push_back(c);
            break;
          end
        end
      end
    end

    for (int p = 0; p < NUM_PIPES; p++)
      if (target_measure && m_verdict_valid[p] && m_verdict_code[p*3+:3] == ADMIT_PUSHOUT)
        stress_victims[stress_phase][m_verdict_victim_port[p*3+:3]]++;
  end
end

// priority inversions in the three-class stress mix, the buffer full throughout
task automatic test_target_stress_mix();
  int cycles = target_plusarg("TARGET_CYCLES", 40000);
  string phase_names[STRESS_PHASES] = '{"equal", "tied_pair", "half_port0", "zipf"};
  int arrivals = 0;
  int full = 0;
  int pushouts = 0;
  longint ready = 0;
  longint window = 0;
  int fill_start;
  policy_counts_t baseline;
  policy_counts_t counts;
  real rate;
  string reason = "";
  if (!need_cells(1024)) return;
  stress_deq_load = target_plusarg("STRESS_DEQ_LOAD", 1);

  // fill at full load, not measured
  fill_start = cycle;
  stress_phase = 0;
  stress_source = 1;
  while (sbm_model_free() >= MAX_CELLS) @(posedge clk);
  $display("[%0d] stress mix: buffer filled in %0d cycles", cycle, cycle - fill_start);
  baseline = policy_counts();

  for (int phase = 0; phase < STRESS_PHASES; phase++) begin
    policy_counts_t phase_baseline = policy_counts();
    policy_counts_t phase_counts;
    string victims = "";
    stress_phase = phase;
    for (int j = 0; j < NUM_PORTS; j++) stress_victims[phase][j] = 0;
    target_clear();
    target_measure = 1;
    wait_cycles(cycles / STRESS_PHASES);
    target_measure = 0;
    phase_counts = policy_since(phase_baseline);
    for (int j = 0; j < NUM_PORTS; j++)
      victims = {victims, $sformatf(" %0.1f", target_percent(stress_victims[phase][j],
                                                              target_pushouts))};
    $display("WINDOW stress_%s %0d cycles, %0d arrivals, %0.2f %% of them met a full buffer, %0.2f %% pushed out, %0.2f %% dropped, ready %0.2f %%, %0.4f decisions per cycle",
             phase_names[phase], target_window_cycles, target_arrivals,
             target_percent(target_full_arrivals, target_arrivals),
             target_percent(target_pushouts, target_arrivals),
             target_percent(target_policy_drops, target_arrivals),
             target_percent(target_ready_cycles, target_window_cycles),
             (target_window_cycles == 0) ? 0.0 : real'(target_arrivals) / target_window_cycles);
    $display("stress_%s: victim ports 0 to 7 in %% of push-outs:%s", phase_names[phase],
             victims);
    policy_inversion_line($sformatf("stress_%s", phase_names[phase]), phase_counts);
    arrivals += target_arrivals;
    full += target_full_arrivals;
    pushouts += target_pushouts;
    ready += target_ready_cycles;
    window += target_window_cycles;
  end
  stress_source = 0;
  stress_phase = 0;
  port_mode = 0;
  wait_ingress_idle();
  settle();
  counts = policy_since(baseline);

  rate = target_percent(counts.inverted, counts.pushouts);
  $display("WINDOW stress_mix %0d cycles, %0d arrivals, %0.2f %% of them met a full buffer, ready %0.2f %%",
           window, arrivals, target_percent(full, arrivals), target_percent(ready, window));
  $display("RATIO stress_mix_decisions_per_cycle %0.4f, %0d verdicts in %0d measured cycles",
           (window == 0) ? 0.0 : real'(arrivals) / window, arrivals, window);
  policy_inversion_line("stress_mix", counts);
  if (arrivals == 0 || counts.pushouts == 0) reason = "no push-out in the window";
  else if (2 * full <= arrivals)
    reason = $sformatf("only %0.2f %% of arrivals met a full buffer, most must",
                       target_percent(full, arrivals));
  else if (pushouts > counts.pushouts)
    reason = $sformatf("%0d push-outs seen at the ports, the model counted %0d", pushouts,
                       counts.pushouts);
  target_line("stress_inversions", rate, "% of push-outs", INVERSION_LIMIT,
              rate <= INVERSION_LIMIT, reason);
  check(reason != "" || rate <= INVERSION_LIMIT, $sformatf(
        "stress_mix: priority inversions %0.4f %% of push-outs (%0d of %0d), limit %0.1f %%", rate,
        counts.inverted, counts.pushouts, INVERSION_LIMIT));
  target_latency_line();
endtask

// Queue 0 holds 200 one-cell packets, with 20 more in queue 1 for the higher variant, and a
// class 7 reservation hides every free cell from the other classes. A 20-cell arrival to port 1
// names the window of queue 0 and claims 4 cells beyond it, and a one-cell arrival to port 1
// follows in the same cycle or some cycles later. Its victim port is still port 0, whose class 0
// holds 180 eligible cells, so it must push out one more packet of queue 0.
task automatic test_offer_after_beyond(int delay, bit higher);
  string name = higher ? "offer_after_beyond_higher" : $sformatf("offer_after_beyond_%0d", delay);
  int first;
  int second;
  int gap;
  int evicted;
  if (!need_cells(1024)) return;
  fill_queue(0, 0, 200, 1);
  if (higher) fill_queue(0, 1, 20, 1);
  settle();
  apb_write(REG_RESV + 4 * 7, NUM_CELLS / 8, 0);
  wait_cycles(8);
  check(sbm_model_queue_elig(0) == 200 && sbm_model_queue_window(0) == 16, $sformatf(
        "%s: queue 0 holds %0d eligible cells with a window of %0d, expected 200 and 16", name,
        sbm_model_queue_elig(0), sbm_model_queue_window(0)));

  first = next_packet_id;
  second = first + 1;
  send(0, 1, 0, 20 * 128);
  wait_cycles(delay);
  send(1, 1, 0, 128);
  wait_ingress_idle();
  lane_wait_evictions(name);
  settle();
  gap = packets[second].handshake_cycle - packets[first].handshake_cycle;
  evicted = evicted_cells_of_queue[0];
  $display("%s: first arrival decided in %0d: code %0d victim %0d/%0d", name,
           packets[first].handshake_cycle + 2, packets[first].code, packets[first].victim_port,
           packets[first].victim_class);
  $display("%s: second arrival decided in %0d: code %0d victim %0d/%0d, %0d cells of queue 0 and %0d of queue 1 evicted",
           name, packets[second].handshake_cycle + 2, packets[second].code,
           packets[second].victim_port, packets[second].victim_class, evicted,
           evicted_cells_of_queue[1]);
  check(gap == delay, $sformatf("%s: the arrivals came %0d cycles apart, expected %0d", name, gap,
                                delay));
  check(packets[first].code == ADMIT_PUSHOUT && packets[first].victim_port == 0 &&
        packets[first].victim_class == 0, $sformatf(
        "%s: first arrival code %0d victim %0d/%0d, expected push-out 0/0", name,
        packets[first].code, packets[first].victim_port, packets[first].victim_class));
  check(packets[second].code == ADMIT_PUSHOUT && packets[second].victim_port == 0 &&
        packets[second].victim_class == 0, $sformatf(
        "%s: second arrival code %0d victim %0d/%0d, expected push-out 0/0", name,
        packets[second].code, packets[second].victim_port, packets[second].victim_class));
  check(evicted == 21 && evicted_cells_of_queue[1] == 0, $sformatf(
        "%s: %0d cells of queue 0 and %0d of queue 1 evicted, expected 21 and 0", name, evicted,
        evicted_cells_of_queue[1]));
  apb_write(REG_RESV + 4 * 7, 0, 0);
endtask

function automatic bit is_policy_test(string name);
  case (name)
    "dr16_tied_64", "dr16_tied_129", "four_longest_pushout", "equal_ports_pushout",
        "jumbo_one_cell_victims", "dr17_straddler", "target_stress_mix", "offer_after_beyond_0",
        "offer_after_beyond_1", "offer_after_beyond_2", "offer_after_beyond_3",
        "offer_after_beyond_higher":
    return 1;
    default: return 0;
  endcase
endfunction

task automatic run_policy_test(string name);
  $display("[%0d] test %s, NUM_CELLS %0d, READ_LATENCY %0d, PUSHOUT %0d", cycle, name, NUM_CELLS,
           READ_LATENCY, PUSHOUT);
  case (name)
    "dr16_tied_64": test_dr16_tied(64);
    "dr16_tied_129": test_dr16_tied(129);
    "four_longest_pushout": test_four_longest_pushout();
    "equal_ports_pushout": test_equal_ports_pushout();
    "jumbo_one_cell_victims": test_jumbo_one_cell_victims();
    "dr17_straddler": test_dr17_straddler();
    "target_stress_mix": test_target_stress_mix();
    "offer_after_beyond_0": test_offer_after_beyond(0, 0);
    "offer_after_beyond_1": test_offer_after_beyond(1, 0);
    "offer_after_beyond_2": test_offer_after_beyond(2, 0);
    "offer_after_beyond_3": test_offer_after_beyond(3, 0);
    "offer_after_beyond_higher": test_offer_after_beyond(0, 1);
    default: check(0, $sformatf("unknown test %s", name));
  endcase
  finish_test();
endtask
