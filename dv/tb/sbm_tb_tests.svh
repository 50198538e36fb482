// directed scenarios assume a buffer of at least 1024 cells
function automatic bit need_cells(int cells);
  check(NUM_CELLS >= cells, $sformatf("test %s needs NUM_CELLS >= %0d", test_name, cells));
  return NUM_CELLS >= cells;
endfunction

function automatic void expect_verdict(int packet_id, int code, int victim_port, int victim_class);
  sbm_packet pkt = packets[packet_id];
  check(pkt.code == code, $sformatf("packet %0d: code %0d, expected %0d", packet_id, pkt.code,
                                    code));
  if (code == ADMIT_PUSHOUT)
    check(pkt.victim_port == victim_port && pkt.victim_class == victim_class, $sformatf(
          "packet %0d: victim %0d/%0d, expected %0d/%0d", packet_id, pkt.victim_port,
          pkt.victim_class, victim_port, victim_class));
endfunction

// one descriptor on a pipe, returns its packet id once handshaken
task automatic send_and_wait(int pipe, int port, int cls, int length, output int packet_id);
  send(pipe, port, cls, length);
  @(posedge clk);
  while (directed_desc[pipe].size() != 0 || !(s_desc_valid[pipe] && s_desc_ready[pipe]))
    @(posedge clk);
  wait_ingress_idle();
  packet_id = desc_packet_id[pipe];
endtask

task automatic test_smoke();
  int unsigned value;
  int ids[$];
  apb_read(REG_ID, value);
  check(value == ID_VALUE, $sformatf("ID reads 0x%08x", value));
  apb_read(REG_BUILD, value);
  check(value[0] == PUSHOUT[0] && value[12:8] == CELL_W && value[19:16] == READ_LATENCY,
        $sformatf("BUILD reads 0x%08x", value));
  apb_read(REG_STATUS, value);
  check(value[0] == 1'b1, "STATUS does not report initialization done");
  for (int k = 0; k < 16; k++) begin
    int length = (k % 4 == 0) ? 64 : (k % 4 == 1) ? 129 : (k % 4 == 2) ? MAX_LENGTH : 1 + k * 300;
    send(k % NUM_PIPES, k % NUM_PORTS, k / 2, length);
  end
  wait_ingress_idle();
  settle();
  foreach (packets[id]) check(packets[id].code == ADMIT, $sformatf("smoke packet %0d code %0d", id,
                                                                  packets[id].code));
  apb_read(REG_QUEUE_LEN + 4 * 0, value);
  check(value == queue_cells(0), $sformatf("QUEUE_LEN[0] reads %0d, expected %0d", value,
                                           queue_cells(0)));
  dequeue_one(3, 7);
  for (int j = 0; j < NUM_PORTS; j++)
    for (int c = 0; c < 8; c++) if (queue_list[j*8+c].size() != 0) dequeue_one(j, c);
endtask

task automatic test_random(int cycles);
  length_mode = 1;
  port_mode = 0;
  random_traffic(cycles / 4, 50, 90, 90, 60);
  port_mode = 2;
  length_mode = 0;
  random_traffic(cycles / 4, 80, 80, 70, 30);
  port_mode = 1;
  length_mode = 3;
  random_traffic(cycles / 4, 90, 95, 40, 0);
  length_mode = 2;
  fixed_length = MAX_LENGTH;
  for (int k = 0; k < 200 && pushout_verdicts < 50; k++) random_traffic(1000, 90, 95, 40, 0);
  port_mode = 0;
  malformed_percent = 2;
  random_traffic(cycles / 4, 70, 60, 60, 50);
  malformed_percent = 0;
  check(pushout_verdicts > 0 || PUSHOUT == 0, "random traffic never pushed out");
endtask

task automatic test_backpressure();
  length_mode = 1;
  random_traffic(6000, 70, 15, 15, 40);
  length_mode = 0;
  random_traffic(6000, 70, 50, 5, 60);
endtask

task automatic test_malformed();
  int unsigned value;
  int id;
  bit error;
  send_and_wait(0, 1, 1, 0, id);
  send_and_wait(1, 1, 1, MAX_LENGTH + 1, id);
  send_and_wait(2, 1, 1, 16383, id);
  send_and_wait(3, 1, 1, MAX_LENGTH, id);
  malformed_percent = 30;
  length_mode = 1;
  random_traffic(4000, 60, 80, 80, 50);
  malformed_percent = 0;
  wait_ingress_idle();
  wait_cycles(16);
  apb_read(REG_MALFORMED, value);
  check(value == malformed_sent, $sformatf("MALFORMED reads %0d, expected %0d", value,
                                           malformed_sent));
  apb_read(REG_ERR_STATUS, value);
  check(value[0] == 1'b1, "ERR_STATUS[0] not set after malformed descriptors");
  check(!irq, "irq high with no enable");
  apb_write(REG_IRQ_ENABLE, 1, 0);
  wait_cycles(2);
  check(irq, "irq low with malformed status enabled");
  apb_write(REG_ERR_STATUS, 1, 0);
  wait_cycles(2);
  check(!irq, "irq high after clearing ERR_STATUS");
  apb_write(REG_ID, 0, 1);
  apb_write('h7F0, 0, 1);
  apb_write(REG_RESV, NUM_CELLS / 8 + 1, 1);
  apb_write(REG_ALPHA, 5, 1);
  apb_read(REG_ERR_STATUS, value);
  check(value[2:1] == 2'b11, $sformatf("ERR_STATUS reads 0x%0x after refused writes", value));
  apb_write(REG_IRQ_ENABLE, 4, 0);
  wait_cycles(2);
  check(irq, "irq low with apb error enabled");
  apb_write(REG_ERR_STATUS, 7, 0);
  apb_write(REG_IRQ_ENABLE, 0, 0);
  wait_cycles(2);
  check(!irq, "irq high after clearing");
endtask

// dequeue request and claim meet a one-packet queue
task automatic test_pushout_dequeue_meeting();
  if (!need_cells(1024)) return;
  for (int offset = -6; offset <= 6; offset++) begin
    int id;
    int single;
    fill_queue(1, 0, 10, 10);
    single = next_packet_id - 1;
    fill_queue(1, 1, NUM_CELLS - 10, 72);
    settle();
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
    wait_ingress_idle();
    settle();
    expect_verdict(id, ADMIT_PUSHOUT, 1, packets[id].victim_class);
    check(packets[single].state == PKT_STARTED || packets[single].state == PKT_EVICTED,
          $sformatf("offset %0d: the single packet neither dequeued nor evicted", offset));
    check(packets[single].state != PKT_EVICTED || packets[id].victim_class == 0, $sformatf(
          "offset %0d: class 0 evicted but victim class %0d", offset, packets[id].victim_class));
    drain();
    check_all_free($sformatf("meeting offset %0d", offset));
  end
endtask

// a 72-cell arrival takes from two classes of the victim port
task automatic test_jumbo_two_classes();
  int id;
  if (!need_cells(1024)) return;
  fill_queue(3, 0, 40, 8);
  fill_queue(3, 1, 60, 10);
  fill_queue(3, 2, 648, 72);
  fill_queue(0, 0, NUM_CELLS - 748, 72);
  settle();
  send_and_wait(0, 5, 7, MAX_LENGTH, id);
  settle();
  expect_verdict(id, ADMIT_PUSHOUT, 3, 0);
  check(evicted_cells_of_queue[24] == 40 && evicted_cells_of_queue[25] == 40 &&
        evicted_cells_of_queue[26] == 0, $sformatf(
        "evicted cells per class %0d/%0d/%0d, expected 40/40/0", evicted_cells_of_queue[24],
        evicted_cells_of_queue[25], evicted_cells_of_queue[26]));
endtask

// four arrivals in one cycle to the longest port
task automatic test_four_arrivals();
  int first;
  if (!need_cells(1024)) return;
  fill_queue(6, 0, 300, 10);
  fill_queue(6, 1, 300, 10);
  fill_queue(2, 0, NUM_CELLS - 624, 72);
  settle();
  first = next_packet_id;
  send(0, 6, 7, 20 * 128);
  send(1, 6, 5, 20 * 128);
  send(2, 6, 3, 20 * 128);
  send(3, 6, 1, 20 * 128);
  wait_ingress_idle();
  settle();
  for (int k = 0; k < 4; k++)
    check(packets[first+k].handshake_cycle == packets[first].handshake_cycle,
          "four arrivals not handshaken in one cycle");
  expect_verdict(first, ADMIT, 0, 0);
  expect_verdict(first + 1, ADMIT_PUSHOUT, 6, 0);
  expect_verdict(first + 2, ADMIT_PUSHOUT, 6, 0);
  expect_verdict(first + 3, ADMIT_PUSHOUT, 6, 0);
endtask

// equal port lengths go to the lower port
task automatic test_equal_ports();
  int id;
  if (!need_cells(1024)) return;
  fill_queue(2, 0, 504, 72);
  fill_queue(5, 0, 504, 72);
  settle();
  send_and_wait(0, 0, 3, MAX_LENGTH, id);
  expect_verdict(id, ADMIT_PUSHOUT, 2, 0);
  send_and_wait(1, 0, 3, MAX_LENGTH, id);
  expect_verdict(id, ADMIT_PUSHOUT, 5, 0);
endtask

// the arrival's own port is the longest
task automatic test_own_port_longest();
  int id;
  if (!need_cells(1024)) return;
  fill_queue(4, 2, NUM_CELLS - 16, 72);
  settle();
  send_and_wait(0, 4, 5, MAX_LENGTH, id);
  expect_verdict(id, ADMIT_PUSHOUT, 4, 2);
  send_and_wait(1, 4, 2, MAX_LENGTH, id);
  expect_verdict(id, DROP_POLICY, 0, 0);
  send_and_wait(2, 4, 0, MAX_LENGTH, id);
  expect_verdict(id, DROP_POLICY, 0, 0);
  send_and_wait(3, 1, 0, MAX_LENGTH, id);
  expect_verdict(id, ADMIT_PUSHOUT, 4, 2);
endtask

// reset with a full buffer and evictions in flight
task automatic test_reset_full();
  for (int round = 0; round < 2; round++) begin
    int unsigned value;
    int events;
    int init_cycle;
    int resume;
    length_mode = 1;
    port_mode = 2;
    desc_random = 1;
    desc_load = 90;
    deq_random = 1;
    deq_load = 10;
    for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 70;
    while (evict_events < 20 * (round + 1) && cycle < cycle_limit) @(posedge clk);
    events = evict_events;
    while (evict_events == events && cycle < cycle_limit) @(posedge clk);
    check(evict_events > events, "reset_full: no eviction to reset into");
    desc_random = 0;
    deq_random = 0;
    rst_n <= 1'b0;
    @(posedge clk);
    forget_state();
    for (int p = 0; p < NUM_PIPES; p++) if (!s_desc_valid[p]) send(p, p, 7, 64);
    for (int j = 0; j < NUM_PORTS; j++) if (!s_deq_valid[j]) directed_deq[j].push_back(7);
    wait_cycles(3);
    forget_state();
    rst_n <= 1'b1;
    resume = cycle;
    begin
      bit error;
      apb_access(0, REG_ID, 0, value, error);
    end
    check(value == ID_VALUE, $sformatf("first access after reset reads 0x%08x", value));
    while (desc_ready_cycle < 0 || deq_ready_cycle < 0) @(posedge clk);
    apb_read(REG_STATUS, value);
    check(value[0] == 1'b1, "STATUS[0] low after initialization");
    wait_ingress_idle();
    init_cycle = desc_ready_cycle;
    check(desc_ready_cycle == deq_ready_cycle, $sformatf(
          "descriptor ready rose at %0d, dequeue ready at %0d", desc_ready_cycle,
          deq_ready_cycle));
    foreach (packets[id])
      if (packets[id].handshake_cycle > resume)
        check(packets[id].handshake_cycle == desc_ready_cycle, $sformatf(
              "descriptor held through reset handshaken at %0d, initialization ended at %0d",
              packets[id].handshake_cycle, desc_ready_cycle));
    for (int j = 0; j < NUM_PORTS; j++)
      check(deq_request_cycle[j] == deq_ready_cycle, $sformatf(
            "port %0d request held through reset handshaken at %0d, ready at %0d", j,
            deq_request_cycle[j], deq_ready_cycle));
    $display("[%0d] initialization after reset took %0d cycles", cycle, init_cycle - resume);
    for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 100;
    drain();
    check_all_free($sformatf("after reset round %0d", round));
  end
endtask

// dr-1: a chunk shared by the end of one packet and the start of the next
task automatic test_dr1();
  if (!need_cells(1024)) return;
  for (int variant = 0; variant < 2; variant++) begin
    for (int size = 1; size <= 4; size++) begin
      int first;
      int second;
      int id;
      $display("[%0d] dr-1 variant %0d size %0d", cycle, variant, size);
      send_and_wait(0, 0, 0, size * 128, first);
      send_and_wait(0, 0, 0, 5 * 128, second);
      settle();
      dequeue_one(0, 0);
      check(packets[first].state == PKT_STARTED, "dr-1: first packet not dequeued");
      wait_cycles(READ_LATENCY + FREE_SETTLE);
      fill_queue(6, 0, 3, 3);
      fill_queue(0, 1, NUM_CELLS - 8, 72);
      settle();
      if (variant == 0) begin
        dequeue_one(0, 0);
        check(packets[second].state == PKT_STARTED, "dr-1: second packet not dequeued");
      end else begin
        send_and_wait(1, 1, 7, 5 * 128, id);
        settle();
        expect_verdict(id, ADMIT_PUSHOUT, 0, 0);
        check(packets[second].state == PKT_EVICTED, "dr-1: second packet not evicted");
      end
      drain();
      check_all_free($sformatf("dr-1 variant %0d size %0d", variant, size));
    end
  end
endtask

// dr-2: a commit lands while the queue's tail is evicted
task automatic test_dr2();
  int delays[5] = '{0, 2, 5, 10, 20};
  if (!need_cells(1024)) return;
  foreach (delays[k]) begin
    int late;
    int claimer;
    fill_queue(0, 0, NUM_CELLS - 2, 1);
    wr_ready_percent[1] = 0;
    late = next_packet_id;
    send(1, 0, 0, 256);
    while (packets.exists(late) == 0 || packets[late].code < 0) @(posedge clk);
    settle();
    claimer = next_packet_id;
    send(0, 3, 7, MAX_LENGTH);
    while (packets.exists(claimer) == 0 || packets[claimer].code < 0) @(posedge clk);
    wait_cycles(delays[k]);
    wr_ready_percent[1] = 100;
    wait_ingress_idle();
    settle();
    expect_verdict(claimer, ADMIT_PUSHOUT, 0, 0);
    check(packets[late].state == PKT_QUEUED || packets[late].state == PKT_EVICTED,
          "dr-2: late packet lost");
    drain();
    check_all_free($sformatf("dr-2 delay %0d", delays[k]));
  end
endtask

// dr-3: reservations hide free cells from a large arrival
task automatic test_dr3();
  int id;
  if (!need_cells(1024)) return;
  fill_queue(2, 3, NUM_CELLS - 64, 72);
  settle();
  apb_write(REG_RESV, 64, 0);
  wait_cycles(8);
  send_and_wait(0, 5, 0, MAX_LENGTH, id);
  settle();
  check(packets[id].code != ADMIT, "dr-3: 72 cells admitted with F = 64 and reservations held");
  expect_verdict(id, ADMIT_PUSHOUT, 2, 3);
  send_and_wait(1, 6, 3, MAX_LENGTH, id);
  check(packets[id].code != ADMIT, "dr-3: second arrival admitted without push-out");
  apb_write(REG_RESV, 0, 0);
endtask

// dr-4: a 72-cell victim for small claims, the surplus returns in time
task automatic test_dr4();
  int first;
  int unsigned value;
  int last_change = -1;
  int unsigned previous = 'hFFFF_FFFF;
  int stop;
  if (!need_cells(1024)) return;
  fill_queue(0, 0, NUM_CELLS - 16, 72);
  settle();
  first = next_packet_id;
  evict_events = 0;
  first_evict_cycle = -1;
  send(0, 1, 7, 18 * 128);
  send(1, 1, 7, 2 * 128);
  send(2, 1, 7, 2 * 128);
  send(3, 1, 7, 2 * 128);
  wait_cycles(6);
  send(0, 1, 6, 2 * 128);
  send(1, 1, 5, 2 * 128);
  while (first_evict_cycle < 0) @(posedge clk);
  stop = cycle + EVICT_SETTLE + 200;
  while (cycle < stop) begin
    apb_read(REG_FREE_CELLS, value);
    if (value != previous) begin
      last_change = cycle;
      previous = value;
    end
  end
  wait_ingress_idle();

  // one 72-cell packet is named, and its surplus of 70 cells admits the other five
  expect_verdict(first, ADMIT_PUSHOUT, 0, 0);
  for (int k = 1; k < 6; k++) expect_verdict(first + k, ADMIT, 0, 0);
  check(evict_events == 1, $sformatf("dr-4: %0d packets evicted, expected one", evict_events));
  check(value == free_cell_count(), $sformatf("dr-4: FREE_CELLS settles at %0d, scoreboard %0d",
                                              value, free_cell_count()));
  begin
    int last_event = last_evict_cycle;
    for (int k = 0; k < 6; k++)
      if (packets[first+k].verdict_cycle > last_event) last_event = packets[first+k].verdict_cycle;
    $display("dr-4: last eviction at %0d, last verdict or eviction at %0d, free count settled at %0d",
             last_evict_cycle, last_event, last_change);

    // the apb reads sample the register every three cycles
    check(last_change - last_event <= REPORT_DELAY + REGISTER_LAG + 3, $sformatf(
          "dr-4: free count changed %0d cycles after the last verdict or eviction",
          last_change - last_event));
  end
endtask

// dr-5: frees into one chunk in consecutive cycles, then allocations
task automatic test_dr5();
  if (!need_cells(1024)) return;
  for (int j = 0; j < NUM_PORTS; j++) fill_queue(j, 0, NUM_CELLS / 8, 4);
  settle();
  for (int round = 0; round < 30; round++) begin
    for (int j = 0; j < NUM_PORTS; j++) if (round % 2 == 0 || j == round % 8)
      directed_deq[j].push_back(0);
    wait_cycles(READ_LATENCY + 4 + round % 5);
    for (int p = 0; p < NUM_PIPES; p++) send(p, (round + p) % 8, 0, 4 * 128);
    wait_ingress_idle();
  end
endtask

`include "sbm_tb_csr_tests.svh"
`include "sbm_tb_dt_tests.svh"
`include "sbm_tb_review_tests.svh"
`include "sbm_tb_target_tests.svh"
`include "sbm_tb_decision_tests.svh"
`include "sbm_tb_wrap_tests.svh"

task automatic run_test(string name);
  $display("[%0d] test %s, NUM_CELLS %0d, READ_LATENCY %0d, PUSHOUT %0d", cycle, name, NUM_CELLS,
           READ_LATENCY, PUSHOUT);
  case (name)
    "smoke": test_smoke();
    "random": test_random(NUM_CELLS >= 65536 ? 40000 : 24000);
    "backpressure": test_backpressure();
    "malformed": test_malformed();
    "pushout_dequeue_meeting": test_pushout_dequeue_meeting();
    "jumbo_two_classes": test_jumbo_two_classes();
    "four_arrivals": test_four_arrivals();
    "equal_ports": test_equal_ports();
    "own_port_longest": test_own_port_longest();
    "reset_full": test_reset_full();
    "dr1": test_dr1();
    "dr2": test_dr2();
    "dr3": test_dr3();
    "dr4": test_dr4();
    "dr5": test_dr5();
    "r1_same_queue_reuse": test_r1_same_queue_reuse();
    "r2_claim_stream": test_r2_claim_stream();
    "r4_surplus_reuse": test_r4_surplus_reuse();
    "r6_resv_overshoot": test_r6_resv_overshoot();
    "surplus_same_cycle": test_surplus_same_cycle();
    "equal_ports_in_cycle": test_equal_ports_in_cycle();
    "start_claim_meeting": test_start_claim_meeting();
    "commit_during_eviction": test_commit_during_eviction();
    "dr14_beyond_window": test_dr14_beyond_window();
    "hot_queue_window": test_hot_queue_window();
    "window_refill_region": test_window_refill_region();
    "reset_claims": test_reset_claims();
    "dr15": test_dr15();
    "old_head_wrap": test_old_head_wrap();
    "claim_beyond_wrap_33000": test_claim_beyond_wrap(33000);
    "claim_beyond_wrap_66000": test_claim_beyond_wrap(66000);
    "cases": test_cases();
    "config_timing": test_config_timing();
    "dt_smoke": test_dt_smoke();
    "dt_random": test_dt_random(NUM_CELLS >= 65536 ? 40000 : 24000);
    "dt_alpha_min": test_dt_alpha(-4);
    "dt_alpha_max": test_dt_alpha(4);
    "dt_resv": test_dt_resv();
    "dt_config_midtraffic": test_dt_config_midtraffic();
    "csr_registers": test_csr_registers();
    "csr_counters": test_csr_counters();
    "target_ingress": test_target_ingress();
    "target_fragmentation_uniform":
    test_target_fragmentation(0, "fragmentation_uniform", FRAGMENTATION_UNIFORM_LIMIT);
    "target_fragmentation_skewed":
    test_target_fragmentation(1, "fragmentation_skewed", FRAGMENTATION_SKEWED_LIMIT);
    "target_fragmentation_zipf":
    test_target_fragmentation(2, "fragmentation_zipf", FRAGMENTATION_SKEWED_LIMIT);
    "target_inversions": test_target_inversions();
    "target_throughput": test_target_throughput();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
  finish_test();
endtask
