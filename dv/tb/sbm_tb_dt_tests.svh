function automatic bit need_drop_tail();
  check(PUSHOUT == 0, $sformatf("test %s needs the drop-tail build", test_name));
  return PUSHOUT == 0;
endfunction

function automatic int threshold_of(int free, int exponent);
  return (exponent >= 0) ? free << exponent : free >> -exponent;
endfunction

// exact drop-tail verdict; valid only with no read, frees or arrivals pending
function automatic int dt_expected(int port, int cls, int cells);
  int queue = port * 8 + cls;
  int free = free_cell_count();
  int length = queue_cells(queue);
  int held = 0;
  int visible;
  for (int q = 0; q < NUM_QUEUES; q++)
  if (q != queue && resv_shadow[q%8] > queue_cells(q)) held += resv_shadow[q%8] - queue_cells(q);
  visible = free - held;
  if (visible < 0) visible = 0;
  if (visible >= cells && (length + cells <= resv_shadow[cls] || length + cells <= threshold_of(
          free, alpha_shadow[cls]
      )))
    return ADMIT;
  return DROP_THRESHOLD;
endfunction

// one descriptor with its verdict predicted from the scoreboard state
task automatic dt_send_check(int pipe, int port, int cls, int cells, output int code);
  int expected;
  int id;
  wait_cycles(8);
  expected = dt_expected(port, cls, cells);
  send_and_wait(pipe, port, cls, cells * 128 - $urandom_range(127), id);
  code = packets[id].code;
  check(code == expected, $sformatf(
        "packet %0d of %0d cells to queue %0d: code %0d, expected %0d (length %0d, F %0d, alpha %0d)",
        id,
        cells,
        port * 8 + cls,
        code,
        expected,
        queue_cells(
            port * 8 + cls
        ) - ((code == ADMIT) ? cells : 0),
        free_cell_count() + ((code == ADMIT) ? cells : 0),
        alpha_shadow[cls]
        ));
endtask

// fill one queue until it keeps being refused, then top it up cell by cell
task automatic dt_fill_to_threshold(int port, int cls, int cells, output int admits,
                                    output int drops);
  int code;
  int refused = 0;
  admits = 0;
  drops  = 0;
  while (refused < 2) begin
    dt_send_check(admits % NUM_PIPES, port, cls, cells, code);
    if (code == ADMIT) admits++;
    else begin
      drops++;
      refused++;
    end
  end
  refused = 0;
  while (refused < 2) begin
    dt_send_check(drops % NUM_PIPES, port, cls, 1, code);
    if (code == ADMIT) admits++;
    else begin
      drops++;
      refused++;
    end
  end
endtask

function automatic int verdicts_of(int code);
  int count = 0;
  foreach (packets[id]) if (packets[id].code == code) count++;
  return count;
endfunction

bit background_dequeue = 0;

// lowest free count seen by the model while the flag is set
bit watch_free = 0;
int lowest_free = 0;

task automatic start_free_watch();
  lowest_free = NUM_CELLS;
  watch_free  = 1;
  fork
    while (watch_free) begin
      @(posedge clk);
      if (sbm_model_count(COUNT_FREE_CELLS) < lowest_free)
        lowest_free = sbm_model_count(COUNT_FREE_CELLS);
    end
  join_none
endtask

task automatic dt_final_checks();
  check(evict_events == 0, $sformatf("%0d eviction events in the drop-tail build", evict_events));
  check(verdicts_of(ADMIT_PUSHOUT) == 0 && verdicts_of(DROP_POLICY) == 0,
        "push-out verdict codes in the drop-tail build");
  restore_for_leak_check();
endtask

task automatic test_dt_smoke();
  int unsigned value;
  int admits;
  int drops;
  clear_shadows();
  if (!need_drop_tail()) return;
  apb_read(REG_BUILD, value);
  check(value[0] == 1'b0, $sformatf("BUILD reads 0x%08x in the drop-tail build", value));
  for (int k = 0; k < 16; k++) begin
    int length = (k % 4 == 0) ? 64 : (k % 4 == 1) ? 129 : (k % 4 == 2) ? MAX_LENGTH : 1 + k * 300;
    send(k % NUM_PIPES, k % NUM_PORTS, k / 2, length);
  end
  wait_ingress_idle();
  settle();
  foreach (packets[id])
    check(packets[id].code == ADMIT, $sformatf("packet %0d code %0d", id, packets[id].code));
  drain();

  // one queue against the default alpha of 1
  dt_fill_to_threshold(1, 2, MAX_CELLS, admits, drops);
  check(admits > 0 && drops > 0, $sformatf(
        "queue 10 filled with %0d admits and %0d drops", admits, drops));
  apb_read(REG_QUEUE_LEN + 4 * 10, value);
  check(value == queue_cells(10), $sformatf(
        "QUEUE_LEN[10] reads %0d, expected %0d", value, queue_cells(10)));
  check(2 * queue_cells(10) <= NUM_CELLS, $sformatf(
        "queue of %0d cells exceeds alpha 1 with %0d cells free", queue_cells(10), free_cell_count()
        ));
  drain();
  dt_final_checks();
endtask

// every class at one exponent: two queues filled exactly, then random traffic
task automatic test_dt_alpha(int exponent);
  int admits;
  int drops;
  int cells = (NUM_CELLS / 128 > 2) ? NUM_CELLS / 128 : 2;
  int threshold_drops = verdicts_of(DROP_THRESHOLD);
  clear_shadows();
  if (!need_drop_tail()) return;
  for (int c = 0; c < 8; c++) set_alpha(c, exponent);
  for (int round = 0; round < 2; round++) begin
    int port = 3 + round;
    int cls = 5 - 3 * round;
    dt_fill_to_threshold(port, cls, cells, admits, drops);
    $display("[%0d] alpha %0d: queue %0d holds %0d cells, %0d free", cycle, exponent,
             port * 8 + cls, queue_cells(port * 8 + cls), free_cell_count());
    check(admits > 0 && drops > 0, $sformatf(
          "alpha %0d: %0d admits, %0d drops", exponent, admits, drops));
    if (exponent < 0)
      check(queue_cells(port * 8 + cls) <= NUM_CELLS >> -exponent, $sformatf(
            "alpha %0d: queue holds %0d cells", exponent, queue_cells(port * 8 + cls)));
  end
  if (exponent > 0)
    check(free_cell_count() < cells, $sformatf(
          "alpha %0d: %0d cells left free by two queues", exponent, free_cell_count()));
  drain();

  start_free_watch();
  length_mode = 1;
  port_mode   = 2;
  random_traffic(6000, 80, 90, 60, 20);
  length_mode = 0;
  port_mode   = 0;
  random_traffic(6000, 70, 70, 70, 50);
  watch_free = 0;
  check(verdicts_of(DROP_THRESHOLD) > threshold_drops + drops, "random traffic never dropped");
  $display("alpha %0d: lowest free count %0d", exponent, lowest_free);
  drain();
  dt_final_checks();
endtask

task automatic test_dt_random(int cycles);
  int threshold_drops;
  clear_shadows();
  if (!need_drop_tail()) return;
  start_free_watch();
  length_mode = 1;
  port_mode   = 0;
  random_traffic(cycles / 4, 50, 90, 90, 60);

  // random alphas and a small reservation
  for (int c = 0; c < 8; c++) set_alpha(c, $urandom_range(8) - 4);
  set_resv($urandom_range(7), NUM_CELLS / 256);
  port_mode   = 2;
  length_mode = 0;
  random_traffic(cycles / 4, 80, 80, 70, 30);
  port_mode   = 1;
  length_mode = 3;
  random_traffic(cycles / 4, 90, 95, 40, 0);
  for (int k = 0; k < 60 && lowest_free > NUM_CELLS / 8; k++) random_traffic(1000, 90, 100, 40, 0);
  for (int c = 0; c < 8; c++) set_alpha(c, 0);
  port_mode = 0;
  malformed_percent = 2;
  random_traffic(cycles / 4, 70, 60, 60, 50);
  malformed_percent = 0;
  watch_free = 0;
  threshold_drops = verdicts_of(DROP_THRESHOLD);
  $display("dt_random: %0d admits, %0d threshold drops, lowest free count %0d", verdicts_of(ADMIT),
           threshold_drops, lowest_free);
  check(threshold_drops > 0, "the threshold never dropped");
  check(lowest_free <= NUM_CELLS / 8, $sformatf(
        "buffer never filled, lowest free count %0d", lowest_free));
  drain();
  dt_final_checks();
endtask

// reserved queues get their minimum while other queues hold the rest
task automatic test_dt_resv();
  int code;
  int id;
  int resv_high = NUM_CELLS / 64;
  int resv_mid = NUM_CELLS / 128;
  int guaranteed[$];
  int drops_before_load;
  clear_shadows();
  if (!need_drop_tail() || !need_cells(1024)) return;
  set_resv(7, resv_high);
  set_resv(3, resv_mid);
  wait_cycles(8);

  // flood the unreserved classes until they are refused
  for (int size = MAX_CELLS; size >= 1; size = size / 8) begin
    for (int k = 0; k < 4 * NUM_CELLS / size; k++) begin
      int cls = k % 6;
      send(k % NUM_PIPES, (k / 6) % NUM_PORTS, (cls >= 3) ? cls + 1 : cls, size * 128);
    end
    wait_ingress_idle();
  end
  settle();
  wait_cycles(8);
  $display("[%0d] dt_resv: %0d cells free after the flood, %0d reserved", cycle, free_cell_count(),
           8 * (resv_high + resv_mid));
  check(free_cell_count() >= 8 * (resv_high + resv_mid), $sformatf(
        "flood left %0d cells free, below the %0d reserved",
        free_cell_count(),
        8 * (resv_high + resv_mid)
        ));
  check(free_cell_count() < 8 * (resv_high + resv_mid) + 8, $sformatf(
        "flood stopped with %0d cells free, reservations should have held it", free_cell_count()));

  // every reserved queue takes its minimum, then the exact rule goes on
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int part = 0; part < 2; part++) begin
      dt_send_check(port % NUM_PIPES, port, 7, resv_high / 2, code);
      check(code == ADMIT, $sformatf("class 7 on port %0d refused inside its reservation", port));
    end
    dt_send_check(port % NUM_PIPES, port, 3, resv_mid, code);
    check(code == ADMIT, $sformatf("class 3 on port %0d refused inside its reservation", port));
  end
  for (int k = 0; k < 8; k++) dt_send_check(k % NUM_PIPES, k, (k % 2) ? 7 : 0, 1, code);
  drain();

  // the same guarantee with random load on class 0 and its dequeues running
  class_mode = 1;
  fixed_class = 0;
  desc_random = 1;
  desc_load = 80;
  length_mode = 0;
  background_dequeue = 1;
  drops_before_load = verdicts_of(DROP_THRESHOLD);
  fork
    while (background_dequeue) begin
      @(posedge clk);
      for (int j = 0; j < NUM_PORTS; j++)
      if (directed_deq[j].size() == 0 && $urandom_range(99) < 3) directed_deq[j].push_back(0);
    end
  join_none
  wait_cycles(2000);

  // reserved queues are never dequeued here, because a dequeue start raises U and a stale
  // snapshot of it may then let class 0 take held-back cells
  for (int round = 0; round < 2; round++) begin
    int cls = (round == 0) ? 7 : 3;
    int cells = (round == 0) ? resv_high : resv_mid;
    for (int port = 0; port < NUM_PORTS; port++) begin
      check(queue_cells(port * 8 + cls) == 0, $sformatf("queue %0d not empty", port * 8 + cls));

      // space the arrivals past the reservation snapshot so each sees the last one
      wait_cycles(8 + $urandom_range(40));
      send_and_wait_loaded(port % NUM_PIPES, port, cls, cells * 128 - $urandom_range(127), id);
      guaranteed.push_back(id);
    end
    wait_cycles(500);
  end
  desc_random = 0;
  background_dequeue = 0;
  class_mode = 0;
  foreach (guaranteed[k])
    check(packets[guaranteed[k]].code == ADMIT, $sformatf(
          "packet %0d inside its class reservation under load got code %0d",
          guaranteed[k],
          packets[guaranteed[k]].code
          ));
  check(verdicts_of(DROP_THRESHOLD) > drops_before_load, "class 0 load never dropped");
  drain();
  dt_final_checks();
endtask

// a directed descriptor while the random driver keeps the other pipes busy
task automatic send_and_wait_loaded(int pipe, int port, int cls, int length, output int packet_id);
  send(pipe, port, cls, length);
  @(posedge clk);
  while (directed_desc[pipe].size() != 0 || !(s_desc_valid[pipe] && s_desc_ready[pipe]))
    @(posedge clk);

  // the scoreboard names the packet at this edge, so look after it
  @(negedge clk);
  packet_id = desc_packet_id[pipe];
  check(packets[packet_id].queue == port * 8 + cls && packets[packet_id].length == length,
        $sformatf("pipe %0d handshake not the directed descriptor", pipe));
  while (packets[packet_id].code < 0) @(posedge clk);
endtask

// alphas and reservations rewritten while traffic runs
task automatic test_dt_config_midtraffic();
  int writes = 0;
  int refused = 0;
  int stop;
  clear_shadows();
  if (!need_drop_tail()) return;
  start_free_watch();
  length_mode = 1;
  port_mode = 2;
  desc_random = 1;
  desc_load = 85;
  deq_random = 1;
  deq_load = 25;
  for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 85;
  for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 70;
  stop = cycle + 20000;
  while (cycle < stop) begin
    int pick = $urandom_range(99);
    int cls = $urandom_range(7);
    wait_cycles($urandom_range(40));
    if (pick < 45) begin
      set_alpha(cls, $urandom_range(8) - 4);
    end else if (pick < 80) begin
      int room = NUM_CELLS / 8 - (resv_total() - resv_shadow[cls]);
      set_resv(cls, $urandom_range((room < NUM_CELLS / 32) ? room : NUM_CELLS / 32));
    end else if (pick < 90) begin
      csr_write(REG_ALPHA + 4 * cls, $urandom_range(11, 5), 4'hF, 1);
      refused++;
    end else begin
      set_resv(cls, NUM_CELLS / 8 - (resv_total() - resv_shadow[cls]) + 1 + $urandom_range(50));
      refused++;
    end
    writes++;
    if (pick >= 45 && pick < 80 && $urandom_range(3) == 0) port_mode = $urandom_range(2);
  end
  desc_random = 0;
  deq_random  = 0;
  watch_free  = 0;
  quiesce();
  check_config("after writes under traffic");
  $display("dt_config_midtraffic: %0d writes, %0d refused, %0d threshold drops, lowest free %0d",
           writes, refused, verdicts_of(DROP_THRESHOLD), lowest_free);
  check(verdicts_of(DROP_THRESHOLD) > 0, "the threshold never dropped");
  check(refused > 0, "no refused write under traffic");
  drain();
  dt_final_checks();
endtask
