// Claims of each decision cycle as the ports show them. A record's victim queue is its victim
// port and lowest class, which it surely takes from. A beyond-window claim on a queue is seen
// where the model's beyond count of the queue rises from zero. Verdicts of decision cycle X are
// sampled in cycle X + 2, when the model has just decided X.
bit dispatch_on = 0;
int dispatch_scan_id = 1;
int dispatch_records[$];
int dispatch_previous[$];
int dispatch_beyond[NUM_QUEUES];
int dispatch_window[NUM_QUEUES];
int dispatch_lane_last[NUM_PIPES];
int dispatch_evicted_of_queue[NUM_QUEUES];

// cases reached
int dispatch_skipped = 0;
int dispatch_record_histogram[NUM_PIPES+1];
int dispatch_event_histogram[NUM_PIPES+1];
int dispatch_repeat_cycles = 0;
int dispatch_triple_cycles = 0;
int dispatch_consecutive = 0;
int dispatch_mixed_cycles = 0;
int dispatch_port_mixed_cycles = 0;
int dispatch_class_mixed_cycles = 0;
int dispatch_beyond_claims = 0;
int dispatch_beyond_after_named = 0;
int dispatch_beyond_after_older = 0;
int dispatch_beyond_after_previous = 0;
int dispatch_event_queues_max = 0;

function automatic void dispatch_clear();
  dispatch_skipped = 0;
  for (int k = 0; k <= NUM_PIPES; k++) begin
    dispatch_record_histogram[k] = 0;
    dispatch_event_histogram[k] = 0;
  end
  dispatch_repeat_cycles = 0;
  dispatch_triple_cycles = 0;
  dispatch_consecutive = 0;
  dispatch_mixed_cycles = 0;
  dispatch_port_mixed_cycles = 0;
  dispatch_class_mixed_cycles = 0;
  dispatch_beyond_claims = 0;
  dispatch_beyond_after_named = 0;
  dispatch_beyond_after_older = 0;
  dispatch_beyond_after_previous = 0;
  dispatch_event_queues_max = 0;
endfunction

function automatic void dispatch_start();
  dispatch_scan_id = next_packet_id;
  dispatch_records.delete();
  dispatch_previous.delete();
  for (int q = 0; q < NUM_QUEUES; q++) begin
    dispatch_beyond[q] = sbm_model_queue_beyond(q);
    dispatch_window[q] = sbm_model_queue_window(q);
  end
  dispatch_on = 1;
endfunction

function automatic int dispatch_count(int queues[$], int queue);
  int total = 0;
  foreach (queues[i]) if (queues[i] == queue) total++;
  return total;
endfunction

always @(negedge clk) begin
  if (!rst_n) begin
    dispatch_on = 0;
    for (int q = 0; q < NUM_QUEUES; q++) dispatch_evicted_of_queue[q] = 0;
  end else begin
    automatic int events = 0;
    automatic int queues = 0;
    automatic bit seen[NUM_QUEUES];

    // events that the next rising edge samples
    for (int q = 0; q < NUM_QUEUES; q++) seen[q] = 0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      if (m_evict_valid[k]) begin
        automatic int queue = m_evict_queue[k*6+:6];
        events++;
        if (!seen[queue]) queues++;
        seen[queue] = 1;
        dispatch_lane_last[k] = cycle + 1;
        dispatch_evicted_of_queue[queue]++;
      end
    end
    if (dispatch_on) begin
      dispatch_event_histogram[events]++;
      if (queues > dispatch_event_queues_max) dispatch_event_queues_max = queues;
    end

    if (dispatch_on) begin
      automatic int records[$];
      automatic int decided = sbm_model_cycle() == cycle - 2;

      // push-out records of decision cycle cycle - 2, in pipe order
      while (packets.exists(dispatch_scan_id)) begin
        automatic sbm_packet pkt = packets[dispatch_scan_id];
        if (pkt.code < 0 && pkt.state != PKT_LOST) break;
        if (pkt.code == ADMIT_PUSHOUT && pkt.verdict_cycle == cycle)
          records.push_back(pkt.victim_port * 8 + pkt.victim_class);
        dispatch_scan_id++;
      end
      dispatch_record_histogram[records.size()]++;

      // repeated victim queues in the cycle, and next to records on other queues or ports
      begin
        automatic bit repeated = 0;
        automatic bit triple = 0;
        automatic bit other_queue = 0;
        automatic bit other_port = 0;
        automatic bit other_class = 0;
        foreach (records[i]) begin
          automatic int count = dispatch_count(records, records[i]);
          if (count >= 2) repeated = 1;
          if (count >= 3) triple = 1;
          if (dispatch_count(dispatch_previous, records[i]) != 0) dispatch_consecutive++;
        end
        foreach (records[i]) begin
          foreach (records[k]) begin
            if (records[k] != records[i] && dispatch_count(records, records[i]) >= 2) begin
              other_queue = 1;
              if (records[k] / 8 != records[i] / 8) other_port = 1;
              else other_class = 1;
            end
          end
        end
        if (repeated) dispatch_repeat_cycles++;
        if (triple) dispatch_triple_cycles++;
        if (other_queue) dispatch_mixed_cycles++;
        if (other_port) dispatch_port_mixed_cycles++;
        if (other_class) dispatch_class_mixed_cycles++;
      end

      // beyond claims of the cycle and what came before them on their queues
      if (!decided) begin
        dispatch_skipped++;
      end else begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          automatic int beyond = sbm_model_queue_beyond(q);
          if (dispatch_beyond[q] == 0 && beyond > 0) begin
            dispatch_beyond_claims++;
            if (dispatch_window[q] > 0) dispatch_beyond_after_named++;
            if (dispatch_window[q] > 0 && dispatch_count(records, q) >= 2)
              dispatch_beyond_after_older++;
            if (dispatch_count(dispatch_previous, q) != 0) dispatch_beyond_after_previous++;
          end
          dispatch_beyond[q] = beyond;
          dispatch_window[q] = sbm_model_queue_window(q);
        end
      end
      dispatch_previous = records;
    end
  end
end

function automatic void dispatch_print(string name);
  $display("%s: push-out records per cycle: one %0d, two %0d, three %0d, four %0d", name,
           dispatch_record_histogram[1], dispatch_record_histogram[2],
           dispatch_record_histogram[3], dispatch_record_histogram[4]);
  $display("%s: %0d cycles with a victim queue named by two or more records (%0d by three or more), %0d of them with records on other queues, %0d on other classes of the port, %0d on other ports, %0d records on a queue of the cycle before",
           name, dispatch_repeat_cycles, dispatch_triple_cycles, dispatch_mixed_cycles,
           dispatch_class_mixed_cycles, dispatch_port_mixed_cycles, dispatch_consecutive);
  $display("%s: %0d beyond-window claims, %0d after named entries of their cycle (%0d with an older record of the cycle on the queue), %0d on a queue claimed in the cycle before",
           name, dispatch_beyond_claims, dispatch_beyond_after_named, dispatch_beyond_after_older,
           dispatch_beyond_after_previous);
  $display("%s: eviction events per cycle: one %0d, two %0d, three %0d, four %0d, at most %0d queues in one cycle",
           name, dispatch_event_histogram[1], dispatch_event_histogram[2],
           dispatch_event_histogram[3], dispatch_event_histogram[4], dispatch_event_queues_max);
endfunction

function automatic void dispatch_require(bit reached, string name, string what, int count);
  check(reached, $sformatf("%s: not reached, %s (%0d)", name, what, count));
endfunction

// Sizes of one to seven cells in an irregular order, so that a walk that starts from another
// claim's packets covers a different set of whole packets.
function automatic int dispatch_size(int index, int phase);
  int sizes[8] = '{1, 3, 2, 5, 1, 4, 2, 7};
  return sizes[(index * 3 + phase) % 8];
endfunction

function automatic int dispatch_irregular(int port, int cls, int packets_count, int phase);
  int cells = 0;
  for (int k = 0; k < packets_count; k++) begin
    int n = dispatch_size(k, phase);
    send((k + port) % NUM_PIPES, port, cls, n * 128);
    cells += n;
  end
  return cells;
endfunction

// 40 irregular packets in class 0, so 8 are below the tracked list, 24 in class 1, the rest of
// the port in 8-cell packets of class 2
task automatic dispatch_fill_port(int port, int cells, int phase);
  int used = 0;
  used += dispatch_irregular(port, 0, 40, phase);
  used += dispatch_irregular(port, 1, 24, phase + 1);
  wait_ingress_idle();
  if (cells > used) fill_queue(port, 2, cells - used, 8);
endtask

// four arrivals a cycle of one to six cells each
task automatic dispatch_burst(int cycles, int port_min, int port_max, int own_percent);
  for (int k = 0; k < cycles; k++) begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      if ($urandom_range(99) < own_percent)
        send(p, $urandom_range(1, 0), $urandom_range(7), $urandom_range(6, 1) * 128 - 64);
      else send(p, $urandom_range(port_max, port_min), 7, $urandom_range(6, 1) * 128 - 64);
    end
  end
endtask

function automatic int dispatch_newest_cells(int queue, int count);
  int total = 0;
  for (int i = 0; i < count && i < queue_list[queue].size(); i++)
    total += queue_list[queue][queue_list[queue].size()-1-i].cells;
  return total;
endfunction

// Port 0 far the longest, and in two consecutive cycles four records whose deficits add up to
// more than the window of class 0, then of class 1. Older records of each cycle name the
// window and a younger one of the same cycle claims beyond it.
task automatic dispatch_window_cycles(int phase);
  int first;
  int cells[2];
  dispatch_fill_port(0, 600, phase);
  dispatch_fill_port(1, 300, phase + 5);
  fill_queue(2, 5, 62, 4);
  fill_queue(3, 5, 62, 4);
  lane_settle();
  check(free_cell_count() == 0, $sformatf("claims order window phase %0d: %0d cells left free",
                                          phase, free_cell_count()));
  dispatch_start();
  first = next_packet_id;
  for (int c = 0; c < 2; c++) begin
    cells[c] = (dispatch_newest_cells(c, 16) + 23) / 4;
    for (int p = 0; p < NUM_PIPES; p++) send(p, 4 + p, 7, cells[c] * 128);
  end
  wait_ingress_idle();
  lane_wait_evictions("claims order window");
  dispatch_on = 0;
  check(same_cycle(first, 4) && same_cycle(first + 4, 4), $sformatf(
        "claims order window phase %0d: the four arrivals of a cycle were split", phase));
  $display("[%0d] claims order window phase %0d: records of %0d and %0d cells, victims %0d/%0d and %0d/%0d",
           cycle, phase, cells[0], cells[1], packets[first].victim_port,
           packets[first].victim_class, packets[first+4].victim_port, packets[first+4].victim_class);
  drain();
  check_all_free($sformatf("claims order window phase %0d", phase));
endtask

// bursts of four arrivals a cycle against two or four victim ports of irregular packets
task automatic test_claims_order_mixed();
  string name = "claims order";
  int named_before = sbm_model_count(COUNT_NAMED_EVICTIONS);
  int beyond_before = sbm_model_count(COUNT_BEYOND_EVICTIONS);
  int pushouts_before = pushout_verdicts;
  if (!need_cells(1024)) return;
  dispatch_clear();
  for (int round = 0; round < 4; round++) dispatch_window_cycles(round);
  for (int round = 0; round < 4; round++) begin
    int bursts = 0;
    if (round < 2) begin
      // ports 0 and 1 near equal, so the victim port changes within a cycle
      dispatch_fill_port(0, NUM_CELLS / 2 - 16, round);
      dispatch_fill_port(1, NUM_CELLS / 2 - 24, round + 3);
      fill_queue(2, 5, 20, 4);
      fill_queue(3, 5, 20, 4);
    end else begin
      for (int p = 0; p < 4; p++) dispatch_fill_port(p, NUM_CELLS / 4, round + p);
    end
    lane_settle();
    check(free_cell_count() == 0, $sformatf("%s round %0d: %0d cells left free", name, round,
                                            free_cell_count()));
    dispatch_start();

    // Bursts against the victim ports, some back to back so that records of several cycles
    // wait for their queues, until the class 0 and 1 queues are used up. Rounds 1 and 3 also
    // send to the victim ports, which commits above claimed regions and claims own classes.
    while (bursts < 40 && (queue_cells(0) + queue_cells(1) + queue_cells(8) + queue_cells(9)
                           > 40 || (round >= 2 && queue_cells(16) + queue_cells(24) > 40))) begin
      dispatch_burst($urandom_range(10, 2), 4, 7, (round % 2 == 1) ? 25 : 0);
      bursts++;
      if ($urandom_range(2) == 0) wait_ingress_idle();
      else lane_wait_evictions(name);
    end
    wait_ingress_idle();
    lane_wait_evictions(name);
    dispatch_on = 0;
    $display("[%0d] %s round %0d: %0d bursts, %0d push-outs so far", cycle, name, round, bursts,
             pushout_verdicts - pushouts_before);
    drain();
    check_all_free($sformatf("%s round %0d", name, round));
  end

  dispatch_print(name);
  $display("%s: %0d push-outs, the model matched %0d named and %0d beyond evictions", name,
           pushout_verdicts - pushouts_before, sbm_model_count(COUNT_NAMED_EVICTIONS) - named_before,
           sbm_model_count(COUNT_BEYOND_EVICTIONS) - beyond_before);
  check(dispatch_skipped == 0, $sformatf("%s: the model skipped %0d decision cycles", name,
                                         dispatch_skipped));
  dispatch_require(dispatch_record_histogram[4] >= 20, name, "cycles with four push-outs",
                   dispatch_record_histogram[4]);
  dispatch_require(dispatch_repeat_cycles >= 20, name, "cycles with a repeated victim queue",
                   dispatch_repeat_cycles);
  dispatch_require(dispatch_triple_cycles >= 5, name, "cycles with a queue named three times",
                   dispatch_triple_cycles);
  dispatch_require(dispatch_port_mixed_cycles >= 10, name,
                   "cycles with a repeated queue and records on another port",
                   dispatch_port_mixed_cycles);
  dispatch_require(dispatch_class_mixed_cycles >= 4, name,
                   "cycles with a repeated queue and records on another class of its port",
                   dispatch_class_mixed_cycles);
  dispatch_require(dispatch_consecutive >= 20, name, "records on a queue of the cycle before",
                   dispatch_consecutive);
  dispatch_require(dispatch_beyond_claims >= 8, name, "beyond-window claims",
                   dispatch_beyond_claims);
  dispatch_require(dispatch_beyond_after_older >= 6, name,
                   "beyond claims after an older record of the cycle named the window",
                   dispatch_beyond_after_older);
  dispatch_require(dispatch_beyond_after_previous >= 2, name,
                   "beyond claims on a queue claimed in the cycle before",
                   dispatch_beyond_after_previous);
  dispatch_require(dispatch_event_histogram[2] + dispatch_event_histogram[3] +
                   dispatch_event_histogram[4] > 0, name, "cycles with two or more events",
                   dispatch_event_histogram[2] + dispatch_event_histogram[3] +
                   dispatch_event_histogram[4]);
endtask

// one-cell packets of queue 8 that share chunks, the newest evicted and the older kept
function automatic int dispatch_chunk(int address);
  return address / 4;
endfunction

function automatic bit dispatch_shares_chunk(sbm_packet first, sbm_packet second);
  foreach (first.addresses[i])
    foreach (second.addresses[k])
      if (dispatch_chunk(first.addresses[i]) == dispatch_chunk(second.addresses[k])) return 1;
  return 0;
endfunction

function automatic bit dispatch_within(sbm_packet pkt, int cells[$]);
  foreach (pkt.addresses[i]) begin
    bit found = 0;
    foreach (cells[k]) if (cells[k] == pkt.addresses[i]) found = 1;
    if (!found) return 0;
  end
  return 1;
endfunction

// queue 8 gets its packets first from one pipe, so they commit in order, then port 1 class 1
// takes the rest of the buffer
task automatic dispatch_chunk_fill(int sizes[$], output sbm_packet list[$]);
  int used = 0;
  foreach (sizes[i]) begin
    send(0, 1, 0, sizes[i] * 128);
    used += sizes[i];
  end
  wait_ingress_idle();
  list = queue_list[8];
  fill_queue(1, 1, NUM_CELLS - used, MAX_CELLS);
  lane_settle();
  check(free_cell_count() == 0, $sformatf("shared chunk: %0d cells left free", free_cell_count()));
endtask

// the surviving packets of queue 8 leave in commit order
task automatic dispatch_dequeue_survivors(sbm_packet survivors[$], string what);
  foreach (survivors[i]) begin
    if (survivors[i].state != PKT_QUEUED) continue;
    dequeue_one(1, 0);
    check(deq_first_id[1] == survivors[i].id, $sformatf("%s: response %0d, expected survivor %0d",
                                                        what, deq_first_id[1], survivors[i].id));
  end
endtask

task automatic test_shared_chunk_eviction();
  string name = "shared chunk";
  int shared = 0;
  int reused = 0;
  int same_queue_reused = 0;
  int head_overlaps = 0;
  int head_shared_overlaps = 0;
  int head_before = 0;
  int head_after = 0;
  int pair_cases = 0;
  if (!need_cells(1024)) return;

  // newest one to three of eight one-cell packets claimed, the others kept and read
  for (int claim = 1; claim <= 3; claim++) begin
    sbm_packet list[$];
    sbm_packet survivors[$];
    int freed[$];
    int sizes[$];
    int id;
    int later;
    string what = $sformatf("%s, claim of %0d", name, claim);
    for (int k = 0; k < 8; k++) sizes.push_back(1);
    dispatch_chunk_fill(sizes, list);
    for (int i = 0; i < 8 - claim; i++) survivors.push_back(list[i]);
    for (int i = 8 - claim; i < 8; i++) begin
      foreach (survivors[k]) if (dispatch_shares_chunk(list[i], survivors[k])) begin
        shared++;
        break;
      end
      freed.push_back(list[i].addresses[0]);
    end

    id = next_packet_id;
    send(2, 2, 7, claim * 128);
    wait_ingress_idle();
    lane_wait_evictions(what);
    expect_verdict(id, ADMIT_PUSHOUT, 1, 0);
    for (int i = 8 - claim; i < 8; i++) expect_state(list[i].id, PKT_EVICTED, what);
    foreach (survivors[i]) expect_state(survivors[i].id, PKT_QUEUED, what);

    // the claim's own arrival can only take the cells just evicted
    check(dispatch_within(packets[id], freed), $sformatf(
          "%s: arrival %0d took cells outside the evicted packets", what, id));
    if (dispatch_within(packets[id], freed)) reused++;

    // survivors read back in order, then their cells go to new packets of the same queue
    dispatch_dequeue_survivors(survivors, what);
    wait_cycles(READ_LATENCY + FREE_SETTLE);
    freed.delete();
    foreach (survivors[i]) freed.push_back(survivors[i].addresses[0]);
    later = next_packet_id;
    for (int k = 0; k < survivors.size(); k++) send(0, 1, 0, 64);
    wait_ingress_idle();
    for (int k = later; k < next_packet_id; k++)
      if (packets[k].state == PKT_QUEUED && dispatch_within(packets[k], freed)) same_queue_reused++;

    // one more claim takes the newest of them, and the rest are read
    survivors.delete();
    for (int k = later; k < next_packet_id - 1; k++) survivors.push_back(packets[k]);
    id = next_packet_id;
    send(3, 3, 7, 128);
    wait_ingress_idle();
    lane_wait_evictions(what);
    expect_verdict(id, ADMIT_PUSHOUT, 1, 0);
    expect_state(next_packet_id - 2, PKT_EVICTED, what);
    dispatch_dequeue_survivors(survivors, what);
    drain();
    check_all_free(what);
  end

  // The head of two to four one-cell packets is requested from four cycles before to eight
  // after a claim on the newer ones, so it is read while their walk runs.
  for (int count = 2; count <= 4; count++) begin
    for (int offset = -4; offset <= 8; offset += 2) begin
      sbm_packet list[$];
      int sizes[$];
      int id;
      bit head_shares;
      int freed[$];
      int request;
      int first_beat;
      int verdict;
      int last_event = -1;
      string what = $sformatf("%s, head of %0d, offset %0d", name, count, offset);
      for (int k = 0; k < count; k++) sizes.push_back(1);
      dispatch_chunk_fill(sizes, list);
      head_shares = 0;
      freed.push_back(list[0].addresses[0]);
      for (int i = 1; i < count; i++) begin
        if (dispatch_shares_chunk(list[i], list[0])) head_shares = 1;
        freed.push_back(list[i].addresses[0]);
      end
      if (head_shares) shared++;
      id = next_packet_id;
      if (offset < 0) begin
        directed_deq[1].push_back(0);
        wait_cycles(-offset);
        send(2, 2, 7, (count - 1) * 128);
      end else begin
        send(2, 2, 7, (count - 1) * 128);
        wait_cycles(offset);
        directed_deq[1].push_back(0);
      end
      wait_port_idle(1);
      wait_ingress_idle();
      lane_wait_evictions(what);
      request = deq_request_cycle[1];
      first_beat = deq_offer_cycle[1];
      verdict = packets[id].verdict_cycle;
      check(deq_first_id[1] == list[0].id, $sformatf("%s: response %0d, expected head %0d", what,
                                                     deq_first_id[1], list[0].id));
      expect_verdict(id, ADMIT_PUSHOUT, 1, 0);
      for (int i = 1; i < count; i++) begin
        expect_state(list[i].id, PKT_EVICTED, what);
        if (lane_evict_cycle.exists(list[i].id) && lane_evict_cycle[list[i].id] > last_event)
          last_event = lane_evict_cycle[list[i].id];
      end
      if (first_beat - 2 <= packets[id].handshake_cycle + 2) head_before++;
      else head_after++;
      check(dispatch_within(packets[id], freed), $sformatf(
            "%s: arrival %0d took cells outside the evicted packets and the head", what, id));
      if (first_beat <= last_event && first_beat + READ_LATENCY >= verdict) begin
        head_overlaps++;
        if (head_shares) head_shared_overlaps++;
      end
      $display("[%0d] %s: request %0d, head's first beat %0d, claim verdict %0d, last event %0d",
               cycle, what, request, first_beat, verdict, last_event);
      drain();
      check_all_free(what);
    end
  end

  // Two records of one cycle on queue 8: the older names the 16 one-cell packets of the
  // window, the younger takes 2 cells beyond it from a 3-cell packet over three one-cell
  // packets, which stay. Served the other way round, the beyond walk would start from the
  // named packets.
  for (int variant = 0; variant < 2; variant++) begin
    sbm_packet list[$];
    int sizes[$];
    int first;
    string what = $sformatf("%s, named and beyond %0d", name, variant);
    for (int k = 0; k < 3; k++) sizes.push_back(1);
    sizes.push_back(3);
    for (int k = 0; k < 16; k++) sizes.push_back(1);
    dispatch_chunk_fill(sizes, list);
    check(sbm_model_queue_window(8) == 16 && sbm_model_queue_tracked(8) == 20, $sformatf(
          "%s: queue 8 has %0d tracked packets, %0d in the window", what,
          sbm_model_queue_tracked(8), sbm_model_queue_window(8)));
    first = next_packet_id;
    send(0, 2, 7, 16 * 128);
    send(1, 3, 7, (variant == 0) ? 2 * 128 : 128);
    wait_ingress_idle();
    lane_wait_evictions(what);
    if (same_cycle(first, 2)) pair_cases++;
    check(same_cycle(first, 2), $sformatf("%s: the two claims were not made in one cycle", what));
    expect_verdict(first, ADMIT_PUSHOUT, 1, 0);
    expect_verdict(first + 1, ADMIT_PUSHOUT, 1, 0);
    for (int i = 4; i < 20; i++) expect_state(list[i].id, PKT_EVICTED, what);
    expect_state(list[3].id, PKT_EVICTED, what);
    for (int i = 0; i < 3; i++) begin
      expect_state(list[i].id, PKT_QUEUED, what);
      if (dispatch_shares_chunk(list[i], list[3]) || dispatch_shares_chunk(list[i], list[4]))
        shared++;
    end
    begin
      sbm_packet survivors[$];
      for (int i = 0; i < 3; i++) survivors.push_back(list[i]);
      dispatch_dequeue_survivors(survivors, what);
    end
    drain();
    check_all_free(what);
  end

  $display("%s: %0d evicted packets shared a chunk with a kept packet of their queue, %0d claims took exactly the evicted cells, %0d new packets of the queue took the survivors' cells",
           name, shared, reused, same_queue_reused);
  $display("%s: heads started %0d times by the claim's decision and %0d times after it, %0d read while the walk ran (%0d sharing a chunk with an evicted packet), %0d named and beyond pairs in one cycle",
           name, head_before, head_after, head_overlaps, head_shared_overlaps, pair_cases);
  dispatch_require(shared >= 4, name, "evicted packets sharing a chunk with a survivor", shared);
  dispatch_require(same_queue_reused >= 3, name, "survivors' cells reused by the same queue",
                   same_queue_reused);
  dispatch_require(head_overlaps >= 3, name, "heads read while the walk ran", head_overlaps);
  dispatch_require(head_shared_overlaps > 0, name,
                   "a head read while the walk ran that shares a chunk with an evicted packet",
                   head_shared_overlaps);
  dispatch_require(pair_cases == 2, name, "named and beyond records of one cycle", pair_cases);
  dispatch_require(head_before > 0 && head_after > 0, name,
                   "heads started both before and after the claim's decision", head_after);
endtask

// reset with records of several cycles waiting and the four lanes walking
int dispatch_reset_victims[8] = '{0, 1, 8, 9, 16, 17, 24, 25};

function automatic int dispatch_waiting_cycles(output int deepest);
  int cycles[$];
  deepest = 0;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    if (lr_claim_verdict[q].size() > deepest) deepest = lr_claim_verdict[q].size();
    foreach (lr_claim_verdict[q][i]) begin
      bit found = 0;
      foreach (cycles[k]) if (cycles[k] == lr_claim_verdict[q][i]) found = 1;
      if (!found) cycles.push_back(lr_claim_verdict[q][i]);
    end
  end
  return cycles.size();
endfunction

task automatic dispatch_check_registers(string what);
  int unsigned value;
  apb_read(REG_FREE_CELLS, value);
  check(value == free_cell_count(), $sformatf("%s: FREE_CELLS reads %0d, expected %0d", what,
                                              value, free_cell_count()));
  foreach (dispatch_reset_victims[i]) begin
    int q = dispatch_reset_victims[i];
    apb_read(REG_QUEUE_LEN + 4 * q, value);
    check(value == queue_cells(q), $sformatf("%s: QUEUE_LEN[%0d] reads %0d, expected %0d", what, q,
                                             value, queue_cells(q)));
    apb_read(REG_PUSHOUTS + 4 * q, value);
    check(value == dispatch_evicted_of_queue[q], $sformatf(
          "%s: PUSHOUTS[%0d] reads %0d, %0d packets evicted since reset", what, q, value,
          dispatch_evicted_of_queue[q]));
  end
  for (int p = 0; p < 4; p++) begin
    int total = 0;
    for (int c = 0; c < 8; c++) total += queue_cells(p * 8 + c);
    apb_read(REG_PORT_LEN + 4 * p, value);
    check(value == total, $sformatf("%s: PORT_LEN[%0d] reads %0d, expected %0d", what, p, value,
                                    total));
  end
endtask

task automatic test_dispatch_reset();
  string name = "dispatch reset";
  int reached_count = 0;
  int most_cycles = 0;
  int most_deep = 0;
  if (!need_cells(1024)) return;
  for (int round = 0; round < 3; round++) begin
    bit reached = 0;
    int found = 0;
    int stop;
    int events;
    int pushouts_before;
    int first;
    string what = $sformatf("%s round %0d", name, round);
    for (int p = 0; p < 4; p++) dispatch_fill_port(p, NUM_CELLS / 4, round + 2 * p);
    lane_settle();
    check(free_cell_count() == 0, $sformatf("%s: %0d cells left free", what, free_cell_count()));
    lr_start();
    dispatch_clear();
    dispatch_start();
    dispatch_burst(16, 4, 7, 0);

    // Reset at a falling edge where claims of three or more verdict cycles are unpaid, one
    // queue has claims of two or more cycles, so a record waits behind a walk, and every lane
    // carried an event in the last 16 cycles. Later rounds reset at a later such edge.
    stop = cycle + 3000;
    while (cycle < stop && !reached) begin
      int deepest;
      int waiting;
      bit lanes = 1;
      @(negedge clk);
      waiting = dispatch_waiting_cycles(deepest);
      for (int k = 0; k < NUM_PIPES; k++) if (cycle + 1 - dispatch_lane_last[k] > 16) lanes = 0;
      if (waiting >= 3 && deepest >= 2 && lanes && found++ >= 2 * round) begin
        reached = 1;
        if (waiting > most_cycles) most_cycles = waiting;
        if (deepest > most_deep) most_deep = deepest;
        $display("[%0d] %s: reset with claims of %0d verdict cycles unpaid, up to %0d on one queue, %0d claimed packets unevicted, last events of lanes %0d/%0d/%0d/%0d",
                 cycle, what, waiting, deepest, sbm_model_count(COUNT_PENDING_EVICTIONS),
                 dispatch_lane_last[0], dispatch_lane_last[1], dispatch_lane_last[2],
                 dispatch_lane_last[3]);
      end
    end
    check(lr_errors == 0, $sformatf("%s: %0d events or lengths no claim explains", what,
                                    lr_errors));
    check(reached, $sformatf(
          "%s: not reached, no edge with claims of three verdict cycles waiting and four lanes walking",
          what));
    if (reached) reached_count++;
    dispatch_print(what);
    lane_reset_and_check(what);
    wait_cycles(READ_LATENCY + FREE_SETTLE);

    // The same queues take the same packets again, with the commit numbers of before the reset,
    // and stay full without a push-out. A record or walk kept through the reset would evict them.
    begin
      int free_cells = free_cell_count();
      int used = 0;
      for (int p = 0; p < 4; p++) begin
        used += dispatch_irregular(p, 0, 40, round + 2 * p);
        used += dispatch_irregular(p, 1, 24, round + 2 * p + 1);
      end
      wait_ingress_idle();
      fill_queue(0, 2, free_cells - used, 8);
    end
    lane_settle();
    check(free_cell_count() == 0, $sformatf("%s: %0d cells free after the refill", what,
                                            free_cell_count()));
    events = evict_events;
    wait_cycles(START_WINDOW);
    check(evict_events == events, $sformatf("%s: %0d eviction events with no claim after the reset",
                                            what, evict_events - events));
    check(sbm_model_count(COUNT_PENDING_EVICTIONS) == 0, $sformatf(
          "%s: the model holds %0d claimed packets with no push-out since the reset", what,
          sbm_model_count(COUNT_PENDING_EVICTIONS)));
    dispatch_check_registers($sformatf("%s, refilled", what));

    // Claims on the same queues again, port 0 the longest. Older records of the first cycle
    // name the window of queue 0 and a younger one claims beyond it.
    pushouts_before = pushout_verdicts;
    dispatch_clear();
    dispatch_start();
    first = next_packet_id;
    for (int p = 0; p < NUM_PIPES; p++)
      send(p, 4 + p, 7, ((dispatch_newest_cells(0, 16) + 23) / 4) * 128);
    wait_ingress_idle();
    check(same_cycle(first, 4) && packets[first+3].code == ADMIT_PUSHOUT &&
          packets[first+3].victim_port == 0 && packets[first+3].victim_class == 0, $sformatf(
          "%s: the four claims on queue 0 were not made in one cycle", what));
    dispatch_burst(16, 4, 7, 0);
    wait_ingress_idle();
    lane_wait_evictions(what);
    dispatch_on = 0;
    check(pushout_verdicts > pushouts_before, $sformatf("%s: no push-out after the reset", what));
    dispatch_require(dispatch_beyond_after_older > 0, what,
                     "a beyond claim after an older record of its cycle, after the reset",
                     dispatch_beyond_after_older);
    dispatch_check_registers($sformatf("%s, claimed again", what));
    drain();
    check_all_free(what);
  end
  $display("%s: %0d of 3 rounds reset with records waiting, at most %0d verdict cycles unpaid and %0d on one queue",
           name, reached_count, most_cycles, most_deep);
endtask

function automatic bit is_dispatch_test(string name);
  case (name)
    "claims_order_mixed", "shared_chunk_eviction", "dispatch_reset": return 1;
    default: return 0;
  endcase
endfunction

task automatic run_dispatch_test(string name);
  $display("[%0d] test %s, NUM_CELLS %0d, READ_LATENCY %0d, PUSHOUT %0d", cycle, name, NUM_CELLS,
           READ_LATENCY, PUSHOUT);
  case (name)
    "claims_order_mixed": test_claims_order_mixed();
    "shared_chunk_eviction": test_shared_chunk_eviction();
    "dispatch_reset": test_dispatch_reset();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
  finish_test();
endtask
