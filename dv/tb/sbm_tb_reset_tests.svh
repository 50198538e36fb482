// ports seen around each reset, counted per trial
bit reset_watch = 0;
int reset_clock = 0;
int reset_low_cycles = 0;
int reset_desc_ready_high = 0;
int reset_deq_ready_high = 0;
int reset_apb_ready_high = 0;
int reset_valid_high = 0;
int reset_status_early = 0;
int reset_status_late = 0;
int reset_status_wrong = 0;
int reset_first_high = -1;
int reset_desc_rise = -1;
int reset_deq_rise = -1;
int reset_first_beats[NUM_PORTS];

// Cycle N is the one that ends at the edge where the testbench's count becomes N, so at the
// falling edge inside it the count still reads N - 1.
always @(posedge clk) begin : reset_monitor
  bit valid;
  bit done;
  reset_clock++;
  if (reset_watch) begin
    valid = m_verdict_valid != 0 || m_wr_valid != 0 || m_deq_valid != 0 || m_evict_valid != 0;
    if (!rst_n) begin
      reset_low_cycles++;
      if (s_desc_ready != 0) reset_desc_ready_high++;
      if (s_deq_ready != 0) reset_deq_ready_high++;
      if (s_apb_pready) reset_apb_ready_high++;
      if (valid) reset_valid_high++;
      reset_first_high = -1;
      reset_desc_rise = -1;
      reset_deq_rise = -1;
    end else begin
      if (reset_first_high < 0) reset_first_high = reset_clock;
      if (valid && reset_desc_rise < 0 && reset_deq_rise < 0 && s_desc_ready == 0 &&
          s_deq_ready == 0)
        reset_valid_high++;

      // STATUS[0] against the cycle in which the readies must rise
      if (s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite &&
          s_apb_paddr == REG_STATUS) begin
        done = reset_clock >= reset_first_high + NUM_CELLS / 64 + 1;
        if (done) reset_status_late++;
        else reset_status_early++;
        if (s_apb_prdata[0] != done) reset_status_wrong++;
      end
      if (reset_desc_rise < 0 && s_desc_ready == 4'hF) reset_desc_rise = reset_clock;
      if (reset_deq_rise < 0 && s_deq_ready == 8'hFF) reset_deq_rise = reset_clock;
      for (int j = 0; j < NUM_PORTS; j++)
        if (m_deq_valid[j] && m_deq_ready[j] && m_deq_first[j]) reset_first_beats[j]++;
    end
  end
end

// failures counted over the trials of a test, each checked once at its end
int reset_trials = 0;
int reset_bad_readies = 0;
int reset_bad_valids = 0;
int reset_bad_sweeps = 0;
int reset_bad_apb_cycles = 0;
int reset_bad_apb_effects = 0;
int reset_bad_descriptors = 0;
int reset_bad_requests = 0;
int reset_bad_status = 0;

function automatic void reset_clear_counts();
  reset_trials = 0;
  reset_bad_readies = 0;
  reset_bad_valids = 0;
  reset_bad_sweeps = 0;
  reset_bad_apb_cycles = 0;
  reset_bad_apb_effects = 0;
  reset_bad_descriptors = 0;
  reset_bad_requests = 0;
  reset_bad_status = 0;
endfunction

function automatic void reset_start_trial();
  reset_low_cycles = 0;
  reset_desc_ready_high = 0;
  reset_deq_ready_high = 0;
  reset_apb_ready_high = 0;
  reset_valid_high = 0;
  reset_status_early = 0;
  reset_status_late = 0;
  reset_status_wrong = 0;
  for (int j = 0; j < NUM_PORTS; j++) reset_first_beats[j] = 0;
  reset_watch = 1;
  reset_trials++;
endfunction

// to the falling edge inside cycle target, called at a falling edge before it
task automatic reset_in_cycle(int target);
  while (cycle < target - 1) @(negedge clk);
  check(cycle == target - 1, $sformatf("reset schedule: cycle %0d already past", target));
endtask

// rst_n low in cycles low_cycle to low_cycle + length - 1, so that the first edge to sample
// it low ends cycle low_cycle
task automatic reset_pulse(int low_cycle, int length);
  reset_in_cycle(low_cycle - 1);
  @(posedge clk);
  rst_n <= 1'b0;
  @(negedge clk);
  forget_state();
  in_reset = 1;
  reset_in_cycle(low_cycle + length - 1);
  @(posedge clk);
  rst_n <= 1'b1;
endtask

// An APB master that is not reset with the block: it holds the transfer through any reset
// until pready. done_cycle is the access cycle in which the transfer completed.
task automatic reset_apb_held(input bit write, input int setup_cycle, input int address,
                              input int unsigned wdata, output int unsigned rdata,
                              output bit error, output int done_cycle);
  reset_in_cycle(setup_cycle);
  apb_release = 0;
  s_apb_psel = 1'b1;
  s_apb_penable = 1'b0;
  s_apb_pwrite = write;
  s_apb_paddr = address;
  s_apb_pwdata = wdata;
  s_apb_pstrb = write ? 4'hF : 4'h0;
  @(negedge clk);
  s_apb_penable = 1'b1;
  done_cycle = setup_cycle + 1;
  forever begin
    @(posedge clk);
    if (s_apb_pready) break;
    if (done_cycle > setup_cycle + 64) begin
      done_cycle = -1;
      break;
    end
    done_cycle++;
  end
  rdata = s_apb_prdata;
  error = s_apb_pslverr;
  apb_release_strobes = 0;
  apb_release = 1;
endtask

// Back-to-back reads of STATUS from gap cycles after the held transfer until one shows the
// sweep done. Odd and even gaps between trials put a completion in the cycle before the rise.
task automatic reset_poll_status(int gap);
  int unsigned value;
  bit error;
  wait_cycles(gap);
  for (int k = 0; k < NUM_CELLS / 64 + 4; k++) begin
    apb_access(0, REG_STATUS, 0, value, error);
    if (value[0]) break;
  end

  // Wait out the edge, so that the bus returns to idle before the next access starts and the
  // monitor has counted the last read.
  wait_cycles(1);
endtask

// readies, valids, STATUS and the sweep of the trial's reset, whose first cycle with rst_n high is r
task automatic reset_check_trial(string name, int r);
  int rise = r + NUM_CELLS / 64 + 1;
  while (reset_desc_rise < 0 || reset_deq_rise < 0) @(negedge clk);
  wait_initialization();
  if (reset_desc_ready_high + reset_deq_ready_high + reset_apb_ready_high != 0) begin
    reset_bad_readies++;
    $display("[%0d] %s trial %0d: of %0d cycles with rst_n low, s_desc_ready high in %0d, s_deq_ready in %0d, s_apb_pready in %0d",
             cycle, name, reset_trials, reset_low_cycles, reset_desc_ready_high,
             reset_deq_ready_high, reset_apb_ready_high);
  end
  if (reset_valid_high != 0) begin
    reset_bad_valids++;
    $display("[%0d] %s trial %0d: a valid output high in %0d cycles from the first with rst_n low until the readies rose",
             cycle, name, reset_trials, reset_valid_high);
  end
  if (reset_status_wrong != 0 || reset_status_early == 0 || reset_status_late == 0) begin
    reset_bad_status++;
    $display("[%0d] %s trial %0d: STATUS[0] wrong in %0d of %0d reads before cycle %0d and %0d from it",
             cycle, name, reset_trials, reset_status_wrong, reset_status_early, rise,
             reset_status_late);
  end
  if (reset_first_high != r || reset_desc_rise != rise || reset_deq_rise != rise) begin
    reset_bad_sweeps++;
    $display("[%0d] %s trial %0d: rst_n high from cycle %0d, descriptor ready rose in %0d and dequeue ready in %0d, expected %0d and %0d",
             cycle, name, reset_trials, reset_first_high, reset_desc_rise, reset_deq_rise, r,
             rise);
  end
endtask

// a held write must complete in the second cycle with rst_n high and take effect
task automatic reset_check_write(string name, int r, int done_cycle, bit error,
                                 int unsigned value);
  int unsigned readback;
  if (done_cycle != r + 1 || error) begin
    reset_bad_apb_cycles++;
    $display("[%0d] %s trial %0d: write held through reset completed in cycle %0d with pslverr %0b, rst_n high from %0d, expected cycle %0d",
             cycle, name, reset_trials, done_cycle, error, r, r + 1);
  end
  apb_read(REG_IRQ_ENABLE, readback);
  if (readback != value) begin
    reset_bad_apb_effects++;
    $display("[%0d] %s trial %0d: IRQ_ENABLE reads 0x%0x after the held write of 0x%0x", cycle,
             name, reset_trials, readback, value);
  end
  apb_write(REG_IRQ_ENABLE, 0, 0);
endtask

function automatic void reset_report(string name);
  $display("%s: %0d trials", name, reset_trials);
  check(reset_trials > 0, $sformatf("%s: no trial ran", name));
  check(reset_bad_readies == 0, $sformatf("%s: a ready output high with rst_n low in %0d of %0d trials",
                                          name, reset_bad_readies, reset_trials));
  check(reset_bad_valids == 0, $sformatf(
        "%s: a valid output high with rst_n low or before the readies rose in %0d of %0d trials",
        name, reset_bad_valids, reset_trials));
  check(reset_bad_status == 0, $sformatf(
        "%s: STATUS[0] off the sweep's end, or not read on both sides of it, in %0d of %0d trials",
        name, reset_bad_status, reset_trials));
  check(reset_bad_sweeps == 0, $sformatf("%s: readies rose off the sweep's cycle in %0d of %0d trials",
                                         name, reset_bad_sweeps, reset_trials));
  check(reset_bad_apb_cycles == 0, $sformatf(
        "%s: a held APB write completed off its cycle in %0d of %0d trials", name,
        reset_bad_apb_cycles, reset_trials));
  check(reset_bad_apb_effects == 0, $sformatf(
        "%s: a held APB write had no effect in %0d of %0d trials", name, reset_bad_apb_effects,
        reset_trials));
  check(reset_bad_descriptors == 0, $sformatf(
        "%s: a held descriptor was not taken once after the sweep in %0d of %0d trials", name,
        reset_bad_descriptors, reset_trials));
  check(reset_bad_requests == 0, $sformatf(
        "%s: a held request got no single response after the sweep in %0d of %0d trials", name,
        reset_bad_requests, reset_trials));
endfunction

// IRQ_ENABLE written with its access phase one or two cycles before rst_n rises
task automatic test_reset_apb_in_reset();
  string name = "reset_apb_in_reset";
  reset_clear_counts();
  for (int length = 3; length <= 6; length++) begin
    for (int offset = 1; offset <= 2; offset++) begin
      int low_cycle;
      int r;
      int unsigned value = $urandom_range(7, 1);
      int unsigned rdata;
      bit error;
      int done_cycle;
      @(negedge clk);
      low_cycle = cycle + 4;
      r = low_cycle + length;
      reset_start_trial();
      fork
        reset_pulse(low_cycle, length);
        reset_apb_held(1, r - offset - 1, REG_IRQ_ENABLE, value, rdata, error, done_cycle);
      join
      reset_poll_status(reset_trials % 2);
      reset_check_trial(name, r);
      reset_check_write(name, r, done_cycle, error, value);
      reset_watch = 0;
    end
  end
  reset_report(name);
endtask

// the setup phase in the last cycle with rst_n low, the access phase in the first with it high
task automatic test_reset_apb_setup();
  string name = "reset_apb_setup";
  reset_clear_counts();
  for (int length = 3; length <= 6; length++) begin
    int low_cycle;
    int r;
    int unsigned value = $urandom_range(7, 1);
    int unsigned rdata;
    bit error;
    int done_cycle;
    @(negedge clk);
    low_cycle = cycle + 4;
    r = low_cycle + length;
    reset_start_trial();
    fork
      reset_pulse(low_cycle, length);
      reset_apb_held(1, r - 1, REG_IRQ_ENABLE, value, rdata, error, done_cycle);
    join
    reset_poll_status(reset_trials % 2);
    reset_check_trial(name, r);
    reset_check_write(name, r, done_cycle, error, value);
    reset_watch = 0;
  end
  reset_report(name);
endtask

// A descriptor, a dequeue request and the access phase of an APB write in the cycle whose
// closing edge is the first to sample rst_n low, on an idle block. Each source holds its
// transfer through the reset, so each must be taken once after it.
task automatic test_reset_edge_handshakes();
  string name = "reset_edge_handshakes";
  int lengths[4] = '{2, 3, 4, 6};
  reset_clear_counts();
  foreach (lengths[k]) begin
    int length = lengths[k];
    int pipe = k % NUM_PIPES;
    int port = (2 * k + 1) % NUM_PORTS;
    int cls = $urandom_range(7);
    int low_cycle;
    int r;
    int unsigned value = $urandom_range(7, 1);
    int unsigned rdata;
    bit error;
    int done_cycle;
    int taken = 0;
    int taken_id = 0;
    wait_ingress_idle();
    while (deq_busy[port] || s_deq_valid[port]) @(posedge clk);
    wait_cycles(4);
    @(negedge clk);
    low_cycle = cycle + 4;
    r = low_cycle + length;
    reset_start_trial();
    fork
      reset_pulse(low_cycle, length);
      reset_apb_held(1, low_cycle - 1, REG_IRQ_ENABLE, value, rdata, error, done_cycle);
      begin
        // drive_inputs presents both at the edge that starts the first cycle with rst_n low
        reset_in_cycle(low_cycle - 1);
        check(s_desc_ready[pipe] && s_deq_ready[port], $sformatf(
              "%s trial %0d: the block is not ready before the reset", name, reset_trials));
        send(pipe, 2 + k, cls, 64 * (k + 1));
        directed_deq[port].push_back(cls);
      end
    join
    reset_poll_status(reset_trials % 2);
    reset_check_trial(name, r);
    reset_check_write(name, r, done_cycle, error, value);
    wait_ingress_idle();
    while (deq_busy[port] || s_deq_valid[port] || directed_deq[port].size() != 0) @(posedge clk);
    wait_cycles(8);

    foreach (packets[id]) begin
      if (packets[id].pipe == pipe && packets[id].handshake_cycle >= r) begin
        taken++;
        taken_id = id;
      end
    end
    if (taken != 1 || packets[taken_id].queue != (2 + k) * 8 + cls ||
        packets[taken_id].length != 64 * (k + 1) || packets[taken_id].code != ADMIT ||
        packets[taken_id].handshake_cycle != reset_desc_rise) begin
      reset_bad_descriptors++;
      $display("[%0d] %s trial %0d: %0d descriptors taken on pipe %0d after the reset, the last in cycle %0d with code %0d, ready rose in %0d",
               cycle, name, reset_trials, taken, pipe, taken ? packets[taken_id].handshake_cycle : -1,
               taken ? packets[taken_id].code : -1, reset_desc_rise);
    end
    if (deq_request_cycle[port] != reset_deq_rise || reset_first_beats[port] != 1) begin
      reset_bad_requests++;
      $display("[%0d] %s trial %0d: port %0d request taken in cycle %0d (ready rose in %0d), %0d responses",
               cycle, name, reset_trials, port, deq_request_cycle[port], reset_deq_rise,
               reset_first_beats[port]);
    end
    reset_watch = 0;
    drain();
  end
  reset_report(name);
endtask

// Push-out traffic on a small buffer, then rst_n low for exactly one cycle with the buffer
// full and evictions in flight. Every check of the ports holds throughout, a read set up in the
// first cycle with rst_n high takes no wait state, and the counters count only the traffic
// after the reset.
task automatic test_reset_one_cycle();
  string name = "reset_one_cycle";
  if (PUSHOUT == 0) begin
    check(0, $sformatf("%s needs the push-out build", name));
    return;
  end
  reset_clear_counts();
  for (int round = 0; round < 3; round++) begin
    int traffic = $urandom_range(1500, 300);
    int start;
    int low_cycle;
    int r;
    int pending;
    int unsigned rdata;
    bit error;
    int done_cycle;
    length_mode = 1;
    port_mode = 2;
    desc_random = 1;
    desc_load = 90;
    malformed_percent = 2;
    deq_random = 1;
    deq_load = 10;
    for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 70;
    for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 80;
    wait_cycles(traffic);

    // the reset falls in a cycle after an eviction, with claimed packets still unevicted
    start = cycle;
    @(negedge clk);
    while (!(sbm_model_free() < MAX_CELLS && last_evict_cycle == cycle &&
             sbm_model_count(COUNT_PENDING_EVICTIONS) > 0) && cycle < start + 20000)
      @(negedge clk);
    pending = sbm_model_count(COUNT_PENDING_EVICTIONS);
    check(cycle < start + 20000, $sformatf(
          "%s round %0d: no cycle with a full buffer, an eviction and claims left", name, round));
    $display("[%0d] %s round %0d: reset after %0d cycles of traffic, %0d free cells, %0d claimed packets not yet evicted",
             cycle, name, round, cycle - start + traffic, sbm_model_free(), pending);
    low_cycle = cycle + 2;
    r = low_cycle + 1;
    reset_start_trial();
    fork
      reset_pulse(low_cycle, 1);
      reset_apb_held(0, r, REG_ID, 0, rdata, error, done_cycle);
    join
    reset_poll_status(reset_trials % 2);
    if (done_cycle != r + 1 || error || rdata != ID_VALUE) begin
      reset_bad_apb_cycles++;
      $display("[%0d] %s round %0d: read of ID set up in cycle %0d completed in cycle %0d with 0x%08x, pslverr %0b",
               cycle, name, round, r, done_cycle, rdata, error);
    end
    reset_check_trial(name, r);
    reset_watch = 0;
    wait_cycles($urandom_range(1500, 300));
    desc_random = 0;
    deq_random = 0;
    malformed_percent = 0;
    drain();
    check_all_free($sformatf("%s round %0d", name, round));
    compare_counters($sformatf("%s round %0d", name, round));
  end
  reset_report(name);
endtask

function automatic bit is_reset_test(string name);
  case (name)
    "reset_apb_in_reset", "reset_apb_setup", "reset_edge_handshakes", "reset_one_cycle": return 1;
    default: return 0;
  endcase
endfunction

task automatic run_reset_test(string name);
  $display("[%0d] test %s, NUM_CELLS %0d, READ_LATENCY %0d, PUSHOUT %0d", cycle, name, NUM_CELLS,
           READ_LATENCY, PUSHOUT);
  case (name)
    "reset_apb_in_reset": test_reset_apb_in_reset();
    "reset_apb_setup": test_reset_apb_setup();
    "reset_edge_handshakes": test_reset_edge_handshakes();
    "reset_one_cycle": test_reset_one_cycle();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
  finish_test();
endtask
