`include "sbm_defs.vh"

module tb_free_cells_bench #(
    parameter int NUM_CELLS = 256
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int COUNT_W = CELL_W + 1;
  localparam int FREE_W = `SBM_FREE_W(CELL_W);
  localparam int PIPES = 4;
  localparam int SOURCES = 9;
  localparam int LATENCY = 3;
  localparam int WATCHDOG = 400;

  typedef enum int {
    CELL_FREE,
    CELL_OWNED,
    CELL_FREEING
  } cell_state_e;

  logic                rst_n;
  logic                init_done;
  logic [         3:0] tr_alloc_req;
  logic [        23:0] tr_alloc_queue;
  logic [         3:0] fc_alloc_grant;
  logic [         3:0] fc_alloc_valid;
  logic [4*CELL_W-1:0] fc_alloc_cell;
  logic [         7:0] dq_free_valid;
  logic [8*FREE_W-1:0] dq_free_run;
  logic [         7:0] fc_dq_free_ready;
  logic                po_free_valid;
  logic [  FREE_W-1:0] po_free_run;
  logic                fc_po_free_ready;
  logic [         4:0] fc_credit_dequeue;
  logic [         4:0] fc_credit_evict;
  logic [ COUNT_W-1:0] fc_free_cells;

  sbm_free_cells #(
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .tr_alloc_req     (tr_alloc_req),
      .tr_alloc_queue   (tr_alloc_queue),
      .fc_alloc_grant   (fc_alloc_grant),
      .fc_alloc_valid   (fc_alloc_valid),
      .fc_alloc_cell    (fc_alloc_cell),
      .dq_free_valid    (dq_free_valid),
      .dq_free_run      (dq_free_run),
      .fc_dq_free_ready (fc_dq_free_ready),
      .po_free_valid    (po_free_valid),
      .po_free_run      (po_free_run),
      .fc_po_free_ready (fc_po_free_ready),
      .fc_credit_dequeue(fc_credit_dequeue),
      .fc_credit_evict  (fc_credit_evict),
      .fc_free_cells    (fc_free_cells)
  );

  // scoreboard
  cell_state_e state[NUM_CELLS];
  int owned_list[$];
  int owned_position[NUM_CELLS];
  int sb_free;
  int in_flight;
  int grant_cycle[PIPES][$];
  int cycle;
  int errors;
  int phase_errors;

  // free sources
  logic [SOURCES-1:0] source_valid;
  logic [FREE_W-1:0] source_run[SOURCES];
  int source_wait[SOURCES];
  longint accepted_dequeue;
  longint accepted_evict;
  longint credited_dequeue;
  longint credited_evict;
  int request_wait[PIPES];

  // stimulus knobs
  int alloc_percent;
  int free_percent;
  int queue_mode;
  int same_chunk_percent;
  int hot_percent;
  int hot_chunk;
  int granted_total;
  bit check_lag;

  always_comb begin
    for (int source = 0; source < 8; source++) begin
      dq_free_valid[source] = source_valid[source];
      dq_free_run[source*FREE_W+:FREE_W] = source_run[source];
    end
    po_free_valid = source_valid[8];
    po_free_run   = source_run[8];
  end

  function automatic void fail(string message);
    errors++;
    phase_errors++;
    if (errors <= 20) $error("[%0d cells] cycle %0d: %s", NUM_CELLS, cycle, message);
  endfunction

  function automatic void own_add(int address);
    owned_position[address] = owned_list.size();
    owned_list.push_back(address);
  endfunction

  function automatic void own_remove(int address);
    int position = owned_position[address];
    int moved = owned_list[owned_list.size()-1];
    owned_list[position]  = moved;
    owned_position[moved] = position;
    void'(owned_list.pop_back());
  endfunction

  function automatic void scoreboard_reset();
    foreach (state[address]) state[address] = CELL_FREE;
    owned_list.delete();
    sb_free   = NUM_CELLS;
    in_flight = 0;
    for (int pipe = 0; pipe < PIPES; pipe++) grant_cycle[pipe].delete();
    accepted_dequeue = 0;
    accepted_evict   = 0;
    credited_dequeue = 0;
    credited_evict   = 0;
  endfunction

  function automatic int pick_queue(int pipe);
    case (queue_mode)
      0: return $urandom_range(63);
      1: return $urandom_range(3);
      default: return pipe * 16 + 5;
    endcase
  endfunction

  // a run of owned cells around a random owned address, optionally inside a given chunk
  function automatic bit pick_run(int chunk_hint, output logic [FREE_W-1:0] run, output int chunk);
    int seed_cell = -1;
    int first;
    int last;
    int target;
    if (chunk_hint >= 0) begin
      for (int offset = 0; offset < 4; offset++) begin
        if (state[chunk_hint*4+offset] == CELL_OWNED && seed_cell < 0)
          seed_cell = chunk_hint * 4 + offset;
      end
    end
    if (seed_cell < 0) begin
      if (owned_list.size() == 0) return 0;
      seed_cell = owned_list[$urandom_range(owned_list.size()-1)];
    end
    chunk  = seed_cell / 4;
    target = $urandom_range(1, 4);
    first  = seed_cell;
    last   = seed_cell;
    while (first % 4 != 0 && state[first-1] == CELL_OWNED && last - first + 1 < target &&
           $urandom_range(
        1
    ) == 1)
    first--;
    while (last % 4 != 3 && state[last+1] == CELL_OWNED && last - first + 1 < target) last++;
    for (int address = first; address <= last; address++) begin
      state[address] = CELL_FREEING;
      own_remove(address);
    end
    run = {2'(last - first), CELL_W'(first)};
    return 1;
  endfunction

  // sampling and driving at each edge
  always @(posedge clk) step();

  // stimulus coverage, read from the manager's internals
  int cover_own;
  int cover_pop;
  int cover_steal;
  int cover_forward_free;
  int cover_forward_pop;
  int cover_relist;

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if (dut.take_slack_cell && dut.grant_source == 2'd0) cover_own++;
      if (dut.pop_start) cover_pop++;
      if (dut.take_slack_cell && dut.grant_source == 2'd2) cover_steal++;
      if (dut.modify_valid_reg && dut.forward_valid_reg &&
          dut.forward_chunk_reg == dut.modify_chunk_reg) begin
        if (dut.modify_pop_reg) cover_forward_pop++;
        else cover_forward_free++;
      end
      if (dut.list_push && dut.modify_valid_reg && dut.forward_valid_reg &&
          dut.forward_chunk_reg == dut.modify_chunk_reg)
        cover_relist++;
    end
  end

  task automatic check_coverage();
    $display(
        "[%0d cells] own %0d, pop %0d, steal %0d, forwarded free %0d, forwarded pop %0d, relist after pop %0d",
        NUM_CELLS, cover_own, cover_pop, cover_steal, cover_forward_free, cover_forward_pop,
        cover_relist);
    if (cover_own == 0 || cover_pop == 0 || cover_steal == 0 || cover_forward_free == 0 ||
        cover_forward_pop == 0 || cover_relist == 0)
      fail("stimulus missed a case of the chunk pipeline");
  endtask

  task automatic step();
    cycle++;
    if (rst_n) begin
      int grants = 0;
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        if (fc_alloc_grant[pipe]) begin
          grants++;
          if (!tr_alloc_req[pipe]) fail($sformatf("grant to pipe %0d without a request", pipe));
          grant_cycle[pipe].push_back(cycle);
          in_flight++;
          granted_total++;
        end
        if (fc_alloc_valid[pipe]) begin
          int address = fc_alloc_cell[pipe*CELL_W+:CELL_W];
          if (grant_cycle[pipe].size() == 0) begin
            fail($sformatf("cell %0d on pipe %0d without a grant", address, pipe));
          end else begin
            int granted_at = grant_cycle[pipe].pop_front();
            if (cycle - granted_at != LATENCY)
              fail($sformatf("pipe %0d cell came %0d cycles after grant", pipe, cycle - granted_at
                   ));
            in_flight--;
          end
          if (state[address] != CELL_FREE) begin
            fail($sformatf(
                 "cell %0d given out while not free (state %s)", address, state[address].name()));
          end else begin
            state[address] = CELL_OWNED;
            own_add(address);
            sb_free--;
          end
        end
      end
      if (grants > 1) fail("more than one grant in a cycle");

      // credits land one cycle after the handshake at most
      credited_dequeue += fc_credit_dequeue;
      credited_evict += fc_credit_evict;
      if (credited_dequeue > accepted_dequeue || credited_evict > accepted_evict)
        fail("credit for cells never freed");
      if (accepted_dequeue + accepted_evict - credited_dequeue - credited_evict > 4)
        fail("credit missing for freed cells");

      // free count against the scoreboard, allowing for grants in flight and last cycle's frees
      if (fc_free_cells > NUM_CELLS) fail("free count above NUM_CELLS");
      if (init_done && check_lag) begin
        int lag = sb_free - int'(fc_free_cells) - in_flight + grants;
        if (lag < 0 || lag > 4)
          fail(
              $sformatf(
              "free count %0d, scoreboard %0d with %0d in flight", fc_free_cells, sb_free, in_flight
              ));
      end

      if (!init_done && (fc_alloc_grant != 0 || fc_dq_free_ready != 0 || fc_po_free_ready))
        fail("handshake before init_done");

      // free handshakes
      for (int source = 0; source < SOURCES; source++) begin
        bit ready = (source == 8) ? fc_po_free_ready : fc_dq_free_ready[source];
        if (ready && !source_valid[source]) fail("ready without valid");
        if (source_valid[source] && ready) begin
          int first = source_run[source][CELL_W-1:0];
          int count = source_run[source][CELL_W+:2] + 1;
          for (int address = first; address < first + count; address++) begin
            if (state[address] != CELL_FREEING) fail("testbench freed a cell it does not own");
            state[address] = CELL_FREE;
          end
          sb_free += count;
          if (source == 8) accepted_evict += count;
          else accepted_dequeue += count;
          source_valid[source] <= 1'b0;
          source_wait[source] = 0;
        end else if (source_valid[source]) begin
          source_wait[source]++;
          if (source_wait[source] == WATCHDOG) fail($sformatf("free source %0d starved", source));
        end
      end

      // new frees, some aimed at one chunk from several sources
      begin
        int chunk_hint = -1;
        for (int source = 0; source < SOURCES; source++) begin
          bit ready = (source == 8) ? fc_po_free_ready : fc_dq_free_ready[source];
          bit idle = !source_valid[source] || ready;
          if (idle && init_done && $urandom_range(99) < free_percent) begin
            logic [FREE_W-1:0] run;
            int chunk;
            int hint = ($urandom_range(
                99
            ) < same_chunk_percent) ? chunk_hint : ($urandom_range(
                99
            ) < hot_percent) ? hot_chunk : -1;
            if (pick_run(hint, run, chunk)) begin
              source_valid[source] <= 1'b1;
              source_run[source]   <= run;
              chunk_hint = chunk;
              hot_chunk  = chunk;
            end
          end
        end
      end

      // allocation requests, held until granted
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        if (tr_alloc_req[pipe] && !fc_alloc_grant[pipe] && alloc_percent != 0) begin
          request_wait[pipe]++;
          if (sb_free - in_flight <= 4) request_wait[pipe] = 0;
          if (request_wait[pipe] == WATCHDOG) fail($sformatf("pipe %0d request starved", pipe));
        end else begin
          request_wait[pipe] = 0;
          if ($urandom_range(99) < alloc_percent) begin
            tr_alloc_req[pipe] <= 1'b1;
            tr_alloc_queue[pipe*6+:6] <= 6'(pick_queue(pipe));
          end else begin
            tr_alloc_req[pipe] <= 1'b0;
            tr_alloc_queue[pipe*6+:6] <= 6'($urandom_range(63));
          end
        end
      end
    end
  endtask

  task automatic clear_stimulus();
    alloc_percent = 0;
    free_percent  = 0;
    tr_alloc_req   <= '0;
    tr_alloc_queue <= '0;
    source_valid   <= '0;
    for (int source = 0; source < SOURCES; source++) begin
      source_run[source] <= '0;
      source_wait[source] = 0;
    end
    for (int pipe = 0; pipe < PIPES; pipe++) request_wait[pipe] = 0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    clear_stimulus();
    repeat (cycles) @(posedge clk);
    scoreboard_reset();
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    int waited = 0;
    while (!init_done && waited < NUM_CELLS) begin
      @(posedge clk);
      waited++;
    end
    if (!init_done) fail("init_done never rose");
    else if (waited < NUM_CELLS / 4 - 2) fail($sformatf("init sweep took only %0d cycles", waited));
    @(posedge clk);
    if (fc_free_cells != NUM_CELLS) fail($sformatf("free count %0d after init", fc_free_cells));
  endtask

  task automatic quiesce();
    alloc_percent = 0;
    free_percent  = 0;
    repeat (WATCHDOG) begin
      @(posedge clk);
      if (in_flight == 0 && source_valid == 0 && tr_alloc_req == 0) break;
    end
    repeat (4) @(posedge clk);
    if (in_flight != 0 || source_valid != 0) fail("traffic did not drain");
  endtask

  task automatic check_counts();
    if (fc_free_cells != sb_free)
      fail($sformatf("free count %0d, scoreboard %0d", fc_free_cells, sb_free));
    if (credited_dequeue != accepted_dequeue || credited_evict != accepted_evict)
      fail($sformatf(
           "credits %0d/%0d for %0d/%0d cells freed",
           credited_dequeue,
           credited_evict,
           accepted_dequeue,
           accepted_evict
           ));
  endtask

  task automatic free_everything();
    int guard = 0;
    alloc_percent = 0;
    free_percent = 60;
    same_chunk_percent = 50;
    while ((owned_list.size() != 0 || source_valid != 0) && guard < 40 * NUM_CELLS) begin
      @(posedge clk);
      guard++;
    end
    quiesce();
    if (owned_list.size() != 0) fail("cells left owned after freeing everything");
    check_counts();
    if (fc_free_cells != NUM_CELLS) fail($sformatf("free count %0d when all free", fc_free_cells));
  endtask

  // allocate until the manager stops granting; it must hand out every address once
  task automatic allocate_everything();
    int quiet = 0;
    granted_total = 0;
    alloc_percent = 100;
    free_percent  = 0;
    while (quiet < 64 && granted_total <= NUM_CELLS) begin
      @(posedge clk);
      quiet = (fc_alloc_grant == 0) ? quiet + 1 : 0;
    end
    quiesce();
    if (granted_total != NUM_CELLS)
      fail($sformatf("%0d cells allocated from a full buffer", granted_total));
    if (owned_list.size() != NUM_CELLS)
      fail($sformatf("%0d distinct cells owned", owned_list.size()));
    if (fc_free_cells != 0) fail($sformatf("free count %0d with every cell owned", fc_free_cells));
    check_counts();
  endtask

  task automatic churn(int cycles, int alloc_rate, int free_rate);
    for (int step = 0; step < cycles; step++) begin
      if (step % 400 == 0) begin
        queue_mode = $urandom_range(2);
        same_chunk_percent = $urandom_range(80);
      end
      alloc_percent = alloc_rate;
      free_percent  = free_rate;
      @(posedge clk);
    end
    quiesce();
    check_counts();
  endtask

  task automatic phase(string name);
    if (phase_errors == 0) passed++;
    else failed++;
    $display("[%0d cells] %s: %s", NUM_CELLS, name, phase_errors == 0 ? "ok" : "FAILED");
    phase_errors = 0;
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    phase_errors = 0;
    cycle = 0;
    check_lag = 1;
    hot_percent = 0;
    hot_chunk = -1;
    cover_own = 0;
    cover_pop = 0;
    cover_steal = 0;
    cover_forward_free = 0;
    cover_forward_pop = 0;
    cover_relist = 0;
    rst_n = 1'b0;
    clear_stimulus();
    scoreboard_reset();

    apply_reset(3);
    wait_init();
    phase("reset and sweep");

    churn(3000, 60, 30);
    phase("balanced traffic");

    churn(3000, 95, 10);
    phase("near-full traffic");

    // reset in the middle of traffic
    alloc_percent = 80;
    free_percent  = 40;
    repeat ($urandom_range(200, 600)) @(posedge clk);
    apply_reset($urandom_range(1, 5));
    wait_init();
    churn(2000, 90, 25);
    phase("reset under traffic");

    free_everything();
    phase("free everything");

    allocate_everything();
    phase("allocate every cell");

    free_everything();
    allocate_everything();
    phase("recombine after churn");

    // a short list makes pops meet frees of the same chunk
    hot_percent = 80;
    churn(3000, 100, 4);
    hot_percent = 0;
    phase("pops against frees");

    free_everything();
    churn(3000, 70, 35);
    free_everything();
    check_coverage();
    phase("final drain");

    done = 1;
  end

endmodule
