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

    input  wire [         3:0] tr_alloc_req,
    input  wire [        23:0] tr_alloc_queue,
    output wire [         3:0] fc_alloc_grant,
    output wire [         3:0] fc_alloc_valid,
    output wire [4*CELL_W-1:0] fc_alloc_cell,

    input  wire [         7:0] dq_free_valid,
    input  wire [8*FREE_W-1:0] dq_free_run,
    output wire [         7:0] fc_dq_free_ready,

    input  wire              po_free_valid,
    input  wire [FREE_W-1:0] po_free_run,
    output wire              fc_po_free_ready,

    output wire [        4:0] fc_credit_dequeue,
    output wire [        4:0] fc_credit_evict,
    output wire [COUNT_W-1:0] fc_free_cells
);

  localparam PIPES = `SBM_PIPES;
  localparam PIPE_W = `SBM_PIPE_W;
  localparam QUEUES = `SBM_QUEUES;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam CHUNK_CELLS = `SBM_CHUNK_CELLS;
  localparam CHUNK_SHIFT = `SBM_CHUNK_SHIFT;
  localparam CHUNKS = NUM_CELLS / CHUNK_CELLS;
  localparam CHUNK_W = CELL_W - CHUNK_SHIFT;
  localparam LIST_COUNT_W = CHUNK_W + 1;
  localparam RUN_COUNT_W = `SBM_RUN_COUNT_W;
  localparam SOURCES = `SBM_PORTS + 1;
  localparam SOURCE_W = 4;
  localparam SOURCE_SLOTS = 1 << SOURCE_W;
  localparam PUSHOUT_SOURCE = `SBM_PORTS;
  localparam CREDIT_W = 5;

  // a granted cell is on fc_alloc_valid this many cycles after the grant
  localparam ALLOC_LATENCY = 3;

  // chunk state entry {listed, free mask}
  localparam ENTRY_W = CHUNK_CELLS + 1;
  localparam LISTED_BIT = CHUNK_CELLS;

  // allocation sources
  localparam SOURCE_OWN = 2'd0;
  localparam SOURCE_POP = 2'd1;
  localparam SOURCE_STEAL = 2'd2;

  // lowest set bit of a four-cell mask, as a one-hot mask and an index
  function [CHUNK_CELLS-1:0] lowest_mask;
    input [CHUNK_CELLS-1:0] mask;
    begin
      lowest_mask = mask & (~mask + 1'b1);
    end
  endfunction

  // the top cell is the only one left when the lower three are clear
  function [CHUNK_SHIFT-1:0] lowest_index;
    input [CHUNK_CELLS-2:0] mask;
    begin
      lowest_index = {~mask[0] & ~mask[1], ~mask[0] & (mask[1] | ~mask[2])};
    end
  endfunction

  function [2:0] mask_count;
    input [CHUNK_CELLS-1:0] mask;
    begin
      mask_count = {2'b00, mask[0]} + {2'b00, mask[1]} + {2'b00, mask[2]} + {2'b00, mask[3]};
    end
  endfunction

  // initialization sweep
  reg                init_done_reg;
  reg  [CHUNK_W-1:0] sweep_chunk_reg;
  wire               sweep_last = (sweep_chunk_reg == {CHUNK_W{1'b1}});

  assign init_done = init_done_reg;

  // per-queue open chunks
  reg [CHUNK_W-1:0] open_chunk_reg[0:QUEUES-1];
  reg [CHUNK_CELLS-1:0] open_slack_reg[0:QUEUES-1];
  reg [QUEUES-1:0] slack_nonempty;
  integer queue_index;

  always @(*) begin
    for (queue_index = 0; queue_index < QUEUES; queue_index = queue_index + 1) begin
      slack_nonempty[queue_index] = |open_slack_reg[queue_index];
    end
  end

  // donor queue for stealing, one cycle stale and rechecked at use
  reg               donor_valid_reg;
  reg [QUEUE_W-1:0] donor_queue_reg;
  reg               donor_found;
  reg [QUEUE_W-1:0] donor_queue;

  always @(*) begin
    donor_found = 1'b0;
    donor_queue = {QUEUE_W{1'b0}};
    for (queue_index = QUEUES - 1; queue_index >= 0; queue_index = queue_index - 1) begin
      if (slack_nonempty[queue_index]) begin
        donor_found = 1'b1;
        donor_queue = queue_index[QUEUE_W-1:0];
      end
    end
  end

  wire [CHUNK_CELLS-1:0] donor_slack = open_slack_reg[donor_queue_reg];
  wire donor_avail = donor_valid_reg && (|donor_slack);

  // chunk list pointers
  reg [CHUNK_W-1:0] list_head_reg;
  reg [CHUNK_W-1:0] list_tail_reg;
  reg [LIST_COUNT_W-1:0] list_count_reg;
  wire list_avail = (list_count_reg != {LIST_COUNT_W{1'b0}});

  // delivery line of ALLOC_LATENCY stages, the pop uses stages one and two
  reg [ALLOC_LATENCY-1:0] line_valid_reg;
  reg [ALLOC_LATENCY*PIPE_W-1:0] line_pipe_reg;
  reg [QUEUE_W-1:0] stage1_queue_reg;
  reg stage1_pop_reg;
  reg [CELL_W-1:0] stage1_cell_reg;
  reg [QUEUE_W-1:0] stage2_queue_reg;
  reg stage2_pop_reg;
  reg [CELL_W-1:0] stage2_cell_reg;
  reg [CELL_W-1:0] out_cell_reg;
  wire stage1_valid = line_valid_reg[0];
  wire stage2_valid = line_valid_reg[1];
  wire out_valid = line_valid_reg[ALLOC_LATENCY-1];
  wire [PIPE_W-1:0] out_pipe = line_pipe_reg[(ALLOC_LATENCY-1)*PIPE_W+:PIPE_W];

  wire pop_reads_mask = stage1_valid && stage1_pop_reg;

  // free source arbitration
  wire [SOURCES-1:0] free_valid = {po_free_valid, dq_free_valid};
  // padded to a power of two so that every source index selects a defined run
  wire [SOURCE_SLOTS*FREE_W-1:0] free_runs = {
    {((SOURCE_SLOTS - SOURCES) * FREE_W) {1'b0}}, po_free_run, dq_free_run
  };
  reg [SOURCE_W-1:0] free_pointer_reg;
  wire free_enable = init_done_reg && !pop_reads_mask;
  reg [SOURCES-1:0] free_above;
  reg free_found;
  reg [SOURCE_W-1:0] free_source;
  integer source_index;

  always @(*) begin
    for (source_index = 0; source_index < SOURCES; source_index = source_index + 1) begin
      free_above[source_index] = free_valid[source_index] && (source_index >= free_pointer_reg);
    end
    free_found  = 1'b0;
    free_source = {SOURCE_W{1'b0}};
    for (source_index = SOURCES - 1; source_index >= 0; source_index = source_index - 1) begin
      if (free_valid[source_index]) begin
        free_found  = 1'b1;
        free_source = source_index[SOURCE_W-1:0];
      end
    end
    for (source_index = SOURCES - 1; source_index >= 0; source_index = source_index - 1) begin
      if (free_above[source_index]) free_source = source_index[SOURCE_W-1:0];
    end
  end

  wire free_accept = free_enable && free_found;
  wire [SOURCES-1:0] free_ready = free_accept ? ({{(SOURCES - 1) {1'b0}}, 1'b1} << free_source) :
      {SOURCES{1'b0}};

  assign fc_dq_free_ready = free_ready[SOURCES-2:0];
  assign fc_po_free_ready = free_ready[PUSHOUT_SOURCE];

  // accepted run decode
  wire    [     FREE_W-1:0] free_run = free_runs[free_source*FREE_W+:FREE_W];
  wire    [     CELL_W-1:0] free_first = free_run[CELL_W-1:0];
  wire    [RUN_COUNT_W-1:0] free_count_minus_one = free_run[CELL_W+:RUN_COUNT_W];
  wire    [CHUNK_CELLS-1:0] free_span = 4'b1111 >> (2'd3 - free_count_minus_one);
  wire    [CHUNK_CELLS-1:0] free_mask = free_span << free_first[CHUNK_SHIFT-1:0];
  wire    [    CHUNK_W-1:0] free_chunk = free_first[CELL_W-1:CHUNK_SHIFT];

  // allocation arbitration
  reg     [     PIPE_W-1:0] alloc_pointer_reg;
  reg     [      PIPES-1:0] own_avail;
  reg     [      PIPES-1:0] refill_busy;
  reg     [      PIPES-1:0] alloc_candidate;
  wire    [      PIPES-1:0] alloc_grant;
  wire                      any_free_valid = |free_valid;

  // a pop waits one cycle after a pop when a free is waiting, so frees get the mask port
  wire                      pop_allowed = list_avail && !(pop_reads_mask && any_free_valid);

  integer                   pipe_index;
  reg     [    QUEUE_W-1:0] request_queue;

  always @(*) begin
    for (pipe_index = 0; pipe_index < PIPES; pipe_index = pipe_index + 1) begin
      request_queue = tr_alloc_queue[pipe_index*QUEUE_W+:QUEUE_W];
      own_avail[pipe_index] = slack_nonempty[request_queue];
      refill_busy[pipe_index] = (stage1_valid && stage1_pop_reg &&
                                 stage1_queue_reg == request_queue) ||
          (stage2_valid && stage2_pop_reg && stage2_queue_reg == request_queue);
      alloc_candidate[pipe_index] = init_done_reg && tr_alloc_req[pipe_index] &&
          !refill_busy[pipe_index] &&
          (own_avail[pipe_index] || (list_avail ? pop_allowed : donor_avail));
    end
  end

  reg [PIPES-1:0] alloc_above;
  reg alloc_found;
  reg [PIPE_W-1:0] grant_pipe;

  always @(*) begin
    for (pipe_index = 0; pipe_index < PIPES; pipe_index = pipe_index + 1) begin
      alloc_above[pipe_index] = alloc_candidate[pipe_index] && (pipe_index >= alloc_pointer_reg);
    end
    alloc_found = |alloc_candidate;
    grant_pipe  = {PIPE_W{1'b0}};
    for (pipe_index = PIPES - 1; pipe_index >= 0; pipe_index = pipe_index - 1) begin
      if (alloc_candidate[pipe_index]) grant_pipe = pipe_index[PIPE_W-1:0];
    end
    for (pipe_index = PIPES - 1; pipe_index >= 0; pipe_index = pipe_index - 1) begin
      if (alloc_above[pipe_index]) grant_pipe = pipe_index[PIPE_W-1:0];
    end
  end

  assign alloc_grant = alloc_found ? ({{(PIPES - 1) {1'b0}}, 1'b1} << grant_pipe) : {PIPES{1'b0}};
  assign fc_alloc_grant = alloc_grant;

  wire alloc_any = alloc_found;

  wire [QUEUE_W-1:0] grant_queue = tr_alloc_queue[grant_pipe*QUEUE_W+:QUEUE_W];
  wire [CHUNK_CELLS-1:0] grant_slack = open_slack_reg[grant_queue];
  wire [1:0] grant_source = (|grant_slack) ? SOURCE_OWN : (list_avail ? SOURCE_POP : SOURCE_STEAL);
  wire [QUEUE_W-1:0] take_queue = (grant_source == SOURCE_OWN) ? grant_queue : donor_queue_reg;
  wire [CHUNK_CELLS-1:0] take_slack = (grant_source == SOURCE_OWN) ? grant_slack : donor_slack;
  wire take_slack_cell = alloc_any && (grant_source != SOURCE_POP);
  wire pop_start = alloc_any && (grant_source == SOURCE_POP);
  wire [CELL_W-1:0] take_cell = {
    open_chunk_reg[take_queue], lowest_index(take_slack[CHUNK_CELLS-2:0])
  };

  // chunk list storage
  wire [CHUNK_W-1:0] list_read_chunk;
  reg list_write;
  reg [CHUNK_W-1:0] list_write_addr;
  reg [CHUNK_W-1:0] list_write_chunk;

  sbm_ram_1r1w #(
      .WIDTH(CHUNK_W),
      .DEPTH(CHUNKS)
  ) u_list_ram (
      .clk         (clk),
      .read_enable (pop_start),
      .read_addr   (list_head_reg),
      .read_data   (list_read_chunk),
      .write_enable(list_write),
      .write_addr  (list_write_addr),
      .write_data  (list_write_chunk)
  );

  // chunk state read-modify-write, read stage
  wire mask_read = pop_reads_mask || free_accept;
  wire [CHUNK_W-1:0] mask_read_chunk = pop_reads_mask ? list_read_chunk : free_chunk;
  wire [ENTRY_W-1:0] mask_read_entry;

  reg modify_valid_reg;
  reg modify_pop_reg;
  reg modify_evict_reg;
  reg [CHUNK_W-1:0] modify_chunk_reg;
  reg [CHUNK_CELLS-1:0] modify_mask_reg;

  // last write, forwarded because the RAM returns old data on a same-cycle read
  reg forward_valid_reg;
  reg [CHUNK_W-1:0] forward_chunk_reg;
  reg [ENTRY_W-1:0] forward_entry_reg;

  // modify stage
  wire [ENTRY_W-1:0] modify_old = (forward_valid_reg && forward_chunk_reg == modify_chunk_reg) ?
      forward_entry_reg : mask_read_entry;
  wire modify_old_listed = modify_old[LISTED_BIT];
  wire [CHUNK_CELLS-1:0] modify_old_mask = modify_old[CHUNK_CELLS-1:0];
  wire modify_free = modify_valid_reg && !modify_pop_reg;
  wire modify_take = modify_valid_reg && modify_pop_reg;
  wire [CHUNK_CELLS-1:0] merged_mask = modify_old_mask | modify_mask_reg;
  wire list_push = modify_free && !modify_old_listed;
  wire [ENTRY_W-1:0] modify_entry = modify_pop_reg ? {ENTRY_W{1'b0}} : {1'b1, merged_mask};
  wire [2:0] merged_cells = mask_count(modify_mask_reg);
  wire [CHUNK_CELLS-1:0] popped_first = lowest_mask(modify_old_mask);

  // mask storage write port, shared with the sweep
  reg mask_write;
  reg [CHUNK_W-1:0] mask_write_chunk;
  reg [ENTRY_W-1:0] mask_write_entry;

  always @(*) begin
    if (!init_done_reg) begin
      mask_write       = 1'b1;
      mask_write_chunk = sweep_chunk_reg;
      mask_write_entry = {1'b1, {CHUNK_CELLS{1'b1}}};
      list_write       = 1'b1;
      list_write_addr  = sweep_chunk_reg;
      list_write_chunk = sweep_chunk_reg;
    end else begin
      mask_write       = modify_valid_reg;
      mask_write_chunk = modify_chunk_reg;
      mask_write_entry = modify_entry;
      list_write       = list_push;
      list_write_addr  = list_tail_reg;
      list_write_chunk = modify_chunk_reg;
    end
  end

  sbm_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(CHUNKS)
  ) u_mask_ram (
      .clk         (clk),
      .read_enable (mask_read),
      .read_addr   (mask_read_chunk),
      .read_data   (mask_read_entry),
      .write_enable(mask_write),
      .write_addr  (mask_write_chunk),
      .write_data  (mask_write_entry)
  );

  // chunk state pipeline registers
  always @(posedge clk) begin
    if (!rst_n) begin
      modify_valid_reg  <= 1'b0;
      modify_pop_reg    <= 1'b0;
      modify_evict_reg  <= 1'b0;
      modify_chunk_reg  <= {CHUNK_W{1'b0}};
      modify_mask_reg   <= {CHUNK_CELLS{1'b0}};
      forward_valid_reg <= 1'b0;
      forward_chunk_reg <= {CHUNK_W{1'b0}};
      forward_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      modify_valid_reg  <= mask_read;
      modify_pop_reg    <= pop_reads_mask;
      modify_evict_reg  <= !pop_reads_mask && (free_source == PUSHOUT_SOURCE);
      modify_chunk_reg  <= mask_read_chunk;
      modify_mask_reg   <= pop_reads_mask ? {CHUNK_CELLS{1'b0}} : free_mask;
      forward_valid_reg <= modify_valid_reg;
      forward_chunk_reg <= modify_chunk_reg;
      forward_entry_reg <= modify_entry;
    end
  end

  // credits and free count
  assign fc_credit_dequeue = (modify_free && !modify_evict_reg) ? {2'b00, merged_cells} :
      {CREDIT_W{1'b0}};
  assign fc_credit_evict = (modify_free && modify_evict_reg) ? {2'b00, merged_cells} :
      {CREDIT_W{1'b0}};

  reg [COUNT_W-1:0] free_cells_reg;
  wire [COUNT_W-1:0] free_cells_gain = modify_free ? {{(COUNT_W - 3) {1'b0}}, merged_cells} :
      {COUNT_W{1'b0}};

  assign fc_free_cells = free_cells_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_cells_reg <= {COUNT_W{1'b0}};
    end else if (!init_done_reg) begin
      if (sweep_last) free_cells_reg <= NUM_CELLS[COUNT_W-1:0];
    end else begin
      free_cells_reg <= free_cells_reg + free_cells_gain - {{(COUNT_W - 1) {1'b0}}, alloc_any};
    end
  end

  // sweep and list pointers
  wire [LIST_COUNT_W-1:0] list_count_next = list_count_reg + {{CHUNK_W{1'b0}}, list_push} -
      {{CHUNK_W{1'b0}}, pop_start};

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg   <= 1'b0;
      sweep_chunk_reg <= {CHUNK_W{1'b0}};
      list_head_reg   <= {CHUNK_W{1'b0}};
      list_tail_reg   <= {CHUNK_W{1'b0}};
      list_count_reg  <= {LIST_COUNT_W{1'b0}};
    end else if (!init_done_reg) begin
      sweep_chunk_reg <= sweep_chunk_reg + 1'b1;
      if (sweep_last) begin
        init_done_reg  <= 1'b1;
        list_count_reg <= CHUNKS[LIST_COUNT_W-1:0];
      end
    end else begin
      if (pop_start) list_head_reg <= list_head_reg + 1'b1;
      if (list_push) list_tail_reg <= list_tail_reg + 1'b1;
      list_count_reg <= list_count_next;
    end
  end

  // arbitration pointers and donor
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_pointer_reg <= {PIPE_W{1'b0}};
      free_pointer_reg  <= {SOURCE_W{1'b0}};
      donor_valid_reg   <= 1'b0;
      donor_queue_reg   <= {QUEUE_W{1'b0}};
    end else begin
      if (alloc_any) alloc_pointer_reg <= grant_pipe + 1'b1;
      if (free_accept) begin
        if (free_source == SOURCES - 1) free_pointer_reg <= {SOURCE_W{1'b0}};
        else free_pointer_reg <= free_source + 1'b1;
      end
      donor_valid_reg <= donor_found;
      donor_queue_reg <= donor_queue;
    end
  end

  // open chunks: slack taken at grant, refilled by a pop two cycles later
  always @(posedge clk) begin
    if (!rst_n) begin
      for (queue_index = 0; queue_index < QUEUES; queue_index = queue_index + 1) begin
        open_chunk_reg[queue_index] <= {CHUNK_W{1'b0}};
        open_slack_reg[queue_index] <= {CHUNK_CELLS{1'b0}};
      end
    end else begin
      if (take_slack_cell) begin
        open_slack_reg[take_queue] <= take_slack & ~lowest_mask(take_slack);
      end
      if (modify_take) begin
        open_chunk_reg[stage2_queue_reg] <= modify_chunk_reg;
        open_slack_reg[stage2_queue_reg] <= modify_old_mask & ~popped_first;
      end
    end
  end

  // delivery pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg   <= {ALLOC_LATENCY{1'b0}};
      line_pipe_reg    <= {(ALLOC_LATENCY * PIPE_W) {1'b0}};
      stage1_queue_reg <= {QUEUE_W{1'b0}};
      stage1_pop_reg   <= 1'b0;
      stage1_cell_reg  <= {CELL_W{1'b0}};
      stage2_queue_reg <= {QUEUE_W{1'b0}};
      stage2_pop_reg   <= 1'b0;
      stage2_cell_reg  <= {CELL_W{1'b0}};
      out_cell_reg     <= {CELL_W{1'b0}};
    end else begin
      line_valid_reg <= {line_valid_reg[ALLOC_LATENCY-2:0], alloc_any};
      line_pipe_reg <= {line_pipe_reg[(ALLOC_LATENCY-1)*PIPE_W-1:0], grant_pipe};
      stage1_queue_reg <= grant_queue;
      stage1_pop_reg <= pop_start;
      stage1_cell_reg <= take_cell;
      stage2_queue_reg <= stage1_queue_reg;
      stage2_pop_reg <= stage1_pop_reg && stage1_valid;
      stage2_cell_reg <= stage1_cell_reg;
      out_cell_reg <= modify_take ? {modify_chunk_reg, lowest_index(
          modify_old_mask[CHUNK_CELLS-2:0]
      )} : stage2_cell_reg;
    end
  end

  assign fc_alloc_valid = out_valid ? ({{(PIPES - 1) {1'b0}}, 1'b1} << out_pipe) : {PIPES{1'b0}};
  assign fc_alloc_cell  = {PIPES{out_cell_reg}};

endmodule
