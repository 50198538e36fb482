`include "sbm_defs.vh"

module sbm_free_cells #(
    parameter NUM_CELLS = 65536,
    parameter CELL_W = $clog2(NUM_CELLS),
    parameter COUNT_W = CELL_W + 1,
    parameter FREE_W = `SBM_FREE_W(CELL_W)
) (
    input wire clk,
    input wire rst_n,

    output wire init_done,

    input  wire [         7:0] tr_alloc_count,
    input  wire [        23:0] tr_alloc_queue,
    output wire [         7:0] fc_alloc_grant,
    output wire [         7:0] fc_alloc_valid,
    output wire [8*CELL_W-1:0] fc_alloc_cell,

    input  wire [         7:0] dq_free_valid,
    input  wire [8*FREE_W-1:0] dq_free_run,
    output wire [         7:0] fc_dq_free_ready,

    input  wire              po_free_valid,
    input  wire [FREE_W-1:0] po_free_run,
    output wire              fc_po_free_ready,

    output wire [COUNT_W-1:0] fc_free_cells
);

  localparam CHUNK_CELLS = `SBM_CHUNK_CELLS;
  localparam CHUNK_SHIFT = `SBM_CHUNK_SHIFT;
  localparam CHUNK_W = CELL_W - CHUNK_SHIFT;
  localparam RUN_COUNT_W = `SBM_RUN_COUNT_W;
  localparam BANKS = 16;
  localparam BANK_W = 4;
  localparam LOCAL_W = CHUNK_W - BANK_W;
  localparam SOURCES = `SBM_PORTS + 1;
  localparam SOURCE_W = 4;
  localparam PUSHOUT_SOURCE = `SBM_PORTS;
  localparam CREDIT_W = 6;

  // popped chunks wait here with their free masks, already taken out of the banks
  localparam READY_DEPTH = 32;
  localparam READY_W = 5;
  localparam READY_COUNT_W = 6;
  localparam READ_PORTS = 4;
  localparam POPS_MAX = 4;
  localparam GROUPS = 4;
  localparam GROUP_W = 2;
  localparam GROUP_BANKS = 4;
  localparam MEMBER_W = 2;

  // initialization sweep, every bank in parallel
  reg                init_done_reg;
  reg  [LOCAL_W-1:0] sweep_local_reg;
  wire               sweep_write = !init_done_reg;
  wire               sweep_last = (sweep_local_reg == {LOCAL_W{1'b1}});

  assign init_done = init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg   <= 1'b0;
      sweep_local_reg <= {LOCAL_W{1'b0}};
    end else if (!init_done_reg) begin
      sweep_local_reg <= sweep_local_reg + 1'b1;
      if (sweep_last) init_done_reg <= 1'b1;
    end
  end

  // bank outputs
  wire    [            BANKS-1:0] list_nonempty;
  wire    [    BANKS*LOCAL_W-1:0] list_read_local;
  wire    [            BANKS-1:0] take_valid;
  wire    [    BANKS*LOCAL_W-1:0] take_local;
  wire    [BANKS*CHUNK_CELLS-1:0] take_mask;

  // pop selection: each group of four banks pops from at most one, rotating, and pops wait
  // until the buffer has room for four. A pop read in cycle A is a bank operation in A+2 and
  // reaches the buffer at the end of A+4.
  reg     [         MEMBER_W-1:0] pop_pointer_reg;
  reg     [            BANKS-1:0] pop_read;
  reg     [            BANKS-1:0] pop_pending_reg;
  reg     [            BANKS-1:0] pop_stage_valid_reg;
  reg     [    BANKS*LOCAL_W-1:0] pop_stage_local_reg;
  reg     [    READY_COUNT_W-1:0] ready_count;
  reg     [    READY_COUNT_W-1:0] in_flight_reg;
  reg     [    READY_COUNT_W-1:0] pop_room;
  reg                             pop_enable;
  reg                             group_found;
  reg     [                  2:0] pops_issued;
  reg     [           BANK_W-1:0] pop_bank;
  reg     [            BANKS-1:0] pop_hold;
  integer                         bank_index;
  integer                         group;
  integer                         offset;

  always @(*) begin
    pop_room   = READY_DEPTH[READY_COUNT_W-1:0] - ready_count - in_flight_reg;
    pop_enable = init_done_reg && (pop_room >= POPS_MAX);
    pop_read   = {BANKS{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_found = 1'b0;
      for (offset = 0; offset < GROUP_BANKS; offset = offset + 1) begin
        pop_bank = {group[GROUP_W-1:0], pop_pointer_reg + offset[MEMBER_W-1:0]};
        if (pop_enable && list_nonempty[pop_bank] && !pop_hold[pop_bank] && !group_found) begin
          pop_read[pop_bank] = 1'b1;
          group_found = 1'b1;
        end
      end
    end
    pops_issued = 3'd0;
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      pops_issued = pops_issued + {2'b00, pop_read[bank_index]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pop_pointer_reg     <= {MEMBER_W{1'b0}};
      pop_pending_reg     <= {BANKS{1'b0}};
      pop_stage_valid_reg <= {BANKS{1'b0}};
      pop_stage_local_reg <= {(BANKS * LOCAL_W) {1'b0}};
    end else begin
      pop_pointer_reg     <= pop_pointer_reg + 1'b1;
      pop_pending_reg     <= pop_read;
      pop_stage_valid_reg <= pop_pending_reg;
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
        if (pop_pending_reg[bank_index]) begin
          pop_stage_local_reg[bank_index*LOCAL_W+:LOCAL_W] <=
              list_read_local[bank_index*LOCAL_W+:LOCAL_W];
        end
      end
    end
  end

  // free sources, each through a two-entry buffer so that ready comes from a register
  wire [       SOURCES-1:0] free_valid = {po_free_valid, dq_free_valid};
  wire [SOURCES*FREE_W-1:0] free_runs = {po_free_run, dq_free_run};
  wire [       SOURCES-1:0] buffer_full;
  wire [       SOURCES-1:0] buffer_empty;
  wire [SOURCES*FREE_W-1:0] buffer_runs;
  wire [       SOURCES-1:0] free_ready = init_done_reg ? ~buffer_full : {SOURCES{1'b0}};
  reg  [       SOURCES-1:0] merge_take;

  assign fc_dq_free_ready = free_ready[SOURCES-2:0];
  assign fc_po_free_ready = free_ready[PUSHOUT_SOURCE];

  genvar buffer;
  generate
    for (buffer = 0; buffer < SOURCES; buffer = buffer + 1) begin : g_buffer
      // the count is read by the bound checker only
      /* verilator lint_off UNUSEDSIGNAL */
      wire [1:0] buffer_count;
      /* verilator lint_on UNUSEDSIGNAL */

      sbm_fifo #(
          .WIDTH(FREE_W),
          .DEPTH(2)
      ) u_buffer (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (free_valid[buffer] && free_ready[buffer]),
          .push_data(free_runs[buffer*FREE_W+:FREE_W]),
          .pop      (merge_take[buffer]),
          .pop_data (buffer_runs[buffer*FREE_W+:FREE_W]),
          .empty    (buffer_empty[buffer]),
          .full     (buffer_full[buffer]),
          .count    (buffer_count)
      );
    end
  endgenerate

  // run decode at the buffer heads
  reg     [   SOURCE_W-1:0] free_pointer_reg;
  reg     [   SOURCE_W-1:0] source_rank         [0:SOURCES-1];
  reg     [    CHUNK_W-1:0] source_chunk        [0:SOURCES-1];
  reg     [     BANK_W-1:0] source_bank         [0:SOURCES-1];
  reg     [    LOCAL_W-1:0] source_local        [0:SOURCES-1];
  reg     [CHUNK_CELLS-1:0] source_mask         [0:SOURCES-1];
  reg     [            2:0] source_cells        [0:SOURCES-1];
  reg     [    SOURCES-1:0] source_blocked;
  reg     [     CELL_W-1:0] run_first;
  reg     [RUN_COUNT_W-1:0] run_count_minus_one;
  reg     [CHUNK_CELLS-1:0] run_span;
  integer                   source;
  integer                   other;

  // the first head in rotating order wins a bank, and later ones join it only for its chunk
  always @(*) begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      run_first = buffer_runs[source*FREE_W+:CELL_W];
      run_count_minus_one = buffer_runs[source*FREE_W+CELL_W+:RUN_COUNT_W];
      run_span = 4'b1111 >> (2'd3 - run_count_minus_one);
      source_chunk[source] = run_first[CELL_W-1:CHUNK_SHIFT];
      source_bank[source] = run_first[CHUNK_SHIFT+:BANK_W];
      source_local[source] = run_first[CELL_W-1-:LOCAL_W];
      source_mask[source] = run_span << run_first[CHUNK_SHIFT-1:0];
      source_cells[source] = {1'b0, run_count_minus_one} + 3'd1;
      source_rank[source] = (source >= free_pointer_reg) ? source[SOURCE_W-1:0] - free_pointer_reg :
          source[SOURCE_W-1:0] + SOURCES[SOURCE_W-1:0] - free_pointer_reg;
    end
    for (source = 0; source < SOURCES; source = source + 1) begin
      source_blocked[source] = pop_stage_valid_reg[source_bank[source]] &&
          (pop_stage_local_reg[source_bank[source]*LOCAL_W+:LOCAL_W] != source_local[source]);
      for (other = 0; other < SOURCES; other = other + 1) begin
        if (other != source && !buffer_empty[other] && source_rank[other] < source_rank[source] &&
            source_bank[other] == source_bank[source] &&
            source_chunk[other] != source_chunk[source])
          source_blocked[source] = 1'b1;
      end
      merge_take[source] = !buffer_empty[source] && !source_blocked[source];
    end
  end

  // A pop reaches its bank operation two cycles after its list read. The pops of the banks
  // named by the runs of the source that ranks first by then are held back, so that a run
  // buffered that early is not blocked by a pop of another chunk when it ranks first.
  localparam [SOURCE_W-1:0] AHEAD = 2;
  localparam [SOURCE_W-1:0] AHEAD_WRAP = SOURCES - 2;
  reg [SOURCES*BANK_W-1:0] newest_bank_reg;
  integer newest;
  integer held;
  wire [SOURCE_W-1:0] ahead_source = (free_pointer_reg >= AHEAD_WRAP) ?
      free_pointer_reg - AHEAD_WRAP : free_pointer_reg + AHEAD;

  // bank of the run pushed last, the second entry of a full buffer
  always @(posedge clk) begin
    if (!rst_n) begin
      newest_bank_reg <= {(SOURCES * BANK_W) {1'b0}};
    end else begin
      for (newest = 0; newest < SOURCES; newest = newest + 1) begin
        if (free_valid[newest] && free_ready[newest]) begin
          newest_bank_reg[newest*BANK_W+:BANK_W] <= free_runs[newest*FREE_W+CHUNK_SHIFT+:BANK_W];
        end
      end
    end
  end

  always @(*) begin
    pop_hold = {BANKS{1'b0}};
    for (held = 0; held < SOURCES; held = held + 1) begin
      if (held[SOURCE_W-1:0] == ahead_source && !buffer_empty[held])
        pop_hold[source_bank[held]] = 1'b1;
      if (held[SOURCE_W-1:0] == ahead_source && buffer_full[held])
        pop_hold[newest_bank_reg[held*BANK_W+:BANK_W]] = 1'b1;
    end
  end

  // bank operations: a pop, the frees merged into it or one chunk's frees
  reg [      BANKS-1:0] op_valid;
  reg [    LOCAL_W-1:0] op_local [0:BANKS-1];
  reg [CHUNK_CELLS-1:0] op_mask  [0:BANKS-1];

  always @(*) begin
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      op_valid[bank_index] = pop_stage_valid_reg[bank_index];
      op_local[bank_index] = pop_stage_valid_reg[bank_index] ?
          pop_stage_local_reg[bank_index*LOCAL_W+:LOCAL_W] : {LOCAL_W{1'b0}};
      op_mask[bank_index] = {CHUNK_CELLS{1'b0}};
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (merge_take[source] && source_bank[source] == bank_index[BANK_W-1:0]) begin
          op_valid[bank_index] = 1'b1;
          op_local[bank_index] = op_local[bank_index] | source_local[source];
          op_mask[bank_index]  = op_mask[bank_index] | source_mask[source];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) free_pointer_reg <= {SOURCE_W{1'b0}};
    else if (free_pointer_reg == SOURCES - 1) free_pointer_reg <= {SOURCE_W{1'b0}};
    else free_pointer_reg <= free_pointer_reg + 1'b1;
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      sbm_free_cells_bank #(
          .LOCAL_W(LOCAL_W)
      ) u_bank (
          .clk            (clk),
          .rst_n          (rst_n),
          .sweep_write    (sweep_write),
          .sweep_local    (sweep_local_reg),
          .sweep_last     (sweep_last),
          .op_valid       (op_valid[bank]),
          .op_pop         (pop_stage_valid_reg[bank]),
          .op_local       (op_local[bank]),
          .op_mask        (op_mask[bank]),
          .pop_read       (pop_read[bank]),
          .list_nonempty  (list_nonempty[bank]),
          .list_read_local(list_read_local[bank*LOCAL_W+:LOCAL_W]),
          .take_valid     (take_valid[bank]),
          .take_local     (take_local[bank*LOCAL_W+:LOCAL_W]),
          .take_mask      (take_mask[bank*CHUNK_CELLS+:CHUNK_CELLS])
      );
    end
  endgenerate

  // ready buffer, written by at most one bank of each group in a cycle
  reg [CHUNK_W-1:0] ready_chunk_reg[0:READY_DEPTH-1];
  reg [CHUNK_CELLS-1:0] ready_mask_reg[0:READY_DEPTH-1];
  reg [READY_W-1:0] ready_head;
  reg [GROUPS-1:0] group_take;
  reg [CHUNK_W-1:0] group_chunk[0:GROUPS-1];
  reg [CHUNK_CELLS-1:0] group_mask[0:GROUPS-1];
  reg [READY_W-1:0] group_slot[0:GROUPS-1];
  reg [2:0] takes_arrived;
  reg [2:0] ready_avail;
  reg [READ_PORTS*CHUNK_W-1:0] ready_chunk;
  reg [READ_PORTS*CHUNK_CELLS-1:0] ready_mask;
  // ready entries taken this cycle, one-hot from none to four
  wire [POPS_MAX:0] pops_taken;
  wire [3:0] cells_granted;
  integer port;

  // The head and count are registered before the pops of the cycle, which
  // come late from the allocator, and the registered pops are taken off at
  // the start of the next cycle. The select is written as an AND-OR, because
  // synthesis turned the priority form into an adder after the select.
  reg [READY_W-1:0] ready_head_reg;
  reg [READY_COUNT_W-1:0] ready_count_reg;
  reg [POPS_MAX:0] pops_taken_reg;

  always @(*) begin
    ready_head  = {READY_W{1'b0}};
    ready_count = {READY_COUNT_W{1'b0}};
    for (port = 0; port <= POPS_MAX; port = port + 1) begin
      ready_head = ready_head |
          ({READY_W{pops_taken_reg[port]}} & (ready_head_reg + port[READY_W-1:0]));
      ready_count = ready_count |
          ({READY_COUNT_W{pops_taken_reg[port]}} & (ready_count_reg - port[READY_COUNT_W-1:0]));
    end
  end

  always @(*) begin
    takes_arrived = 3'd0;
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_take[group]  = 1'b0;
      group_chunk[group] = {CHUNK_W{1'b0}};
      group_mask[group]  = {CHUNK_CELLS{1'b0}};
      for (offset = 0; offset < GROUP_BANKS; offset = offset + 1) begin
        bank_index = group * GROUP_BANKS + offset;
        if (take_valid[bank_index]) begin
          group_take[group] = 1'b1;
          group_chunk[group] = group_chunk[group] |
              {take_local[bank_index*LOCAL_W+:LOCAL_W], bank_index[BANK_W-1:0]};
          group_mask[group] = group_mask[group] | take_mask[bank_index*CHUNK_CELLS+:CHUNK_CELLS];
        end
      end
      group_slot[group] = ready_head + ready_count[READY_W-1:0] + {{(READY_W - 3) {1'b0}}, takes_arrived};
      takes_arrived = takes_arrived + {2'b00, group_take[group]};
    end
    ready_avail = (ready_count > READ_PORTS) ? READ_PORTS[2:0] : ready_count[2:0];
    for (port = 0; port < READ_PORTS; port = port + 1) begin
      ready_chunk[port*CHUNK_W+:CHUNK_W] = ready_chunk_reg[ready_head+port[READY_W-1:0]];
      ready_mask[port*CHUNK_CELLS+:CHUNK_CELLS] = ready_mask_reg[ready_head+port[READY_W-1:0]];
    end
  end

  // a ready entry needs no reset, it is read only below the count
  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (group_take[group]) begin
        ready_chunk_reg[group_slot[group]] <= group_chunk[group];
        ready_mask_reg[group_slot[group]]  <= group_mask[group];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_head_reg  <= {READY_W{1'b0}};
      ready_count_reg <= {READY_COUNT_W{1'b0}};
      pops_taken_reg  <= {{POPS_MAX{1'b0}}, 1'b1};
      in_flight_reg   <= {READY_COUNT_W{1'b0}};
    end else begin
      ready_head_reg <= ready_head;
      ready_count_reg <= ready_count + {{(READY_COUNT_W - 3) {1'b0}}, takes_arrived};
      pops_taken_reg <= pops_taken;
      in_flight_reg   <= in_flight_reg + {{(READY_COUNT_W - 3) {1'b0}}, pops_issued} -
          {{(READY_COUNT_W - 3) {1'b0}}, takes_arrived};
    end
  end

  // No chunk is listed anywhere, so only other queues' slack is left. The flag is one cycle
  // stale, which only delays or brings forward a steal.
  reg list_dry_reg;

  always @(posedge clk) begin
    if (!rst_n) list_dry_reg <= 1'b0;
    else list_dry_reg <= !(|list_nonempty) && (in_flight_reg == {READY_COUNT_W{1'b0}});
  end

  sbm_free_cells_alloc #(
      .NUM_CELLS(NUM_CELLS),
      .CELL_W   (CELL_W),
      .CHUNK_W  (CHUNK_W)
  ) u_alloc (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (init_done_reg),
      .tr_alloc_count(tr_alloc_count),
      .tr_alloc_queue(tr_alloc_queue),
      .fc_alloc_grant(fc_alloc_grant),
      .fc_alloc_valid(fc_alloc_valid),
      .fc_alloc_cell (fc_alloc_cell),
      .ready_chunk   (ready_chunk),
      .ready_mask    (ready_mask),
      .ready_avail   (ready_avail),
      .list_dry      (list_dry_reg),
      .pops_taken    (pops_taken),
      .cells_granted (cells_granted)
  );

  // Credits are counted where the frees merge into the masks. The cells of each merged run are
  // registered before they are summed, to keep the adder off the merge path.
  reg     [         2:0] merged_cells_reg[0:SOURCES-1];
  reg     [CREDIT_W-1:0] accepted_cells;
  reg     [CREDIT_W-1:0] credit_reg;
  reg     [ COUNT_W-1:0] free_cells_reg;
  reg     [         3:0] granted_reg;
  integer                merged;

  always @(*) begin
    accepted_cells = {CREDIT_W{1'b0}};
    for (merged = 0; merged < SOURCES; merged = merged + 1) begin
      accepted_cells = accepted_cells + {{(CREDIT_W - 3) {1'b0}}, merged_cells_reg[merged]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (merged = 0; merged < SOURCES; merged = merged + 1) begin
        merged_cells_reg[merged] <= 3'd0;
      end
      credit_reg <= {CREDIT_W{1'b0}};
    end else begin
      for (merged = 0; merged < SOURCES; merged = merged + 1) begin
        merged_cells_reg[merged] <= merge_take[merged] ? source_cells[merged] : 3'd0;
      end
      credit_reg <= accepted_cells;
    end
  end

  // grants are registered first, so the count drops the cycle after
  always @(posedge clk) begin
    if (!rst_n) begin
      free_cells_reg <= {COUNT_W{1'b0}};
      granted_reg    <= 4'd0;
    end else if (!init_done_reg) begin
      if (sweep_last) free_cells_reg <= NUM_CELLS[COUNT_W-1:0];
    end else begin
      granted_reg <= cells_granted;
      free_cells_reg <= free_cells_reg + {{(COUNT_W - CREDIT_W) {1'b0}}, credit_reg} -
          {{(COUNT_W - 4) {1'b0}}, granted_reg};
    end
  end

  assign fc_free_cells = free_cells_reg;

endmodule
