// claims of 8 cells that name one-cell packets of queue 0, sent while the tracked list holds
// at least 24 entries, and new packets while it and the packets on their way hold at most 28,
// four short of its 32 entries because the model's list lags the commits by two cycles
localparam int WRAP_CLAIM_CELLS = 8;
localparam int WRAP_CLAIM_TRACKED = 24;
localparam int WRAP_TRACK_LIMIT = 28;

// A packet A stays at the bottom of queue 0 while more newer packets commit to the queue than
// half the range of the commit numbers, each named again by a claim. Once the window is named
// empty, a one-cell claim beyond it can only take A.
task automatic test_claim_beyond_wrap(int commits);
  string name = $sformatf("claim_beyond_wrap_%0d", commits);
  int a_id;
  int counted;
  int committed = 1;
  int claim_port = 1;
  int pipe = 1;
  int sent = 0;
  int decided = 0;
  int in_flight[$];
  int final_id;
  int verdict_cycle;
  int free_cells;
  int window;
  int id;
  int later;
  if (!need_cells(1024)) return;

  // A, then 32 newer packets so that A leaves the tracked list, then port 0 class 6 fills the
  // buffer and keeps port 0 the longest port
  send_and_wait(0, 0, 0, 128, a_id);
  fill_queue(0, 0, 32, 1);
  fill_queue(0, 6, NUM_CELLS - 33, MAX_CELLS);
  settle();
  committed = 33;
  check(free_cell_count() == 0, $sformatf("%s: %0d cells left free", name, free_cell_count()));
  check(sbm_model_queue_tracked(0) == 32 && sbm_model_queue_elig(0) == 33, $sformatf(
        "%s: queue 0 tracks %0d packets of %0d eligible cells, expected 32 of 33", name,
        sbm_model_queue_tracked(0), sbm_model_queue_elig(0)));
  counted = next_packet_id;

  // Class 3 arrivals to ports 1 to 7 name the newest packets of queue 0, and their dequeues free
  // the cells for new one-cell packets of queue 0. A claim is sent only while the tracked list
  // holds enough entries, and a new packet only while the list has room for it, so A stays the
  // only untracked packet of the queue.
  while (committed < commits) begin
    @(posedge clk);
    for (int j = 1; j < NUM_PORTS; j++)
      if (!deq_busy[j] && !s_deq_valid[j] && directed_deq[j].size() == 0 &&
          queue_list[j*8+3].size() != 0)
        directed_deq[j].push_back(3);

    while (counted < next_packet_id && packets[counted].code != -1) begin
      sbm_packet pkt = packets[counted];
      if (pkt.queue == 0) begin
        decided++;
        if (pkt.code == ADMIT) begin
          committed++;
          in_flight.push_back(pkt.id);
        end
      end else if (pkt.code == ADMIT_PUSHOUT) begin
        check(pkt.victim_port == 0 && pkt.victim_class == 0, $sformatf(
              "%s: claim %0d took from %0d/%0d", name, pkt.id, pkt.victim_port,
              pkt.victim_class));
      end
      counted++;
    end
    while (in_flight.size() != 0 && packets[in_flight[0]].state != PKT_WAIT_ADDRESS)
      void'(in_flight.pop_front());

    if (directed_desc[0].size() == 0 && !s_desc_valid[0] && wait_verdict[0].size() == 0 &&
        sbm_model_queue_tracked(0) >= WRAP_CLAIM_TRACKED) begin
      send(0, claim_port, 3, WRAP_CLAIM_CELLS * 128);
      claim_port = (claim_port == NUM_PORTS - 1) ? 1 : claim_port + 1;
    end

    if (directed_desc[pipe].size() == 0 && !s_desc_valid[pipe] &&
        sent - decided < sbm_model_free() &&
        sbm_model_queue_tracked(0) + sent - decided + in_flight.size() < WRAP_TRACK_LIMIT) begin
      send(pipe, 0, 0, 128);
      sent++;
      pipe = (pipe == NUM_PIPES - 1) ? 1 : pipe + 1;
    end
  end
  wait_ingress_idle();
  for (int j = 1; j < NUM_PORTS; j++)
    while (queue_list[j*8+3].size() != 0) dequeue_one(j, 3);
  lane_wait_evictions(name);
  settle();
  while (counted < next_packet_id) begin
    if (packets[counted].queue == 0 && packets[counted].code == ADMIT) committed++;
    counted++;
  end
  $display("[%0d] %s: %0d commits to queue 0, A is packet %0d in state %0d", cycle, name,
           committed, a_id, packets[a_id].state);
  check(committed >= commits, $sformatf("%s: only %0d commits to queue 0", name, committed));
  check(packets[a_id].state == PKT_QUEUED && queue_list[0].size() != 0 &&
        queue_list[0][0].id == a_id, $sformatf("%s: A left the bottom of queue 0", name));
  check(sbm_model_queue_elig(0) == queue_list[0].size() &&
        sbm_model_queue_tracked(0) == queue_list[0].size() - 1, $sformatf(
        "%s: queue 0 holds %0d eligible cells and %0d tracked packets, %0d packets queued", name,
        sbm_model_queue_elig(0), sbm_model_queue_tracked(0), queue_list[0].size()));

  // a class 7 reservation hides every free cell from the other classes
  free_cells = sbm_model_free();
  check(free_cells <= 8 * 16, $sformatf("%s: %0d cells free, more than a reservation hides",
                                        name, free_cells));
  apb_write(REG_RESV + 4 * 7, 16, 0);
  wait_cycles(8);

  // name the window until only A is eligible
  while (sbm_model_queue_tracked(0) != 0) begin
    window = sbm_model_queue_window(0);
    send_and_wait(0, 2, 3, window * 128, id);
    wait_cycles(4);
    $display("[%0d] %s: packet %0d of %0d cells decided in %0d names the window of queue 0", cycle,
             name, id, window, packets[id].handshake_cycle + 2);
    expect_verdict(id, ADMIT_PUSHOUT, 0, 0);
  end
  check(sbm_model_queue_elig(0) == 1 && sbm_model_queue_window(0) == 0 &&
        sbm_model_queue_beyond(0) == 0, $sformatf(
        "%s: queue 0 holds %0d eligible cells, window %0d, beyond %0d, expected A alone", name,
        sbm_model_queue_elig(0), sbm_model_queue_window(0), sbm_model_queue_beyond(0)));

  // the one-cell claim beyond the empty window, then five commits above it into the cells of
  // the naming arrivals
  send_and_wait(0, 2, 3, 64, final_id);
  expect_verdict(final_id, ADMIT_PUSHOUT, 0, 0);
  verdict_cycle = packets[final_id].verdict_cycle;
  $display("[%0d] %s: packet %0d decided in %0d claims one cell beyond the empty window", cycle,
           name, final_id, verdict_cycle - 2);
  apb_write(REG_RESV + 4 * 7, 0, 0);
  while (queue_list[19].size() != 0) dequeue_one(2, 3);
  wait_cycles(8);
  for (int k = 0; k < 5; k++) send(1 + k % 3, 0, 0, 128);
  while (packets[a_id].state == PKT_QUEUED && cycle - verdict_cycle < evict_window)
    @(posedge clk);
  $display("[%0d] %s: claim verdict in %0d, A (cell %0d) in state %0d", cycle, name,
           verdict_cycle, packets[a_id].addresses[0], packets[a_id].state);
  check(packets[a_id].state == PKT_EVICTED, $sformatf(
        "%s: A (queue 0, cell %0d, 1 cell) has no eviction event %0d cycles after the claim", name,
        packets[a_id].addresses[0], cycle - verdict_cycle));
  wait_ingress_idle();
  later = 0;
  for (int k = final_id + 1; k < next_packet_id; k++)
    if (packets[k].queue == 0 && packets[k].code == ADMIT) later++;
  check(later == 5, $sformatf("%s: %0d of the 5 later packets of queue 0 admitted", name, later));
  lane_wait_evictions(name);
endtask
