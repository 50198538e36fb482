`include "sbm_defs.vh"

module sbm_free_cells_sva #(
    parameter int NUM_CELLS = 65536,
    parameter int CELL_W = $clog2(NUM_CELLS),
    parameter int COUNT_W = CELL_W + 1,
    parameter int FREE_W = `SBM_FREE_W(CELL_W),
    parameter int LOCAL_W = CELL_W - 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic                init_done,
    input logic [         7:0] tr_alloc_count,
    input logic [         7:0] fc_alloc_grant,
    input logic [         7:0] fc_alloc_valid,
    input logic [8*CELL_W-1:0] fc_alloc_cell,
    input logic [         7:0] dq_free_valid,
    input logic [8*FREE_W-1:0] dq_free_run,
    input logic [         7:0] fc_dq_free_ready,
    input logic                po_free_valid,
    input logic [  FREE_W-1:0] po_free_run,
    input logic                fc_po_free_ready,
    input logic [ COUNT_W-1:0] fc_free_cells,

    input logic [           8:0] merge_take,
    input logic [          15:0] pop_pending_reg,
    input logic [          15:0] pop_stage_valid_reg,
    input logic [16*LOCAL_W-1:0] pop_stage_local_reg,
    input logic [16*LOCAL_W-1:0] list_read_local,
    input logic [           4:0] ready_head,
    input logic [           5:0] ready_count,
    input logic [           5:0] in_flight_reg,
    input logic [           3:0] free_pointer_reg,
    input logic [   LOCAL_W-1:0] sweep_local_reg,
    input logic [    CELL_W-3:0] ready_chunk_reg    [32],
    input logic [           3:0] ready_mask_reg     [32]
);

  localparam int PIPES = 4;
  localparam int SLOTS = 8;
  localparam int SOURCES = 9;
  localparam int CHUNK_W = CELL_W - 2;
  localparam int CHUNKS = NUM_CELLS / 4;
  localparam int BANKS = 16;
  localparam int BANK_DEPTH = 1 << LOCAL_W;
  localparam int BUFFER_DEPTH = 2;
  localparam int READY_DEPTH = 32;
  localparam int QUEUES = 64;
  localparam int WRITERS = PIPES + 1;

  function automatic logic [NUM_CELLS-1:0] chunk_cells(input logic [CHUNK_W-1:0] chunk,
                                                       input logic [3:0] mask);
    return NUM_CELLS'(mask) << {chunk, 2'b00};
  endfunction

  function automatic logic [3:0] run_mask(input logic [FREE_W-1:0] run);
    return (4'b1111 >> (2'd3 - run[CELL_W+:2])) << run[1:0];
  endfunction

  wire [SOURCES-1:0] free_valid = {po_free_valid, dq_free_valid};
  wire [SOURCES-1:0] free_ready = {fc_po_free_ready, fc_dq_free_ready};
  wire [SOURCES*FREE_W-1:0] free_runs = {po_free_run, dq_free_run};

  // cells of each offered run, and of the deliveries
  logic [NUM_CELLS-1:0] run_cells[SOURCES];
  logic [NUM_CELLS-1:0] offered_before[SOURCES+1];
  logic [SOURCES-1:0] run_in_chunk;
  logic [NUM_CELLS-1:0] returned;
  logic [NUM_CELLS-1:0] delivered;
  logic [SLOTS-1:0] expected_valid;

  always_comb begin
    offered_before[0] = '0;
    returned = '0;
    for (int source = 0; source < SOURCES; source++) begin
      logic [FREE_W-1:0] run;
      run = free_runs[source*FREE_W+:FREE_W];
      run_cells[source] = chunk_cells(run[CELL_W-1:2], run_mask(run));
      run_in_chunk[source] = ({1'b0, run[1:0]} + {1'b0, run[CELL_W+:2]}) <= 3'd3;
      offered_before[source+1] = offered_before[source] |
          (free_valid[source] ? run_cells[source] : '0);
      if (free_valid[source] && free_ready[source]) returned = returned | run_cells[source];
    end
    delivered = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (fc_alloc_valid[slot])
        delivered = delivered | (NUM_CELLS'(1) << fc_alloc_cell[slot*CELL_W+:CELL_W]);
    end
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      expected_valid[pipe*2]   = fc_alloc_grant[pipe*2+:2] != 2'd0;
      expected_valid[pipe*2+1] = fc_alloc_grant[pipe*2+:2] == 2'd2;
    end
  end

  // cells held by the environment, and the delivery line
  logic [NUM_CELLS-1:0] held;
  logic [SLOTS-1:0] grant_line[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held          <= '0;
      grant_line[0] <= '0;
      grant_line[1] <= '0;
    end else begin
      held          <= (held | delivered) & ~returned;
      grant_line[0] <= expected_valid;
      grant_line[1] <= grant_line[0];
    end
  end

  // views of the buffers, banks and open chunks
  wire [FREE_W-1:0] buffer_entry[SOURCES][BUFFER_DEPTH];
  wire [1:0] buffer_count[SOURCES];
  wire buffer_read[SOURCES];
  wire buffer_write[SOURCES];
  wire [4:0] mask_entry[CHUNKS];
  wire [LOCAL_W-1:0] list_entry[BANKS][BANK_DEPTH];
  wire [LOCAL_W-1:0] list_head[BANKS];
  wire [LOCAL_W-1:0] list_tail[BANKS];
  wire [LOCAL_W:0] list_count[BANKS];
  wire [BANKS-1:0] issue_valid;
  wire [BANKS-1:0] issue_pop;
  wire [LOCAL_W-1:0] issue_local[BANKS];
  wire [3:0] issue_mask[BANKS];
  wire [BANKS-1:0] modify_valid;
  wire [BANKS-1:0] modify_pop;
  wire [LOCAL_W-1:0] modify_local[BANKS];
  wire [3:0] modify_mask[BANKS];
  wire [4:0] modify_old[BANKS];
  wire [CHUNK_W-1:0] open_chunk[QUEUES];
  wire [3:0] open_slack[QUEUES];
  wire [WRITERS-1:0] pending_valid;
  wire [5:0] pending_queue[WRITERS];
  wire [CHUNK_W-1:0] pending_chunk[WRITERS];
  wire [3:0] pending_slack[WRITERS];
  wire [SLOTS-1:0] line_valid;
  wire [SLOTS*CELL_W-1:0] line_cell;

  for (genvar source = 0; source < SOURCES; source++) begin : g_buffer_view
    for (genvar entry = 0; entry < BUFFER_DEPTH; entry++) begin : g_entry
      assign buffer_entry[source][entry] = g_buffer[source].u_buffer.store_reg[entry];
    end
    assign buffer_count[source] = g_buffer[source].u_buffer.count_reg;
    assign buffer_read[source]  = g_buffer[source].u_buffer.rd_ptr_reg;
    assign buffer_write[source] = g_buffer[source].u_buffer.wr_ptr_reg;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_view
    for (genvar index = 0; index < BANK_DEPTH; index++) begin : g_entry
      assign mask_entry[index*BANKS+bank] = g_bank[bank].u_bank.u_mask_ram.g_flops.mem[index];
      assign list_entry[bank][index] = g_bank[bank].u_bank.u_list_ram.g_flops.mem[index];
    end
    assign list_head[bank] = g_bank[bank].u_bank.list_head_reg;
    assign list_tail[bank] = g_bank[bank].u_bank.list_tail_reg;
    assign list_count[bank] = g_bank[bank].u_bank.list_count_reg;
    assign issue_valid[bank] = g_bank[bank].u_bank.issue_valid_reg;
    assign issue_pop[bank] = g_bank[bank].u_bank.issue_pop_reg;
    assign issue_local[bank] = g_bank[bank].u_bank.issue_local_reg;
    assign issue_mask[bank] = g_bank[bank].u_bank.issue_mask_reg;
    assign modify_valid[bank] = g_bank[bank].u_bank.modify_valid_reg;
    assign modify_pop[bank] = g_bank[bank].u_bank.modify_pop_reg;
    assign modify_local[bank] = g_bank[bank].u_bank.modify_local_reg;
    assign modify_mask[bank] = g_bank[bank].u_bank.modify_mask_reg;
    assign modify_old[bank] = g_bank[bank].u_bank.modify_old;
  end

  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_open_view
    assign open_chunk[queue] = u_alloc.open_chunk_reg[queue];
    assign open_slack[queue] = u_alloc.open_slack_reg[queue];
  end

  for (genvar writer = 0; writer < WRITERS; writer++) begin : g_pending_view
    assign pending_queue[writer] = u_alloc.pending_queue_reg[writer];
    assign pending_chunk[writer] = u_alloc.pending_chunk_reg[writer];
    assign pending_slack[writer] = u_alloc.pending_slack_reg[writer];
  end

  assign pending_valid = u_alloc.pending_valid_reg;
  assign line_valid = u_alloc.line_valid_reg[0];
  assign line_cell = u_alloc.line_cell_reg[0];

  // every place a cell can be in
  logic [NUM_CELLS-1:0] free_union;
  logic [NUM_CELLS-1:0] place_union;
  int place_total;
  int mask_total;
  int ready_total;
  int slack_total;
  logic pending_distinct;

  always_comb begin
    free_union  = '0;
    place_total = 0;
    for (int source = 0; source < SOURCES; source++) begin
      for (int entry = 0; entry < BUFFER_DEPTH; entry++) begin
        logic [FREE_W-1:0] run;
        run = buffer_entry[source][buffer_read[source]^entry[0]];
        if (entry < buffer_count[source]) begin
          free_union  = free_union | chunk_cells(run[CELL_W-1:2], run_mask(run));
          place_total = place_total + $countones(run_mask(run));
        end
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (issue_valid[bank]) begin
        free_union  = free_union | chunk_cells({issue_local[bank], 4'(bank)}, issue_mask[bank]);
        place_total = place_total + $countones(issue_mask[bank]);
      end
      if (modify_valid[bank]) begin
        free_union  = free_union | chunk_cells({modify_local[bank], 4'(bank)}, modify_mask[bank]);
        place_total = place_total + $countones(modify_mask[bank]);
      end
    end

    mask_total = 0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      free_union = free_union | chunk_cells(CHUNK_W'(chunk), mask_entry[chunk][3:0]);
      mask_total = mask_total + $countones(mask_entry[chunk][3:0]);
    end

    ready_total = 0;
    for (int entry = 0; entry < READY_DEPTH; entry++) begin
      logic [4:0] slot;
      slot = ready_head + 5'(entry);
      if (entry < ready_count) begin
        free_union  = free_union | chunk_cells(ready_chunk_reg[slot], ready_mask_reg[slot]);
        ready_total = ready_total + $countones(ready_mask_reg[slot]);
      end
    end

    slack_total = 0;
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
      free_union  = free_union | chunk_cells(chunk, slack);
      slack_total = slack_total + $countones(slack);
    end

    place_union = free_union | delivered | held;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (line_valid[slot])
        place_union = place_union | (NUM_CELLS'(1) << line_cell[slot*CELL_W+:CELL_W]);
    end
    place_total = place_total + mask_total + ready_total + slack_total + $countones(line_valid) +
        $countones(fc_alloc_valid) + $countones(held);

    pending_distinct = 1'b1;
    for (int writer = 0; writer < WRITERS; writer++) begin
      for (int other = writer + 1; other < WRITERS; other++) begin
        if (pending_valid[writer] && pending_valid[other] &&
            pending_queue[writer] == pending_queue[other])
          pending_distinct = 1'b0;
      end
    end
  end

  // chunk lists: a chunk is listed once, or its pop is on the way, exactly when its flag is set
  logic [BANKS-1:0] list_consistent;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [BANK_DEPTH-1:0] listed;
      int places[BANK_DEPTH];
      list_consistent[bank] = list_count[bank] <= BANK_DEPTH;
      foreach (places[index]) places[index] = 0;
      for (int position = 0; position < BANK_DEPTH; position++) begin
        if (position < list_count[bank])
          places[list_entry[bank][LOCAL_W'(list_head[bank]+position)]]++;
      end
      if (pop_pending_reg[bank]) places[list_read_local[bank*LOCAL_W+:LOCAL_W]]++;
      if (pop_stage_valid_reg[bank]) places[pop_stage_local_reg[bank*LOCAL_W+:LOCAL_W]]++;
      if (issue_valid[bank] && issue_pop[bank]) places[issue_local[bank]]++;
      if (modify_valid[bank] && modify_pop[bank]) places[modify_local[bank]]++;
      for (int index = 0; index < BANK_DEPTH; index++) begin
        logic [4:0] entry;
        entry = mask_entry[index*BANKS+bank];
        if (places[index] != int'(entry[4])) list_consistent[bank] = 1'b0;
        if (entry[4] != (entry[3:0] != 4'd0)) list_consistent[bank] = 1'b0;
      end
    end
  end

  // the modify stage sees each entry as it stands, and the pops in flight
  logic [BANKS-1:0] modify_current;
  int pops_in_flight;

  always_comb begin
    pops_in_flight = 0;
    for (int bank = 0; bank < BANKS; bank++) begin
      modify_current[bank] = !modify_valid[bank] ||
          modify_old[bank] == mask_entry[{modify_local[bank], 4'(bank)}];
      pops_in_flight = pops_in_flight + int'(pop_pending_reg[bank]) +
          int'(pop_stage_valid_reg[bank]) + int'(issue_valid[bank] && issue_pop[bank]) +
          int'(modify_valid[bank] && modify_pop[bank]);
    end
  end

  // frees merged into a bank, and its pop, name one chunk
  logic [BANKS-1:0] merge_one_chunk;

  always_comb begin
    merge_one_chunk = '1;
    for (int source = 0; source < SOURCES; source++) begin
      logic [FREE_W-1:0] run;
      logic [3:0] bank;
      run  = buffer_entry[source][buffer_read[source]];
      bank = run[2+:4];
      if (merge_take[source]) begin
        if (pop_stage_valid_reg[bank] &&
            pop_stage_local_reg[bank*LOCAL_W+:LOCAL_W] != run[CELL_W-1-:LOCAL_W])
          merge_one_chunk[bank] = 1'b0;
        for (int other = 0; other < SOURCES; other++) begin
          logic [FREE_W-1:0] other_run;
          other_run = buffer_entry[other][buffer_read[other]];
          if (merge_take[other] && other_run[2+:4] == bank &&
              other_run[CELL_W-1-:LOCAL_W] != run[CELL_W-1-:LOCAL_W])
            merge_one_chunk[bank] = 1'b0;
        end
      end
    end
  end

  // bookkeeping of buffers, pops and lists, and the state of the sweep
  logic bookkeeping;
  logic sweep_state;

  always_comb begin
    bookkeeping = free_pointer_reg < SOURCES && line_valid == grant_line[0];
    for (int source = 0; source < SOURCES; source++) begin
      if (buffer_count[source] > BUFFER_DEPTH) bookkeeping = 1'b0;
      if (buffer_write[source] != (buffer_read[source] ^ buffer_count[source][0]))
        bookkeeping = 1'b0;
    end
    for (int group = 0; group < BANKS / 4; group++) begin
      logic [3:0] stages[4];
      stages[0] = pop_pending_reg[group*4+:4];
      stages[1] = pop_stage_valid_reg[group*4+:4];
      stages[2] = issue_valid[group*4+:4] & issue_pop[group*4+:4];
      stages[3] = modify_valid[group*4+:4] & modify_pop[group*4+:4];
      for (int stage = 0; stage < 4; stage++) begin
        if (!$onehot0(stages[stage])) bookkeeping = 1'b0;
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (list_tail[bank] != LOCAL_W'(list_head[bank] + list_count[bank])) bookkeeping = 1'b0;
      if (issue_valid[bank] && !issue_pop[bank] && issue_mask[bank] == '0) bookkeeping = 1'b0;
      if (modify_valid[bank] && !modify_pop[bank] && modify_mask[bank] == '0) bookkeeping = 1'b0;
    end

    sweep_state = issue_valid == '0 && modify_valid == '0 && pop_pending_reg == '0 &&
        pop_stage_valid_reg == '0 && ready_count == '0 && in_flight_reg == '0 &&
        pending_valid == '0 && line_valid == '0 && grant_line[1] == '0 && held == '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (buffer_count[source] != '0) sweep_state = 1'b0;
    end
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (open_slack[queue] != '0) sweep_state = 1'b0;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (list_count[bank] != '0 || list_head[bank] != '0) sweep_state = 1'b0;
      for (int index = 0; index < BANK_DEPTH; index++) begin
        if (index < sweep_local_reg && (mask_entry[index*BANKS+bank] != 5'h1f ||
                                        list_entry[bank][index] != LOCAL_W'(index)))
          sweep_state = 1'b0;
      end
    end
  end

  // legal environment
  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
    m_count_legal :
    assume property (@(posedge clk) disable iff (!rst_n) tr_alloc_count[pipe*2+:2] != 2'd3);

    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        fc_alloc_grant[pipe*2+:2] <= tr_alloc_count[pipe*2+:2]);
  end

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    m_run_legal :
    assume property (@(posedge clk) disable iff (!rst_n)
        free_valid[source] |-> run_in_chunk[source] && (run_cells[source] & ~held) == '0 &&
        (run_cells[source] & offered_before[source]) == '0);

    m_run_hold :
    assume property (@(posedge clk) disable iff (!rst_n)
        free_valid[source] && !free_ready[source] |=> free_valid[source] &&
        $stable(
        free_runs[source*FREE_W+:FREE_W]
    ));
  end

  // grants and deliveries
  a_delivery_line :
  assert property (@(posedge clk) disable iff (!rst_n) fc_alloc_valid == grant_line[1]);

  a_idle_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> fc_alloc_grant == '0 && free_ready == '0);

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  // exclusive ownership
  a_delivered_once :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      delivered
  ) == $countones(
      fc_alloc_valid
  ));

  a_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) (delivered & held) == '0);

  a_not_free :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> (delivered & free_union) == '0);

  // every cell in exactly one place, and the count of those free
  a_one_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> place_union == '1 && place_total == NUM_CELLS);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> fc_free_cells == mask_total + ready_total + slack_total + $countones(
      line_valid
  ));

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fc_free_cells <= NUM_CELLS);

  a_pending_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> pending_distinct);

  // forwarding, and room for the pops in flight
  a_modify_current :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> modify_current == '1);

  a_pops_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> in_flight_reg == pops_in_flight && ready_count + in_flight_reg <= READY_DEPTH);

  a_bookkeeping :
  assert property (@(posedge clk) disable iff (!rst_n) bookkeeping);

  a_sweep_state :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> sweep_state);

  // lists, and frees meeting a pop
  a_list_once :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> list_consistent == '1);

  a_merge_one_chunk :
  assert property (@(posedge clk) disable iff (!rst_n) merge_one_chunk == '1);

endmodule

bind sbm_free_cells sbm_free_cells_sva #(
    .NUM_CELLS(NUM_CELLS),
    .CELL_W   (CELL_W),
    .COUNT_W  (COUNT_W),
    .FREE_W   (FREE_W),
    .LOCAL_W  (LOCAL_W)
) u_free_cells_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .tr_alloc_count     (tr_alloc_count),
    .fc_alloc_grant     (fc_alloc_grant),
    .fc_alloc_valid     (fc_alloc_valid),
    .fc_alloc_cell      (fc_alloc_cell),
    .dq_free_valid      (dq_free_valid),
    .dq_free_run        (dq_free_run),
    .fc_dq_free_ready   (fc_dq_free_ready),
    .po_free_valid      (po_free_valid),
    .po_free_run        (po_free_run),
    .fc_po_free_ready   (fc_po_free_ready),
    .fc_free_cells      (fc_free_cells),
    .merge_take         (merge_take),
    .pop_pending_reg    (pop_pending_reg),
    .pop_stage_valid_reg(pop_stage_valid_reg),
    .pop_stage_local_reg(pop_stage_local_reg),
    .list_read_local    (list_read_local),
    .ready_head         (ready_head),
    .ready_count        (ready_count),
    .in_flight_reg      (in_flight_reg),
    .free_pointer_reg   (free_pointer_reg),
    .sweep_local_reg    (sweep_local_reg),
    .ready_chunk_reg    (ready_chunk_reg),
    .ready_mask_reg     (ready_mask_reg)
);
