// r-1: a freed cell of the queue's head is reused by the same queue, then
// evictions walk back from the new tail through the old head
task automatic test_r1_same_queue_reuse();
  int heads[4];
  int first;
  int id;
  int unsigned value;
  if (!need_cells(1024)) return;
  for (int k = 0; k < 4; k++) send_and_wait(0, 0, 0, 64, heads[k]);
  settle();
  dequeue_one(0, 0);
  check(packets[heads[0]].state == PKT_STARTED, "r-1: head packet not dequeued");
  wait_cycles(READ_LATENCY + FREE_SETTLE);

  // scenario set-up: the fill takes every free cell, the freed head cell among them
  first = next_packet_id;
  fill_queue(0, 0, NUM_CELLS - 3, 1);
  settle();
  check(free_cell_count() == 0, $sformatf("r-1: %0d cells left free", free_cell_count()));
  check(cell_state[packets[heads[0]].addresses[0]] == CELL_QUEUED &&
        cell_owner[packets[heads[0]].addresses[0]] >= first,
        "r-1: scenario not reached, the freed head cell was not reused by the queue");

  // own-port arrivals of class 7 evict class 0 from the tail back to the head
  for (int k = 0; k < 14; k++) begin
    send_and_wait(k % NUM_PIPES, 0, 7, MAX_LENGTH, id);
    check(packets[id].code == ADMIT_PUSHOUT,
          $sformatf("r-1: jumbo arrival %0d code %0d", k, packets[id].code));
  end
  for (int k = 0; k < 16; k++) begin
    send_and_wait(k % NUM_PIPES, 0, 7, 64, id);
    check(packets[id].code == ADMIT_PUSHOUT,
          $sformatf("r-1: small_id arrival %0d code %0d", k, packets[id].code));
  end
  settle();
  for (int k = 1; k < 4; k++)
    check(packets[heads[k]].state == PKT_EVICTED,
          $sformatf("r-1: old head packet %0d not evicted", heads[k]));
  check(queue_cells(0) == 0, $sformatf("r-1: queue 0 holds %0d cells", queue_cells(0)));
  apb_read(REG_QUEUE_LEN, value);
  check(value == 0, $sformatf("r-1: QUEUE_LEN[0] reads %0d, expected 0", value));
  drain();
  check_all_free("r-1");
endtask

// r-2: a continuous stream of claims on one queue while a pipe keeps
// committing to that queue from cells that another port's dequeues free
task automatic test_r2_claim_stream();
  int first_id;
  int committed = 0;
  if (!need_cells(1024)) return;
  fill_queue(0, 0, NUM_CELLS - NUM_CELLS / 4, 1);
  fill_queue(1, 0, NUM_CELLS / 4, 1);
  settle();
  first_id = next_packet_id;
  for (int k = 0; k < 200; k++) directed_deq[1].push_back(0);
  for (int k = 0; k < 200; k++) begin
    send(0, 0, 0, 128);
    send(1 + k % 3, 2 + k % 6, 7, 64);
  end
  wait_ingress_idle();
  settle();
  for (int id = first_id; id < next_packet_id; id++) begin
    if (packets[id].pipe == 0 && (packets[id].code == ADMIT || packets[id].code == ADMIT_PUSHOUT))
    begin
      check(packets[id].state == PKT_QUEUED || packets[id].state == PKT_EVICTED,
            $sformatf("r-2: pipe 0 packet %0d in state %0d", id, packets[id].state));
      committed++;
    end
  end
  $display("[%0d] r-2: %0d pipe 0 packets admitted to the claimed queue", cycle, committed);
  check(committed > 0, "r-2: no pipe 0 packet was admitted");
  drain();
  check_all_free("r-2");
endtask

// r-4: one eviction covers several small_id arrivals; the exact policy evicts
// one 72-cell packet and fits the other arrivals in its surplus
task automatic test_r4_surplus_reuse();
  int ids[8];
  int events_before;
  int evicted;
  if (!need_cells(1024)) return;
  for (int p = 0; p < NUM_PORTS; p++) fill_queue(p, 0, NUM_CELLS / NUM_PORTS, 72);
  settle();
  events_before = evict_events;
  for (int p = 0; p < NUM_PORTS; p++) send(p % NUM_PIPES, p, 7, 64);
  wait_ingress_idle();
  settle();
  evicted = evict_events - events_before;
  $display("[%0d] r-4: %0d packets evicted for eight one-cell arrivals", cycle, evicted);
  check(evicted == 1, $sformatf("r-4: %0d packets evicted where one covers all eight", evicted));
  drain();
  check_all_free("r-4");
endtask

// r-6: a reserved class never loses a whole packet that takes it below its
// reservation
task automatic test_r6_resv_overshoot();
  int small_id;
  int large_id;
  int id;
  if (!need_cells(1024)) return;
  send_and_wait(0, 0, 0, 64, small_id);
  send_and_wait(1, 0, 0, MAX_LENGTH, large_id);
  fill_queue(0, 1, 100, 10);
  for (int p = 1; p < NUM_PORTS; p++)
    fill_queue(p, 2, (NUM_CELLS - 173) / 7 + (p <= (NUM_CELLS - 173) % 7 ? 1 : 0), 16);
  settle();
  check(free_cell_count() == 0, $sformatf("r-6: %0d cells left free", free_cell_count()));
  apb_write(REG_RESV, 72, 0);
  wait_cycles(8);
  send_and_wait(2, 3, 7, 64, id);
  settle();
  expect_verdict(id, ADMIT_PUSHOUT, 0, 1);
  check(packets[small_id].state == PKT_QUEUED && packets[large_id].state == PKT_QUEUED,
        "r-6: a packet of the reserved class was evicted");
  apb_write(REG_RESV, 0, 0);
  drain();
  check_all_free("r-6");
endtask

// a packet that is never requested stays the head of queue 0 while 65,536
// newer packets commit behind it, most of them pushed out again, so the
// queue's tail takes the head's commit number while both are linked
task automatic test_old_head_wrap();
  int old_id;
  int counted;
  int committed = 0;
  int round = 0;
  bit backlog;
  if (!need_cells(1024)) return;
  send_and_wait(0, 0, 0, 128, old_id);
  fill_queue(0, 0, NUM_CELLS - 65, 1);
  fill_queue(1, 6, 64, 8);
  settle();
  check(free_cell_count() == 0, $sformatf("old head: %0d cells left free", free_cell_count()));
  committed = NUM_CELLS - 64;
  counted = next_packet_id;

  // arrivals of ports 1 to 7 evict the newest packets of queue 0, and their
  // dequeues free the cells for the next packets of queue 0
  while (committed < 65536 - 24) begin
    send(round % NUM_PIPES, 1 + round % 7, 7, 1024);
    for (int k = 0; k < 8; k++) send((round + 1 + k) % NUM_PIPES, 0, 0, 128);
    round++;
    do begin
      @(posedge clk);
      for (int j = 1; j < NUM_PORTS; j++)
        if (!deq_busy[j] && !s_deq_valid[j] && directed_deq[j].size() == 0 &&
            queue_list[j*8+7].size() != 0)
          directed_deq[j].push_back(7);
      while (counted < next_packet_id && packets[counted].code != -1) begin
        if (packets[counted].queue == 0 &&
            (packets[counted].code == ADMIT || packets[counted].code == ADMIT_PUSHOUT))
          committed++;
        counted++;
      end
      backlog = 0;
      for (int p = 0; p < NUM_PIPES; p++) if (directed_desc[p].size() > 6) backlog = 1;
    end while (backlog);
  end
  wait_ingress_idle();
  check(packets[old_id].state == PKT_QUEUED, "old head: the old head packet left its queue");

  // the commits that reach the head's number again stay queued
  for (int j = 1; j < NUM_PORTS; j++)
    while (queue_list[j*8+7].size() != 0) dequeue_one(j, 7);
  while (queue_list[14].size() != 0) dequeue_one(1, 6);
  settle();
  for (int k = 0; k < 48; k++) send(k % NUM_PIPES, 0, 0, 128);
  wait_ingress_idle();
  settle();
  while (counted < next_packet_id) begin
    if (packets[counted].queue == 0 &&
        (packets[counted].code == ADMIT || packets[counted].code == ADMIT_PUSHOUT))
      committed++;
    counted++;
  end
  $display("[%0d] old head: %0d commits to queue 0 in %0d rounds", cycle, committed, round);
  check(committed > 65536, $sformatf("old head: only %0d commits to queue 0", committed));
  check(packets[old_id].state == PKT_QUEUED, "old head: the old head packet left its queue");
  drain();
  check_all_free("old head");
endtask
