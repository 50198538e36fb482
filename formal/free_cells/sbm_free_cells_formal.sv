`include "sbm_defs.vh"

module sbm_free_cells_formal #(
    parameter int NUM_CELLS = 128,
    parameter int CELL_W = $clog2(NUM_CELLS),
    parameter int COUNT_W = CELL_W + 1,
    parameter int FREE_W = `SBM_FREE_W(CELL_W),
    parameter int QUEUES_USED = 4,
    parameter bit CHECK_CELLS = 1'b1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         7:0] tr_alloc_count,
    input logic [        23:0] tr_alloc_queue,
    input logic [         7:0] dq_free_valid,
    input logic [8*FREE_W-1:0] dq_free_run,
    input logic                po_free_valid,
    input logic [  FREE_W-1:0] po_free_run,
    input logic [  CELL_W-1:0] watched
);

  localparam int PIPES = 4;
  localparam int SLOTS = 8;
  localparam int SOURCES = 9;
  localparam int ALLOC_LATENCY = 2;
  localparam int CHUNK_W = CELL_W - 2;
  localparam int CHUNKS = NUM_CELLS / 4;
  localparam int BANKS = 16;
  localparam int LOCAL_W = CHUNK_W - 4;
  localparam int BANK_DEPTH = 1 << LOCAL_W;
  localparam int BUFFER_DEPTH = 2;
  localparam int READY_DEPTH = 32;
  localparam int QUEUES = 64;
  localparam int WRITERS = PIPES + 1;
  localparam int PLACE_W = 8;

  logic                init_done;
  logic [         7:0] fc_alloc_grant;
  logic [         7:0] fc_alloc_valid;
  logic [8*CELL_W-1:0] fc_alloc_cell;
  logic [         7:0] fc_dq_free_ready;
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

  function automatic logic [3:0] run_mask(input logic [FREE_W-1:0] run);
    return (4'b1111 >> (2'd3 - run[CELL_W+:2])) << run[1:0];
  endfunction

  // one reset at the start
  logic init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @* begin
    if (init_reg)
      assume (!rst_n);
      else assume (rst_n);
  end

  // The tree never asks for more than two cells. Requests name the first QUEUES_USED queues,
  // as many as there are pipes, which keeps the solver fast.
  always @* begin
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      assume (tr_alloc_count[pipe*2+:2] != 2'd3);
      assume (tr_alloc_queue[pipe*6+:6] < QUEUES_USED);
    end
  end

  // Every property is stated for one cell, chosen by the solver and held by an assumption. As
  // the choice is free, the proof holds for every cell.
  logic [CELL_W-1:0] watched_reg;

  always @(posedge clk) watched_reg <= watched;

  always @* begin
    if (!init_reg) assume (watched == watched_reg);
  end

  function automatic logic has_watched(input logic [CELL_W-1:0] target,
                                       input logic [CHUNK_W-1:0] chunk, input logic [3:0] mask);
    return chunk == target[CELL_W-1:2] && mask[target[1:0]];
  endfunction

  // offered runs stay in one chunk and are held stable until taken
  wire [SOURCES-1:0] free_valid = {po_free_valid, dq_free_valid};
  wire [SOURCES-1:0] free_ready = {fc_po_free_ready, fc_dq_free_ready};
  wire [SOURCES*FREE_W-1:0] free_runs = {po_free_run, dq_free_run};

  logic [SOURCES-1:0] waiting_reg;
  logic [SOURCES*FREE_W-1:0] waiting_runs_reg;
  logic [SOURCES-1:0] offers_watched;

  always @* begin
    for (int source = 0; source < SOURCES; source++) begin
      logic [FREE_W-1:0] run;
      run = free_runs[source*FREE_W+:FREE_W];
      offers_watched[source] = free_valid[source] &&
          has_watched(watched, run[CELL_W-1:2], run_mask(run));
      if (free_valid[source]) assume (({1'b0, run[1:0]} + {1'b0, run[CELL_W+:2]}) <= 3'd3);
      if (waiting_reg[source]) begin
        assume (free_valid[source]);
        assume (run == waiting_runs_reg[source*FREE_W+:FREE_W]);
      end
    end
  end

  // The watched cell is offered only while the environment holds it, and by one source. For
  // the cell properties every offered cell must be held. The chunk properties let any other
  // cell be offered at any time, which covers every legal environment and more and brings
  // frees into the banks right after the sweep.
  logic watched_held;
  logic [NUM_CELLS-1:0] held;
  logic [NUM_CELLS-1:0] delivered;
  logic [NUM_CELLS-1:0] returned;
  logic [NUM_CELLS-1:0] offered;

  always @* begin
    delivered = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (fc_alloc_valid[slot])
        delivered = delivered | (NUM_CELLS'(1) << fc_alloc_cell[slot*CELL_W+:CELL_W]);
    end
    returned = '0;
    offered  = '0;
    for (int source = 0; source < SOURCES; source++) begin
      logic [FREE_W-1:0] run;
      logic [NUM_CELLS-1:0] cells;
      run   = free_runs[source*FREE_W+:FREE_W];
      cells = NUM_CELLS'(run_mask(run)) << {run[CELL_W-1:2], 2'b00};
      if (free_valid[source]) begin
        if (CHECK_CELLS) assume ((cells & (offered | ~held)) == '0);
        offered = offered | cells;
      end
      if (free_valid[source] && free_ready[source]) returned = returned | cells;
    end
  end
  wire [SLOTS-1:0] delivers_watched;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_delivery
    assign delivers_watched[slot] = fc_alloc_valid[slot] &&
        fc_alloc_cell[slot*CELL_W+:CELL_W] == watched;
  end

  always @* begin
    if (offers_watched != '0)
      assume (watched_held && (offers_watched & (offers_watched - 1'b1)) == '0);
  end

  // the grants each delivery answers
  logic [SLOTS-1:0] grant_line[ALLOC_LATENCY];
  logic [SLOTS-1:0] expected_valid;

  always @* begin
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      expected_valid[pipe*2]   = fc_alloc_grant[pipe*2+:2] != 2'd0;
      expected_valid[pipe*2+1] = fc_alloc_grant[pipe*2+:2] == 2'd2;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      watched_held     <= 1'b0;
      held             <= '0;
      waiting_reg      <= '0;
      waiting_runs_reg <= '0;
      grant_line[0]    <= '0;
      grant_line[1]    <= '0;
    end else begin
      held <= (held | delivered) & ~returned;
      if (delivers_watched != '0) watched_held <= 1'b1;
      if ((offers_watched & free_ready) != '0) watched_held <= 1'b0;
      waiting_reg      <= free_valid & ~free_ready;
      waiting_runs_reg <= free_runs;
      grant_line[0]    <= expected_valid;
      grant_line[1]    <= grant_line[0];
    end
  end

  // free-run buffers
  wire [FREE_W-1:0] buffer_entry[SOURCES][BUFFER_DEPTH];
  wire [1:0] buffer_count[SOURCES];
  wire buffer_read[SOURCES];
  wire buffer_write[SOURCES];
  wire [SOURCES-1:0] merge_take = dut.merge_take;

  for (genvar source = 0; source < SOURCES; source++) begin : g_buffer_view
    for (genvar entry = 0; entry < BUFFER_DEPTH; entry++) begin : g_entry
      assign buffer_entry[source][entry] = dut.g_buffer[source].u_buffer.store_reg[entry];
    end
    assign buffer_count[source] = dut.g_buffer[source].u_buffer.count_reg;
    assign buffer_read[source]  = dut.g_buffer[source].u_buffer.rd_ptr_reg;
    assign buffer_write[source] = dut.g_buffer[source].u_buffer.wr_ptr_reg;
  end

  // banks: masks, the two stages ahead of the write, lists and pops
  wire [4:0] mask_entry[CHUNKS];
  wire [LOCAL_W-1:0] list_entry[BANKS][BANK_DEPTH];
  wire [LOCAL_W-1:0] list_head[BANKS];
  wire [LOCAL_W-1:0] list_tail[BANKS];
  wire [LOCAL_W:0] list_count[BANKS];
  wire [LOCAL_W-1:0] list_read_local[BANKS];
  wire [BANKS-1:0] issue_valid;
  wire [BANKS-1:0] issue_pop;
  wire [LOCAL_W-1:0] issue_local[BANKS];
  wire [3:0] issue_mask[BANKS];
  wire [BANKS-1:0] modify_valid;
  wire [BANKS-1:0] modify_pop;
  wire [LOCAL_W-1:0] modify_local[BANKS];
  wire [3:0] modify_mask[BANKS];
  wire [4:0] modify_old[BANKS];
  wire [BANKS-1:0] pop_pending = dut.pop_pending_reg;
  wire [BANKS-1:0] pop_stage_valid = dut.pop_stage_valid_reg;
  wire [BANKS*LOCAL_W-1:0] pop_stage_local = dut.pop_stage_local_reg;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_view
    for (genvar index = 0; index < BANK_DEPTH; index++) begin : g_entry
      assign mask_entry[index*BANKS+bank] = dut.g_bank[bank].u_bank.u_mask_ram.g_flops.mem[index];
      assign list_entry[bank][index] = dut.g_bank[bank].u_bank.u_list_ram.g_flops.mem[index];
    end
    assign list_head[bank] = dut.g_bank[bank].u_bank.list_head_reg;
    assign list_tail[bank] = dut.g_bank[bank].u_bank.list_tail_reg;
    assign list_count[bank] = dut.g_bank[bank].u_bank.list_count_reg;
    assign list_read_local[bank] = dut.g_bank[bank].u_bank.list_read_local;
    assign issue_valid[bank] = dut.g_bank[bank].u_bank.issue_valid_reg;
    assign issue_pop[bank] = dut.g_bank[bank].u_bank.issue_pop_reg;
    assign issue_local[bank] = dut.g_bank[bank].u_bank.issue_local_reg;
    assign issue_mask[bank] = dut.g_bank[bank].u_bank.issue_mask_reg;
    assign modify_valid[bank] = dut.g_bank[bank].u_bank.modify_valid_reg;
    assign modify_pop[bank] = dut.g_bank[bank].u_bank.modify_pop_reg;
    assign modify_local[bank] = dut.g_bank[bank].u_bank.modify_local_reg;
    assign modify_mask[bank] = dut.g_bank[bank].u_bank.modify_mask_reg;
    assign modify_old[bank] = dut.g_bank[bank].u_bank.modify_old;
  end

  // ready buffer
  wire [CHUNK_W-1:0] ready_chunk[READY_DEPTH];
  wire [3:0] ready_mask[READY_DEPTH];
  wire [4:0] ready_head = dut.ready_head;
  wire [5:0] ready_count = dut.ready_count;
  wire [5:0] in_flight = dut.in_flight_reg;

  for (genvar slot = 0; slot < READY_DEPTH; slot++) begin : g_ready_view
    assign ready_chunk[slot] = dut.ready_chunk_reg[slot];
    assign ready_mask[slot]  = dut.ready_mask_reg[slot];
  end

  // open chunks, with the writes of the cycle before on top
  wire [CHUNK_W-1:0] open_chunk[QUEUES];
  wire [3:0] open_slack[QUEUES];
  wire [WRITERS-1:0] pending_valid = dut.u_alloc.pending_valid_reg;
  wire [5:0] pending_queue[WRITERS];
  wire [CHUNK_W-1:0] pending_chunk[WRITERS];
  wire [3:0] pending_slack[WRITERS];

  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_open_view
    assign open_chunk[queue] = dut.u_alloc.open_chunk_reg[queue];
    assign open_slack[queue] = dut.u_alloc.open_slack_reg[queue];
  end

  for (genvar writer = 0; writer < WRITERS; writer++) begin : g_pending_view
    assign pending_queue[writer] = dut.u_alloc.pending_queue_reg[writer];
    assign pending_chunk[writer] = dut.u_alloc.pending_chunk_reg[writer];
    assign pending_slack[writer] = dut.u_alloc.pending_slack_reg[writer];
  end

  // granted cells on their way
  wire [SLOTS-1:0] line_valid = dut.u_alloc.line_valid_reg[0];
  wire [SLOTS*CELL_W-1:0] line_cell = dut.u_alloc.line_cell_reg[0];

  // places of the watched cell
  logic [PLACE_W-1:0] watched_free;
  logic [PLACE_W-1:0] watched_granted;
  logic [PLACE_W-1:0] watched_delivered;

  always @* begin
    watched_free = '0;
    for (int source = 0; source < SOURCES; source++) begin
      for (int entry = 0; entry < BUFFER_DEPTH; entry++) begin
        logic [FREE_W-1:0] run;
        run = buffer_entry[source][buffer_read[source]^entry[0]];
        if (entry < buffer_count[source] && has_watched(watched, run[CELL_W-1:2], run_mask(run)))
          watched_free = watched_free + 1'b1;
      end
    end

    for (int bank = 0; bank < BANKS; bank++) begin
      if (issue_valid[bank] && has_watched(
              watched, {issue_local[bank], 4'(bank)}, issue_mask[bank]
          ))
        watched_free = watched_free + 1'b1;
      if (modify_valid[bank] && has_watched(
              watched, {modify_local[bank], 4'(bank)}, modify_mask[bank]
          ))
        watched_free = watched_free + 1'b1;
    end

    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      if (has_watched(watched, CHUNK_W'(chunk), mask_entry[chunk][3:0]))
        watched_free = watched_free + 1'b1;
    end

    for (int entry = 0; entry < READY_DEPTH; entry++) begin
      logic [4:0] slot;
      slot = ready_head + 5'(entry);
      if (entry < ready_count) begin
        if (has_watched(watched, ready_chunk[slot], ready_mask[slot]))
          watched_free = watched_free + 1'b1;
      end
    end

    for (int queue = 0; queue < QUEUES; queue++) begin
      logic [CHUNK_W-1:0] chunk;
      logic [3:0] slack;
      chunk = open_chunk[queue];
      slack = open_slack[queue];
      for (int writer = 0; writer < WRITERS; writer++) begin
        if (pending_valid[writer] && pending_queue[writer] == 6'(queue)) begin
          chunk = pending_chunk[writer];
          slack = pending_slack[writer];
        end
      end
      if (has_watched(watched, chunk, slack)) watched_free = watched_free + 1'b1;
    end

    watched_granted   = '0;
    watched_delivered = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (line_valid[slot] && line_cell[slot*CELL_W+:CELL_W] == watched)
        watched_granted = watched_granted + 1'b1;
      if (delivers_watched[slot]) watched_delivered = watched_delivered + 1'b1;
    end
  end

  wire [PLACE_W-1:0] watched_places = watched_free + watched_granted + watched_delivered +
      PLACE_W'(watched_held);

  // chunk lists: a chunk is listed once, or its pop is on the way, exactly when its flag is set
  logic [BANKS-1:0] list_consistent;

  always @* begin
    for (int bank = 0; bank < BANKS; bank++) begin
      list_consistent[bank] = list_count[bank] <= BANK_DEPTH;
      for (int index = 0; index < BANK_DEPTH; index++) begin
        logic [4:0] entry;
        logic [2:0] places;
        entry  = mask_entry[index*BANKS+bank];
        places = '0;
        for (int position = 0; position < BANK_DEPTH; position++) begin
          if (position < list_count[bank] &&
              list_entry[bank][LOCAL_W'(list_head[bank]+position)] == LOCAL_W'(index))
            places = places + 1'b1;
        end
        if (pop_pending[bank] && list_read_local[bank] == LOCAL_W'(index)) places = places + 1'b1;
        if (pop_stage_valid[bank] && pop_stage_local[bank*LOCAL_W+:LOCAL_W] == LOCAL_W'(index))
          places = places + 1'b1;
        if (issue_valid[bank] && issue_pop[bank] && issue_local[bank] == LOCAL_W'(index))
          places = places + 1'b1;
        if (modify_valid[bank] && modify_pop[bank] && modify_local[bank] == LOCAL_W'(index))
          places = places + 1'b1;
        if (places != {2'b00, entry[4]}) list_consistent[bank] = 1'b0;
        if (entry[4] != (entry[3:0] != 4'd0)) list_consistent[bank] = 1'b0;
      end
    end
  end

  // frees merged into a bank, and its pop, name one chunk
  logic [BANKS-1:0] merge_one_chunk;

  always @* begin
    merge_one_chunk = '1;
    for (int source = 0; source < SOURCES; source++) begin
      logic [FREE_W-1:0] run;
      logic [3:0] bank;
      logic [LOCAL_W-1:0] local_index;
      run = buffer_entry[source][buffer_read[source]];
      bank = run[2+:4];
      local_index = run[CELL_W-1-:LOCAL_W];
      if (merge_take[source]) begin
        if (pop_stage_valid[bank] && pop_stage_local[bank*LOCAL_W+:LOCAL_W] != local_index)
          merge_one_chunk[bank] = 1'b0;
        for (int other = 0; other < SOURCES; other++) begin
          logic [FREE_W-1:0] other_run;
          other_run = buffer_entry[other][buffer_read[other]];
          if (merge_take[other] && other_run[2+:4] == bank &&
              other_run[CELL_W-1-:LOCAL_W] != local_index)
            merge_one_chunk[bank] = 1'b0;
        end
      end
    end
  end

  // Facts a later step relies on. The solver keeps every proved assertion as an assumption of
  // the following steps, so these keep each step close to one transition.
  logic [BANKS-1:0] modify_current;
  logic [5:0] pops_in_flight;

  always @* begin
    pops_in_flight = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      modify_current[bank] = !modify_valid[bank] ||
          modify_old[bank] == mask_entry[{modify_local[bank], 4'(bank)}];
      pops_in_flight = pops_in_flight + 6'(pop_pending[bank]) + 6'(pop_stage_valid[bank]) +
          6'(issue_valid[bank] && issue_pop[bank]) + 6'(modify_valid[bank] && modify_pop[bank]);
    end
  end

  // at most one pending write per queue
  logic pending_distinct;

  always @* begin
    pending_distinct = 1'b1;
    for (int writer = 0; writer < WRITERS; writer++) begin
      for (int other = writer + 1; other < WRITERS; other++) begin
        if (pending_valid[writer] && pending_valid[other] &&
            pending_queue[writer] == pending_queue[other])
          pending_distinct = 1'b0;
      end
    end
  end

  // bookkeeping that the steps above rely on, and the state of the sweep
  wire [LOCAL_W-1:0] sweep_local = dut.sweep_local_reg;
  wire [3:0] free_pointer = dut.free_pointer_reg;
  logic bookkeeping;
  logic sweep_state;

  always @* begin
    bookkeeping = free_pointer < SOURCES && line_valid == grant_line[0];
    for (int source = 0; source < SOURCES; source++) begin
      if (buffer_count[source] > BUFFER_DEPTH) bookkeeping = 1'b0;
      if (buffer_write[source] != (buffer_read[source] ^ buffer_count[source][0]))
        bookkeeping = 1'b0;
    end
    for (int group = 0; group < BANKS / 4; group++) begin
      logic [3:0] stages[4];
      stages[0] = pop_pending[group*4+:4];
      stages[1] = pop_stage_valid[group*4+:4];
      stages[2] = issue_valid[group*4+:4] & issue_pop[group*4+:4];
      stages[3] = modify_valid[group*4+:4] & modify_pop[group*4+:4];
      for (int stage = 0; stage < 4; stage++) begin
        if ((stages[stage] & (stages[stage] - 1'b1)) != '0) bookkeeping = 1'b0;
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (list_tail[bank] != LOCAL_W'(list_head[bank] + list_count[bank])) bookkeeping = 1'b0;
      if (issue_valid[bank] && !issue_pop[bank] && issue_mask[bank] == '0) bookkeeping = 1'b0;
      if (modify_valid[bank] && !modify_pop[bank] && modify_mask[bank] == '0) bookkeeping = 1'b0;
    end

    sweep_state = issue_valid == '0 && modify_valid == '0 && pop_pending == '0 &&
        pop_stage_valid == '0 && ready_count == '0 && in_flight == '0 &&
        pending_valid == '0 && line_valid == '0 && grant_line[1] == '0 && !watched_held;
    for (int source = 0; source < SOURCES; source++) begin
      if (buffer_count[source] != '0) sweep_state = 1'b0;
    end
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (open_slack[queue] != '0) sweep_state = 1'b0;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (list_count[bank] != '0 || list_head[bank] != '0) sweep_state = 1'b0;
      for (int index = 0; index < BANK_DEPTH; index++) begin
        if (index < sweep_local && (mask_entry[index*BANKS+bank] != 5'h1f ||
                                    list_entry[bank][index] != LOCAL_W'(index)))
          sweep_state = 1'b0;
      end
    end
  end

  logic init_done_last;

  always @(posedge clk) begin
    if (!rst_n) init_done_last <= 1'b0;
    else init_done_last <= init_done;
  end

  // checked on the values of each step itself
  always @* begin
    if (!init_reg) begin
      // grants and deliveries
      for (int pipe = 0; pipe < PIPES; pipe++)
      assert (fc_alloc_grant[pipe*2+:2] <= tr_alloc_count[pipe*2+:2]);
      assert (fc_alloc_valid == grant_line[1]);
      if (!init_done) assert (fc_alloc_grant == '0 && free_ready == '0);
      if (init_done_last) assert (init_done);

      // exclusive ownership
      if (CHECK_CELLS) begin
        assert (watched_delivered <= 1);
        if (watched_delivered != 0) assert (!watched_held);
        if (init_done && watched_delivered != 0) assert (watched_free == 0);
      end

      // every cell in exactly one place
      if (init_done) begin
        if (CHECK_CELLS) assert (watched_places == 1);
        assert (pending_distinct);
      end

      // the modify stage reads each entry as it stands, pops in flight have room
      if (init_done) begin
        assert (modify_current == '1);
        assert (in_flight == pops_in_flight);
        assert (ready_count + in_flight <= READY_DEPTH);
      end

      assert (bookkeeping);
      if (!init_done) assert (sweep_state);

      // lists, and frees meeting a pop
      if (init_done) assert (list_consistent == '1);
      assert (merge_one_chunk == '1);
    end
  end

endmodule
