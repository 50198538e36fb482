`include "sbm_defs.vh"

module tb_free_cells_bench #(
    parameter int NUM_CELLS   = 256,
    parameter bit CHECK_RATES = 1'b0
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int COUNT_W = CELL_W + 1;
  localparam int FREE_W = `SBM_FREE_W(CELL_W);
  localparam int CHUNKS = NUM_CELLS / 4;
  localparam int BANKS = 16;
  localparam int BANK_DEPTH = CHUNKS / BANKS;
  localparam int LOCAL_W = CELL_W - 6;
  localparam int PIPES = 4;
  localparam int SOURCES = 9;
  localparam int QUEUES = 64;
  localparam int LATENCY = 2;
  localparam int WATCHDOG = 400;
  localparam int READY_DEPTH = 32;

  // rates the specification asks for
  localparam real ALLOC_RATE_MIN = 7.5;
  localparam real FREE_RATE_MIN = 16.0;

  typedef enum int {
    CELL_FREE,
    CELL_OWNED,
    CELL_FREEING
  } cell_state_e;

  logic                rst_n;
  logic                init_done;
  logic [         7:0] tr_alloc_count;
  logic [        23:0] tr_alloc_queue;
  logic [         7:0] fc_alloc_grant;
  logic [         7:0] fc_alloc_valid;
  logic [8*CELL_W-1:0] fc_alloc_cell;
  logic [         7:0] dq_free_valid;
  logic [8*FREE_W-1:0] dq_free_run;
  logic [         7:0] fc_dq_free_ready;
  logic                po_free_valid;
  logic [  FREE_W-1:0] po_free_run;
  logic                fc_po_free_ready;
  logic [ COUNT_W-1:0] fc_free_cells;

  sbm_free_cells #(
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .tr_alloc_count  (tr_alloc_count),
      .tr_alloc_queue  (tr_alloc_queue),
      .fc_alloc_grant  (fc_alloc_grant),
      .fc_alloc_valid  (fc_alloc_valid),
      .fc_alloc_cell   (fc_alloc_cell),
      .dq_free_valid   (dq_free_valid),
      .dq_free_run     (dq_free_run),
      .fc_dq_free_ready(fc_dq_free_ready),
      .po_free_valid   (po_free_valid),
      .po_free_run     (po_free_run),
      .fc_po_free_ready(fc_po_free_ready),
      .fc_free_cells   (fc_free_cells)
  );

  // cells merged into the masks, as the free count adds them
  wire [5:0] credit_cells = dut.credit_reg;

  // scoreboard
  cell_state_e state[NUM_CELLS];
  int owned_list[$];
  int owned_position[NUM_CELLS];
  int sb_free;
  int in_flight;
  int grant_cycle[PIPES][$];
  int grant_count[PIPES][$];
  int cycle;
  int errors;
  int phase_errors;

  // allocation side: each pipe asks for the cells of its current packet, two at most a cycle
  int demand[PIPES];
  int pipe_queue[PIPES];
  int request_wait[PIPES];
  int alloc_percent;
  int packet_cells;
  int queue_mode;
  longint granted_total;

  // free side
  logic [SOURCES-1:0] source_valid;
  logic [FREE_W-1:0] source_run[SOURCES];
  int source_wait[SOURCES];
  int free_percent;
  int run_mode;
  int chunk_feed[$];
  int same_chunk_percent;
  int hot_percent;
  int hot_chunk;
  longint accepted_cells;
  longint credited_cells;
  int max_credit;
  int accepted_now;

  // free count, exact: the sweep's NUM_CELLS plus credits less grants
  longint model_free;
  bit model_valid;
  int last_grants;

  // chunks the lists hold, from the banks' pushes and pops
  bit in_list[CHUNKS];
  logic [4:0] mask_entry[CHUNKS];

  // rates
  bit measuring;
  longint measure_cycles;
  longint measure_alloc;
  longint measure_free;
  longint measure_short;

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
    foreach (in_list[chunk]) in_list[chunk] = 1'b1;
    owned_list.delete();
    sb_free   = NUM_CELLS;
    in_flight = 0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      grant_cycle[pipe].delete();
      grant_count[pipe].delete();
      demand[pipe] = 0;
      request_wait[pipe] = 0;
    end
    accepted_cells = 0;
    credited_cells = 0;
    model_valid = 1'b0;
    last_grants = 0;
  endfunction

  function automatic int pick_queue(int pipe);
    case (queue_mode)
      0: return $urandom_range(QUEUES - 1);
      1: return $urandom_range(3);
      2: return pipe * 16 + 5;
      default: return 9;
    endcase
  endfunction

  // a run of owned cells around an owned address, inside a given chunk when one is hinted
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
    if (run_mode == 2) begin
      if (chunk_feed.size() == 0) return 0;
      seed_cell = chunk_feed.pop_front() * 4;
    end
    if (seed_cell < 0) begin
      if (owned_list.size() == 0) return 0;
      seed_cell = owned_list[$urandom_range(owned_list.size()-1)];
    end
    chunk  = seed_cell / 4;
    target = (run_mode == 1) ? 4 : (run_mode == 2) ? 1 : $urandom_range(1, 4);
    first  = seed_cell;
    last   = seed_cell;
    while (first % 4 != 0 && state[first-1] == CELL_OWNED && last - first + 1 < target &&
           (run_mode == 1 || $urandom_range(
        1
    ) == 1))
    first--;
    while (last % 4 != 3 && state[last+1] == CELL_OWNED && last - first + 1 < target) last++;
    for (int address = first; address <= last; address++) begin
      state[address] = CELL_FREEING;
      own_remove(address);
    end
    run = {2'(last - first), CELL_W'(first)};
    return 1;
  endfunction

  // list contents and masks, seen from the banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_peek
    always @(posedge clk) begin
      if (rst_n && init_done) begin
        if (dut.g_bank[bank].u_bank.list_push) begin
          automatic int chunk = int'(dut.g_bank[bank].u_bank.modify_local_reg) * BANKS + bank;
          if (in_list[chunk]) fail($sformatf("chunk %0d listed twice", chunk));
          in_list[chunk] = 1'b1;
        end
        if (dut.pop_pending_reg[bank]) begin
          automatic int chunk = int'(dut.list_read_local[bank*LOCAL_W+:LOCAL_W]) * BANKS + bank;
          if (!in_list[chunk]) fail($sformatf("chunk %0d popped while not listed", chunk));
          in_list[chunk] = 1'b0;
        end
      end
    end

    always @(negedge clk) begin
      for (int index = 0; index < BANK_DEPTH; index++) begin
        mask_entry[index*BANKS+bank] = dut.g_bank[bank].u_bank.u_mask_ram.g_flops.mem[index];
      end
    end
  end

  // control state that reset must clear, also where no output shows it
  logic [BANKS-1:0] bank_cleared;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_reset_view
    assign bank_cleared[bank] = !dut.g_bank[bank].u_bank.issue_valid_reg &&
        !dut.g_bank[bank].u_bank.issue_pop_reg && !dut.g_bank[bank].u_bank.modify_valid_reg &&
        !dut.g_bank[bank].u_bank.modify_pop_reg && !dut.g_bank[bank].u_bank.forward_valid_reg &&
        dut.g_bank[bank].u_bank.list_count_reg == 0;
  end

  task automatic check_reset_state();
    if (init_done || fc_alloc_valid != 0 || fc_free_cells != 0 || credit_cells != 0)
      fail("outputs or credits not cleared in reset");
    if (bank_cleared != '1) fail($sformatf("bank stages %b not cleared in reset", ~bank_cleared));
    if (dut.pop_pending_reg != 0 || dut.pop_stage_valid_reg != 0 || dut.ready_count_reg != 0 ||
        dut.in_flight_reg != 0 || dut.list_dry_reg || dut.u_alloc.pending_valid_reg != 0 ||
        dut.u_alloc.donor_valid_reg)
      fail("pop, ready or allocation state not cleared in reset");
  endtask

  // every free cell in exactly one place: a chunk mask, the ready buffer or an open chunk
  task automatic check_places();
    int places[NUM_CELLS];
    int free_seen = 0;
    int list_total = 0;
    int bank_total[BANKS];
    foreach (places[address]) places[address] = 0;
    foreach (bank_total[bank]) bank_total[bank] = 0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      for (int offset = 0; offset < 4; offset++)
      if (mask_entry[chunk][offset]) places[chunk*4+offset]++;
      if (mask_entry[chunk][4] != in_list[chunk])
        fail($sformatf(
             "chunk %0d listed flag %0b, list %0b", chunk, mask_entry[chunk][4], in_list[chunk]));
      if (mask_entry[chunk][4] != (mask_entry[chunk][3:0] != 0))
        fail($sformatf("chunk %0d listed flag disagrees with its mask", chunk));
      if (in_list[chunk]) bank_total[chunk%BANKS]++;
    end
    for (int bank = 0; bank < BANKS; bank++) list_total += bank_total[bank];
    for (int entry = 0; entry < int'(dut.ready_count_reg); entry++) begin
      int slot = (int'(dut.ready_head_reg) + entry) % READY_DEPTH;
      int chunk = int'(dut.ready_chunk_reg[slot]);
      for (int offset = 0; offset < 4; offset++)
      if (dut.ready_mask_reg[slot][offset]) places[chunk*4+offset]++;
    end
    for (int queue = 0; queue < QUEUES; queue++) begin
      int chunk = int'(dut.u_alloc.open_chunk_reg[queue]);
      for (int offset = 0; offset < 4; offset++)
      if (dut.u_alloc.open_slack_reg[queue][offset]) places[chunk*4+offset]++;
    end
    foreach (places[address]) begin
      if (state[address] == CELL_FREE) begin
        free_seen++;
        if (places[address] != 1)
          fail($sformatf("free cell %0d held in %0d places", address, places[address]));
      end else if (places[address] != 0) begin
        fail($sformatf("owned cell %0d held as free", address));
      end
    end
    if (free_seen != int'(fc_free_cells))
      fail($sformatf("free count %0d, scoreboard %0d", fc_free_cells, free_seen));
    if (dut.in_flight_reg != 0) fail("pops in flight at a quiet point");
  endtask

  // stimulus coverage, read from the manager's internals
  int cover_own;
  int cover_pop;
  int cover_steal;
  int cover_two_pops_one_queue;
  int cover_partial;
  int cover_eight;
  int cover_sixteen;
  int cover_merge;
  int cover_pop_merge;
  int cover_forward_free;
  int cover_forward_pop;
  int cover_relist;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_cover
    always @(posedge clk) begin
      if (rst_n && init_done) begin
        if (dut.g_bank[bank].u_bank.modify_valid_reg && dut.g_bank[bank].u_bank.forward_hit) begin
          if (dut.g_bank[bank].u_bank.modify_pop_reg) cover_forward_pop++;
          else cover_forward_free++;
        end
        if (dut.g_bank[bank].u_bank.list_push && dut.g_bank[bank].u_bank.forward_hit)
          cover_relist++;
        if (dut.pop_stage_valid_reg[bank] && dut.op_mask[bank] != 0) cover_pop_merge++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      int sources_in_bank[BANKS];
      foreach (sources_in_bank[bank]) sources_in_bank[bank] = 0;
      for (int source = 0; source < SOURCES; source++) begin
        if (dut.merge_take[source]) sources_in_bank[dut.source_bank[source]]++;
      end
      foreach (sources_in_bank[bank]) if (sources_in_bank[bank] > 1) cover_merge++;
      if (dut.cells_granted != 0 && dut.pops_taken == 1 && !dut.u_alloc.steal_used) cover_own++;
      if (dut.pops_taken != 1) cover_pop++;
      if (dut.u_alloc.steal_used) cover_steal++;
      if (dut.cells_granted == 8) cover_eight++;
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        if (fc_alloc_grant[pipe*2+:2] != 0 && fc_alloc_grant[pipe*2+:2] < tr_alloc_count[pipe*2+:2])
          cover_partial++;
      end
      if (dut.pops_taken > 2 && tr_alloc_queue[5:0] == tr_alloc_queue[11:6] &&
          tr_alloc_queue[5:0] == tr_alloc_queue[17:12] && tr_alloc_queue[5:0] == tr_alloc_queue[23:18])
        cover_two_pops_one_queue++;
    end
  end

  task automatic check_coverage();
    $display("[%0d cells] own %0d, pop %0d, steal %0d, two pops for one queue %0d, partial %0d",
             NUM_CELLS, cover_own, cover_pop, cover_steal, cover_two_pops_one_queue, cover_partial);
    $display("[%0d cells] eight cells %0d, sixteen frees %0d, merged frees %0d, free into pop %0d",
             NUM_CELLS, cover_eight, cover_sixteen, cover_merge, cover_pop_merge);
    $display("[%0d cells] forwarded free %0d, forwarded pop %0d, relist after pop %0d", NUM_CELLS,
             cover_forward_free, cover_forward_pop, cover_relist);
    if (cover_own == 0 || cover_pop == 0 || cover_steal == 0 || cover_two_pops_one_queue == 0 ||
        cover_partial == 0 || cover_eight == 0 || cover_sixteen == 0 || cover_merge == 0 ||
        cover_pop_merge == 0 || cover_forward_free == 0 || cover_forward_pop == 0 ||
        cover_relist == 0)
      fail("stimulus missed a case of the chunk pipeline");
  endtask

  // sampling and driving at each edge
  always @(posedge clk) step();

  task automatic step();
    int grants = 0;
    cycle++;
    if (!rst_n) return;

    if (!init_done && (fc_alloc_grant != 0 || fc_dq_free_ready != 0 || fc_po_free_ready))
      fail("handshake before init_done");

    // free count against the exact sum of credits and grants
    if (init_done && !model_valid) begin
      model_free  = NUM_CELLS;
      model_valid = 1'b1;
    end
    if (model_valid && longint'(fc_free_cells) != model_free)
      fail($sformatf("free count %0d, expected %0d", fc_free_cells, model_free));

    // grants and deliveries
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      int grant = fc_alloc_grant[pipe*2+:2];
      int valid = fc_alloc_valid[pipe*2+:2];
      int expected = 0;
      if (grant > tr_alloc_count[pipe*2+:2])
        fail($sformatf("pipe %0d granted %0d of %0d", pipe, grant, tr_alloc_count[pipe*2+:2]));
      if (grant != 0) begin
        grant_cycle[pipe].push_back(cycle);
        grant_count[pipe].push_back(grant);
        in_flight += grant;
        grants += grant;
        demand[pipe] -= grant;
      end
      if (grant_cycle[pipe].size() != 0 && grant_cycle[pipe][0] + LATENCY == cycle) begin
        void'(grant_cycle[pipe].pop_front());
        expected = grant_count[pipe].pop_front();
      end
      if (valid != ((expected == 2) ? 3 : expected))
        fail($sformatf(
             "pipe %0d delivery %b, %0d cells granted %0d cycles ago",
             pipe,
             valid[1:0],
             expected,
             LATENCY
             ));
      for (int slot = 0; slot < 2; slot++) begin
        if (valid[slot]) begin
          int address = fc_alloc_cell[(pipe*2+slot)*CELL_W+:CELL_W];
          if (state[address] != CELL_FREE) begin
            fail($sformatf(
                 "cell %0d given out while not free (state %s)", address, state[address].name()));
          end else begin
            state[address] = CELL_OWNED;
            own_add(address);
            sb_free--;
          end
          in_flight--;
        end
      end
    end
    granted_total += grants;
    if (model_valid) model_free -= last_grants;
    last_grants = grants;

    // credits never run ahead of the handshakes
    credited_cells += credit_cells;
    if (credited_cells > accepted_cells)
      fail($sformatf("credits %0d for %0d cells freed", credited_cells, accepted_cells));
    if (credit_cells > max_credit) max_credit = credit_cells;
    if (model_valid) model_free += credit_cells;

    // free handshakes
    accepted_now = 0;
    for (int source = 0; source < SOURCES; source++) begin
      bit ready = (source == 8) ? fc_po_free_ready : fc_dq_free_ready[source];
      if (source_valid[source] && ready) begin
        int first = source_run[source][CELL_W-1:0];
        int count = source_run[source][CELL_W+:2] + 1;
        for (int address = first; address < first + count; address++) begin
          if (state[address] != CELL_FREEING) fail("testbench freed a cell it does not own");
          state[address] = CELL_FREE;
        end
        sb_free += count;
        accepted_now += count;
        accepted_cells += count;
        source_valid[source] <= 1'b0;
        source_wait[source] = 0;
      end else if (source_valid[source]) begin
        source_wait[source]++;
        if (source_wait[source] == WATCHDOG) fail($sformatf("free source %0d starved", source));
      end
    end
    if (accepted_now >= 16) cover_sixteen++;

    if (measuring) begin
      measure_cycles++;
      measure_alloc += grants;
      measure_free += accepted_now;
      if (grants != 2 * PIPES) measure_short++;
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

    // allocation requests: a waiting pipe must be served while cells are free for long
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (demand[pipe] != 0 && fc_alloc_grant[pipe*2+:2] == 0) begin
        request_wait[pipe]++;
        if (sb_free - in_flight <= 0) request_wait[pipe] = 0;
        if (request_wait[pipe] == WATCHDOG) fail($sformatf("pipe %0d request starved", pipe));
      end else begin
        request_wait[pipe] = 0;
      end
      if (demand[pipe] == 0 && init_done && $urandom_range(99) < alloc_percent) begin
        demand[pipe] = (packet_cells == 0) ? $urandom_range(1, 16) : packet_cells;
        pipe_queue[pipe] = pick_queue(pipe);
      end
      tr_alloc_count[pipe*2+:2] <= 2'((demand[pipe] > 2) ? 2 : demand[pipe]);
      tr_alloc_queue[pipe*6+:6] <= 6'(pipe_queue[pipe]);
    end
  endtask

  task automatic clear_stimulus();
    alloc_percent      = 0;
    free_percent       = 0;
    run_mode           = 0;
    packet_cells       = 0;
    queue_mode         = 0;
    same_chunk_percent = 0;
    hot_percent        = 0;
    tr_alloc_count <= '0;
    tr_alloc_queue <= '0;
    source_valid   <= '0;
    for (int source = 0; source < SOURCES; source++) begin
      source_run[source] <= '0;
      source_wait[source] = 0;
    end
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      demand[pipe] = 0;
      pipe_queue[pipe] = 0;
      request_wait[pipe] = 0;
    end
  endtask

  // driven away from the clock edge, where the sampling task also changes the demand and
  // the checkers sample
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    clear_stimulus();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    check_reset_state();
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
    else if (waited < BANK_DEPTH - 2) fail($sformatf("init sweep took only %0d cycles", waited));
    @(posedge clk);
    if (fc_free_cells != NUM_CELLS) fail($sformatf("free count %0d after init", fc_free_cells));
  endtask

  // stop new work, give up what cannot be served, and let the pipelines drain
  task automatic quiesce();
    alloc_percent = 0;
    free_percent  = 0;
    repeat (WATCHDOG) begin
      @(posedge clk);
      if (in_flight == 0 && source_valid == 0 && tr_alloc_count == 0 && dut.in_flight_reg == 0)
        break;
      if (source_valid == 0) begin
        for (int pipe = 0; pipe < PIPES; pipe++) if (sb_free - in_flight <= 0) demand[pipe] = 0;
      end
    end
    repeat (8) @(posedge clk);
    if (in_flight != 0 || source_valid != 0) fail("traffic did not drain");
    for (int pipe = 0; pipe < PIPES; pipe++) demand[pipe] = 0;
    repeat (4) @(posedge clk);
  endtask

  task automatic check_quiet();
    for (int waited = 0; waited < 16 && dut.in_flight_reg != 0; waited++) @(posedge clk);
    if (credited_cells != accepted_cells)
      fail($sformatf("credits %0d for %0d cells freed", credited_cells, accepted_cells));
    if (fc_free_cells != sb_free)
      fail($sformatf("free count %0d, scoreboard %0d", fc_free_cells, sb_free));
    check_places();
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
    same_chunk_percent = 0;
    if (owned_list.size() != 0) fail("cells left owned after freeing everything");
    check_quiet();
    if (fc_free_cells != NUM_CELLS) fail($sformatf("free count %0d when all free", fc_free_cells));
  endtask

  // allocate until the manager stops granting; it must hand out every address once
  task automatic allocate_everything();
    int quiet = 0;
    longint start = granted_total;
    int owned_before = owned_list.size();
    alloc_percent = 100;
    free_percent  = 0;
    while (quiet < 64 && granted_total - start <= NUM_CELLS) begin
      @(posedge clk);
      quiet = (fc_alloc_grant == 0) ? quiet + 1 : 0;
    end
    quiesce();
    if (granted_total - start != NUM_CELLS - owned_before)
      fail($sformatf("%0d cells allocated from a full buffer", granted_total - start));
    if (owned_list.size() != NUM_CELLS)
      fail($sformatf("%0d distinct cells owned", owned_list.size()));
    if (fc_free_cells != 0) fail($sformatf("free count %0d with every cell owned", fc_free_cells));
    check_quiet();
  endtask

  task automatic churn(int cycles, int alloc_rate, int free_rate);
    for (int step = 0; step < cycles; step++) begin
      if (step % 400 == 0) begin
        queue_mode = $urandom_range(3);
        same_chunk_percent = $urandom_range(80);
      end
      alloc_percent = alloc_rate;
      free_percent  = free_rate;
      @(posedge clk);
    end
    quiesce();
    check_quiet();
  endtask

  task automatic measure_start();
    measure_cycles = 0;
    measure_alloc = 0;
    measure_free = 0;
    measure_short = 0;
    measuring = 1'b1;
  endtask

  // allocation from a free buffer, every pipe asking for two cells every cycle
  task automatic allocation_rate(int mode, string name);
    real rate;
    queue_mode = mode;
    packet_cells = 8;
    alloc_percent = 100;
    free_percent = 0;
    repeat (16) @(posedge clk);
    measure_start();
    while (sb_free - in_flight > NUM_CELLS / 4) @(posedge clk);
    measuring = 1'b0;
    rate = real'(measure_alloc) / real'(measure_cycles);
    $display("[%0d cells] allocation rate, %s: %0.2f cells per cycle over %0d cycles", NUM_CELLS,
             name, rate, measure_cycles);
    if (CHECK_RATES && rate < ALLOC_RATE_MIN)
      fail($sformatf("allocation rate %0.2f below %0.1f", rate, ALLOC_RATE_MIN));
    quiesce();
    packet_cells = 0;
    check_quiet();
  endtask

  // frees of whole chunks from all nine sources into a full buffer
  task automatic free_rate();
    real rate;
    run_mode = 1;
    free_percent = 100;
    repeat (4) @(posedge clk);
    measure_start();
    while (owned_list.size() > NUM_CELLS / 4) @(posedge clk);
    measuring = 1'b0;
    rate = real'(measure_free) / real'(measure_cycles);
    $display(
        "[%0d cells] free rate, whole chunks from nine sources: %0.2f cells per cycle over %0d cycles",
        NUM_CELLS, rate, measure_cycles);
    if (CHECK_RATES && rate < FREE_RATE_MIN)
      fail($sformatf("free rate %0.2f below %0.1f", rate, FREE_RATE_MIN));
    quiesce();
    run_mode = 0;
    check_quiet();
  endtask

  // allocation when every free chunk holds one cell, so that every pop gives one cell
  task automatic fragmented_rate();
    real rate;
    for (int chunk = 0; chunk < CHUNKS; chunk++) chunk_feed.push_back(chunk);
    run_mode = 2;
    free_percent = 100;
    while (chunk_feed.size() != 0) @(posedge clk);
    quiesce();
    run_mode = 0;
    queue_mode = 2;
    packet_cells = 8;
    alloc_percent = 100;
    repeat (8) @(posedge clk);
    measure_start();
    while (sb_free - in_flight > CHUNKS / 4) @(posedge clk);
    measuring = 1'b0;
    rate = real'(measure_alloc) / real'(measure_cycles);
    $display(
        "[%0d cells] allocation rate, one free cell in every chunk: %0.2f cells per cycle over %0d cycles",
        NUM_CELLS, rate, measure_cycles);
    quiesce();
    packet_cells = 0;
    check_quiet();
  endtask

  // nine whole chunks in nine banks, all accepted in one cycle
  task automatic nine_runs_one_cycle();
    int chunks[$];
    int taken[BANKS];
    foreach (taken[bank]) taken[bank] = 0;
    for (int chunk = 0; chunk < CHUNKS && chunks.size() < SOURCES; chunk++) begin
      if (!taken[chunk%BANKS] && state[chunk*4] == CELL_OWNED && state[chunk*4+1] == CELL_OWNED &&
          state[chunk*4+2] == CELL_OWNED && state[chunk*4+3] == CELL_OWNED) begin
        taken[chunk%BANKS] = 1;
        chunks.push_back(chunk);
      end
    end
    if (chunks.size() != SOURCES) begin
      fail("no nine owned chunks in nine banks");
      return;
    end
    for (int source = 0; source < SOURCES; source++) begin
      for (int offset = 0; offset < 4; offset++) begin
        state[chunks[source]*4+offset] = CELL_FREEING;
        own_remove(chunks[source] * 4 + offset);
      end
      source_run[source]   <= {2'd3, CELL_W'(chunks[source] * 4)};
      source_valid[source] <= 1'b1;
    end
    #1;
    if (fc_dq_free_ready != 8'hff || !fc_po_free_ready)
      fail($sformatf(
           "only sources %b of nine chunks in nine banks accepted together",
           {
             fc_po_free_ready, fc_dq_free_ready
           }
           ));
    @(posedge clk);
    #1;
    if (accepted_now != 36)
      fail($sformatf("%0d cells accepted in one cycle, 36 offered", accepted_now));
    if (dut.merge_take != 9'h1ff) fail($sformatf("only heads %b merged together", dut.merge_take));
    max_credit = 0;
    repeat (4) @(posedge clk);
    if (max_credit != 36) fail($sformatf("at most %0d cells credited in one cycle", max_credit));
    quiesce();
    check_quiet();
  endtask

  // Sixteen cells in one cycle: four whole chunks in four banks, each freed in two halves by two
  // dequeue sources, so that every bank operation merges two frees.
  task automatic sixteen_frees_one_cycle();
    int chunks[$];
    int taken[BANKS];
    foreach (taken[bank]) taken[bank] = 0;
    for (int chunk = 0; chunk < CHUNKS && chunks.size() < 4; chunk++) begin
      if (!taken[chunk%BANKS] && state[chunk*4] == CELL_OWNED && state[chunk*4+1] == CELL_OWNED &&
          state[chunk*4+2] == CELL_OWNED && state[chunk*4+3] == CELL_OWNED) begin
        taken[chunk%BANKS] = 1;
        chunks.push_back(chunk);
      end
    end
    if (chunks.size() != 4) begin
      fail("no four owned chunks in four banks");
      return;
    end
    while (dut.list_nonempty != 0 || dut.in_flight_reg != 0) @(posedge clk);
    for (int source = 0; source < 8; source++) begin
      int first = chunks[source/2] * 4 + (source % 2) * 2;
      for (int offset = 0; offset < 2; offset++) begin
        state[first+offset] = CELL_FREEING;
        own_remove(first + offset);
      end
      source_run[source]   <= {2'd1, CELL_W'(first)};
      source_valid[source] <= 1'b1;
    end
    #1;
    if (fc_dq_free_ready != 8'hff) fail($sformatf("only sources %b ready", fc_dq_free_ready));
    @(posedge clk);
    #1;
    if (accepted_now != 16)
      fail($sformatf("%0d cells accepted in one cycle, 16 offered", accepted_now));
    if (dut.merge_take != 9'h0ff) fail($sformatf("only heads %b merged together", dut.merge_take));
    for (int index = 0; index < 4; index++) begin
      int bank = chunks[index] % BANKS;
      if (!dut.op_valid[bank] || dut.op_mask[bank] != 4'b1111 ||
          int'(dut.op_local[bank]) != chunks[index] / BANKS)
        fail($sformatf("bank %0d merged %b for chunk %0d", bank, dut.op_mask[bank], chunks[index]));
    end
    max_credit = 0;
    repeat (4) @(posedge clk);
    if (max_credit != 16) fail($sformatf("at most %0d cells credited in one cycle", max_credit));
    quiesce();
    check_quiet();
  endtask

  // Eight cells every cycle, measured per cycle. Every cell is taken and then freed as whole
  // chunks, so that no partial chunk is left in the lists, the ready buffer or an open chunk.
  // Each pipe then asks for two cells of its own queue every cycle, in one packet that outlasts
  // the window, and the first 16 cycles are not measured.
  task automatic eight_every_cycle();
    int window = NUM_CELLS / 32;
    allocate_everything();
    run_mode = 1;
    free_percent = 100;
    while (owned_list.size() != 0) @(posedge clk);
    quiesce();
    run_mode = 0;
    check_quiet();

    queue_mode = 2;
    packet_cells = 2 * (window + 16) + 4;
    alloc_percent = 100;
    free_percent = 0;
    repeat (16) @(posedge clk);
    measure_start();
    repeat (window) @(posedge clk);
    measuring = 1'b0;
    $display("[%0d cells] eight per cycle: %0d of %0d cycles short, %0d cells", NUM_CELLS,
             measure_short, measure_cycles, measure_alloc);
    if (measure_short != 0 || measure_alloc != 2 * PIPES * window)
      fail($sformatf("%0d of %0d cycles granted fewer than eight cells", measure_short, window));
    quiesce();
    packet_cells = 0;
    check_quiet();
  endtask

  // frees of a chunk meet the pop of that chunk in its bank
  task automatic frees_meet_pop();
    int chunk = -1;
    int bank;
    int local_index;
    int waited = 0;
    bit met = 1'b0;
    for (int candidate = 0; candidate < CHUNKS && chunk < 0; candidate++) begin
      if (state[candidate*4] == CELL_OWNED && state[candidate*4+1] == CELL_OWNED &&
          state[candidate*4+2] == CELL_OWNED && state[candidate*4+3] == CELL_OWNED)
        chunk = candidate;
    end
    if (chunk < 0) begin
      fail("no owned chunk for the pop test");
      return;
    end
    bank = chunk % BANKS;
    local_index = chunk / BANKS;
    for (int offset = 0; offset < 4; offset++) begin
      state[chunk*4+offset] = CELL_FREEING;
      own_remove(chunk * 4 + offset);
    end
    source_run[0]   <= {2'd0, CELL_W'(chunk * 4)};
    source_valid[0] <= 1'b1;
    // the pop is read from the list two cycles before its bank operation, and a free handed over
    // in between reaches the head of its buffer in that cycle
    while (waited < 40 && !met) begin
      @(posedge clk);
      waited++;
      if (dut.pop_read[bank]) begin
        source_run[3]   <= {2'd0, CELL_W'(chunk * 4 + 1)};
        source_valid[3] <= 1'b1;
        source_run[5]   <= {2'd1, CELL_W'(chunk * 4 + 2)};
        source_valid[5] <= 1'b1;
        met = 1'b1;
      end
    end
    if (!met) begin
      fail("the freed chunk was never popped");
      return;
    end
    @(posedge clk);
    #1;
    if (!dut.pop_stage_valid_reg[bank] ||
        int'(dut.pop_stage_local_reg[bank*LOCAL_W+:LOCAL_W]) != local_index ||
        !dut.merge_take[3] || !dut.merge_take[5])
      fail("frees of a chunk not merged into its pop");

    // two stages later the pop leaves the bank with all four cells, and the chunk stays unlisted
    repeat (2) @(posedge clk);
    #1;
    if (!dut.take_valid[bank] || int'(dut.take_local[bank*LOCAL_W+:LOCAL_W]) != local_index ||
        dut.take_mask[bank*4+:4] != 4'b1111)
      fail($sformatf("pop of chunk %0d taken with mask %b", chunk, dut.take_mask[bank*4+:4]));
    @(posedge clk);
    @(negedge clk);
    #1;
    if (mask_entry[chunk] != 5'b0 || in_list[chunk])
      fail($sformatf("chunk %0d left as %b after its pop", chunk, mask_entry[chunk]));
    quiesce();
    check_quiet();
  endtask

  // every pipe waits on an empty buffer, then takes exactly what is freed
  task automatic waiting_allocations();
    longint start;
    logic [FREE_W-1:0] run;
    int chunk;
    queue_mode = 0;
    packet_cells = 16;
    alloc_percent = 100;
    repeat (50) @(posedge clk);
    start = granted_total;
    alloc_percent = 0;
    repeat (50) @(posedge clk);
    if (granted_total != start) fail("cells granted from an empty buffer");
    for (int round = 0; round < 3; round++) begin
      start = granted_total;
      run_mode = 1;
      if (!pick_run(-1, run, chunk)) fail("nothing owned to free");
      run_mode = 0;
      source_run[8]   <= run;
      source_valid[8] <= 1'b1;
      repeat (40) @(posedge clk);
      if (granted_total - start != run[CELL_W+:2] + 1)
        fail($sformatf(
             "%0d cells granted after %0d were freed", granted_total - start, run[CELL_W+:2] + 1));
    end
    quiesce();
    packet_cells = 0;
    check_quiet();
  endtask

  // eight-cell packets on every pipe while every source frees what is owned
  task automatic sustained(int mode, string name);
    real alloc_rate;
    real free_rate;
    queue_mode = 0;
    packet_cells = 8;
    run_mode = mode;
    alloc_percent = 100;
    free_percent = 100;
    repeat (200) @(posedge clk);
    measure_start();
    repeat (3000) @(posedge clk);
    measuring  = 1'b0;
    alloc_rate = real'(measure_alloc) / real'(measure_cycles);
    free_rate  = real'(measure_free) / real'(measure_cycles);
    $display("[%0d cells] sustained, frees of %s: %0.2f cells allocated and %0.2f freed per cycle",
             NUM_CELLS, name, alloc_rate, free_rate);
    if (CHECK_RATES && mode == 1 && alloc_rate < ALLOC_RATE_MIN)
      fail($sformatf("sustained allocation rate %0.2f below %0.1f", alloc_rate, ALLOC_RATE_MIN));
    quiesce();
    packet_cells = 0;
    run_mode = 0;
    check_quiet();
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
    granted_total = 0;
    measuring = 1'b0;
    hot_chunk = -1;
    cover_own = 0;
    cover_pop = 0;
    cover_steal = 0;
    cover_two_pops_one_queue = 0;
    cover_partial = 0;
    cover_eight = 0;
    cover_sixteen = 0;
    cover_merge = 0;
    cover_pop_merge = 0;
    cover_forward_free = 0;
    cover_forward_pop = 0;
    cover_relist = 0;
    rst_n = 1'b0;
    clear_stimulus();
    scoreboard_reset();

    apply_reset(3);
    wait_init();
    check_quiet();
    phase("reset and sweep");

    allocation_rate(2, "a queue per pipe");
    free_everything();
    phase("allocation rate, a queue per pipe");

    allocation_rate(3, "one queue on every pipe");
    free_everything();
    phase("allocation rate, one queue");

    allocate_everything();
    free_rate();
    phase("free rate");

    allocate_everything();
    fragmented_rate();
    phase("fragmented allocation");

    eight_every_cycle();
    phase("eight allocations every cycle");

    free_everything();
    allocate_everything();
    nine_runs_one_cycle();
    phase("nine runs in one cycle");

    sixteen_frees_one_cycle();
    phase("sixteen frees in one cycle");

    frees_meet_pop();
    phase("frees meet a pop");

    waiting_allocations();
    phase("allocations wait on an empty buffer");

    free_everything();
    sustained(1, "whole chunks");
    sustained(0, "random runs");
    phase("sustained churn");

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
