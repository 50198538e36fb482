`include "sbm_defs.vh"

module sbm_free_cells_alloc #(
    parameter NUM_CELLS = 65536,
    parameter CELL_W = $clog2(NUM_CELLS),
    parameter CHUNK_W = CELL_W - `SBM_CHUNK_SHIFT
) (
    input wire clk,
    input wire rst_n,
    input wire enable,

    input  wire [         7:0] tr_alloc_count,
    input  wire [        23:0] tr_alloc_queue,
    output wire [         7:0] fc_alloc_grant,
    output wire [         7:0] fc_alloc_valid,
    output wire [8*CELL_W-1:0] fc_alloc_cell,

    input  wire [4*CHUNK_W-1:0] ready_chunk,
    input  wire [         15:0] ready_mask,
    input  wire [          2:0] ready_avail,
    input  wire                 list_dry,
    output wire [          4:0] pops_taken,
    output wire [          3:0] cells_granted
);

  localparam PIPES = `SBM_PIPES;
  localparam PIPE_W = `SBM_PIPE_W;
  localparam QUEUES = `SBM_QUEUES;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam CHUNK_CELLS = `SBM_CHUNK_CELLS;
  localparam CHUNK_SHIFT = `SBM_CHUNK_SHIFT;
  localparam SLOTS = 2 * PIPES;
  localparam READ_PORTS = 4;

  // a granted cell is on fc_alloc_valid this many cycles after the grant
  localparam ALLOC_LATENCY = 2;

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

  function two_or_more;
    input [CHUNK_CELLS-1:0] mask;
    begin
      two_or_more = (mask[0] & (mask[1] | mask[2] | mask[3])) | (mask[1] & (mask[2] | mask[3])) |
          (mask[2] & mask[3]);
    end
  endfunction

  // per-queue open chunks
  reg     [    CHUNK_W-1:0] open_chunk_reg [0:QUEUES-1];
  reg     [CHUNK_CELLS-1:0] open_slack_reg [0:QUEUES-1];
  reg     [     QUEUES-1:0] slack_nonempty;
  integer                   queue_index;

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

  // pipes are served in a rotating order, one slot each
  reg [PIPE_W-1:0] rotate_reg;

  // Open-chunk writes land one cycle late, from these registers, so that the lookups below
  // take a pending write of their queue in place of the register.
  localparam WRITERS = PIPES + 1;
  localparam STEAL_WRITER = PIPES;
  reg [WRITERS-1:0] pending_valid_reg;
  reg [QUEUE_W-1:0] pending_queue_reg[0:WRITERS-1];
  reg [CHUNK_CELLS-1:0] pending_slack_reg[0:WRITERS-1];
  reg [CHUNK_W-1:0] pending_chunk_reg[0:WRITERS-1];
  integer writer;

  // per-pipe lookups, ahead of the rotation
  reg [1:0] pipe_want[0:PIPES-1];
  reg [QUEUE_W-1:0] pipe_queue[0:PIPES-1];
  reg [CHUNK_CELLS-1:0] pipe_slack[0:PIPES-1];
  reg [CHUNK_W-1:0] pipe_chunk[0:PIPES-1];
  reg [PIPES-1:0] pipe_match[0:PIPES-1];
  integer pipe_index;
  integer other_pipe;

  always @(*) begin
    for (pipe_index = 0; pipe_index < PIPES; pipe_index = pipe_index + 1) begin
      pipe_want[pipe_index]  = enable ? tr_alloc_count[pipe_index*2+:2] : 2'd0;
      pipe_queue[pipe_index] = tr_alloc_queue[pipe_index*QUEUE_W+:QUEUE_W];
      pipe_slack[pipe_index] = open_slack_reg[pipe_queue[pipe_index]];
      pipe_chunk[pipe_index] = open_chunk_reg[pipe_queue[pipe_index]];
      for (writer = 0; writer < WRITERS; writer = writer + 1) begin
        if (pending_valid_reg[writer] && pending_queue_reg[writer] == pipe_queue[pipe_index]) begin
          pipe_slack[pipe_index] = pending_slack_reg[writer];
          pipe_chunk[pipe_index] = pending_chunk_reg[writer];
        end
      end
    end
    for (pipe_index = 0; pipe_index < PIPES; pipe_index = pipe_index + 1) begin
      for (other_pipe = 0; other_pipe < PIPES; other_pipe = other_pipe + 1) begin
        pipe_match[pipe_index][other_pipe] = (pipe_want[other_pipe] != 2'd0) &&
            (pipe_queue[other_pipe] == pipe_queue[pipe_index]);
      end
    end
  end

  // slot chain
  reg [PIPE_W-1:0] slot_pipe[0:PIPES-1];
  reg [1:0] slot_want[0:PIPES-1];
  reg [CHUNK_CELLS-1:0] slot_slack_out[0:PIPES-1];
  reg [CHUNK_W-1:0] slot_chunk_out[0:PIPES-1];
  reg [CHUNK_CELLS-1:0] slack_in;
  reg [CHUNK_W-1:0] chunk_in;
  reg [CHUNK_CELLS-1:0] slack_second;
  reg slack_any;
  reg slack_covers;
  reg [CHUNK_CELLS-1:0] extra_mask;
  reg [CHUNK_W-1:0] extra_chunk;
  reg [CHUNK_CELLS-1:0] extra_second;
  reg extra_pop;
  reg extra_steal;
  reg [CHUNK_CELLS-1:0] extra_rest;
  reg donor_requested;
  reg donor_usable;
  reg steal_used;
  reg [CHUNK_CELLS-1:0] donor_slack_next;
  reg [READ_PORTS:0] pop_next;
  reg [READ_PORTS-1:0] ready_present;
  integer entry;
  reg [3:0] granted;
  reg [1:0] slot_fill[0:PIPES-1];
  reg [CELL_W-1:0] slot_cell0[0:PIPES-1];
  reg [CELL_W-1:0] slot_cell1[0:PIPES-1];
  reg [PIPES-1:0] slot_write;
  reg [1:0] pipe_fill[0:PIPES-1];
  reg [CELL_W-1:0] pipe_cell0[0:PIPES-1];
  reg [CELL_W-1:0] pipe_cell1[0:PIPES-1];
  reg [PIPE_W-1:0] pipe_slot;
  reg [PIPES-1:0] pipe_write;
  reg [CHUNK_CELLS-1:0] pipe_slack_out[0:PIPES-1];
  reg [CHUNK_W-1:0] pipe_chunk_out[0:PIPES-1];
  integer slot;
  integer earlier;

  reg [CHUNK_CELLS-1:0] donor_slack;
  reg [CHUNK_W-1:0] donor_chunk;

  always @(*) begin
    donor_slack = open_slack_reg[donor_queue_reg];
    donor_chunk = open_chunk_reg[donor_queue_reg];
    for (writer = 0; writer < WRITERS; writer = writer + 1) begin
      if (pending_valid_reg[writer] && pending_queue_reg[writer] == donor_queue_reg) begin
        donor_slack = pending_slack_reg[writer];
        donor_chunk = pending_chunk_reg[writer];
      end
    end
  end

  always @(*) begin
    for (slot = 0; slot < PIPES; slot = slot + 1) begin
      slot_pipe[slot] = rotate_reg + slot[PIPE_W-1:0];
      slot_want[slot] = pipe_want[slot_pipe[slot]];
    end

    // a donor that also requests this cycle is left alone
    donor_requested = 1'b0;
    for (pipe_index = 0; pipe_index < PIPES; pipe_index = pipe_index + 1) begin
      if (pipe_want[pipe_index] != 2'd0 && pipe_queue[pipe_index] == donor_queue_reg)
        donor_requested = 1'b1;
    end
    donor_usable = list_dry && donor_valid_reg && (|donor_slack) && !donor_requested;

    steal_used = 1'b0;
    donor_slack_next = donor_slack;
    pop_next = {{READ_PORTS{1'b0}}, 1'b1};
    for (entry = 0; entry < READ_PORTS; entry = entry + 1) begin
      ready_present[entry] = (ready_avail > entry[2:0]);
    end
    granted = 4'd0;
    for (slot = 0; slot < PIPES; slot = slot + 1) begin
      slot_fill[slot]  = 2'd0;
      slot_cell0[slot] = {CELL_W{1'b0}};
      slot_cell1[slot] = {CELL_W{1'b0}};
    end

    for (slot = 0; slot < PIPES; slot = slot + 1) begin
      // own slack, as left by an earlier slot of the same queue
      slack_in = pipe_slack[slot_pipe[slot]];
      chunk_in = pipe_chunk[slot_pipe[slot]];
      for (earlier = 0; earlier < slot; earlier = earlier + 1) begin
        if (pipe_match[slot_pipe[slot]][slot_pipe[earlier]]) begin
          slack_in = slot_slack_out[earlier];
          chunk_in = slot_chunk_out[earlier];
        end
      end
      slack_second = slack_in & ~lowest_mask(slack_in);
      slack_any = |slack_in;
      slack_covers = (slot_want[slot] == 2'd2) ? two_or_more(slack_in) : slack_any;

      // the next ready chunk, else the donor's slack
      extra_pop = 1'b0;
      extra_steal = 1'b0;
      extra_mask = {CHUNK_CELLS{1'b0}};
      extra_chunk = donor_chunk;
      if (slot_want[slot] != 2'd0 && !slack_covers) begin
        if (|(pop_next[READ_PORTS-1:0] & ready_present)) begin
          extra_pop   = 1'b1;
          extra_chunk = {CHUNK_W{1'b0}};
          for (entry = 0; entry < READ_PORTS; entry = entry + 1) begin
            if (pop_next[entry]) begin
              extra_mask  = extra_mask | ready_mask[entry*CHUNK_CELLS+:CHUNK_CELLS];
              extra_chunk = extra_chunk | ready_chunk[entry*CHUNK_W+:CHUNK_W];
            end
          end
        end else if (donor_usable && !steal_used) begin
          extra_steal = 1'b1;
          extra_mask  = donor_slack;
        end
      end
      extra_second = extra_mask & ~lowest_mask(extra_mask);
      extra_rest = extra_mask;

      slot_slack_out[slot] = slack_in;
      slot_chunk_out[slot] = chunk_in;
      if (slot_want[slot] == 2'd0) begin
        slot_fill[slot] = 2'd0;
      end else if (slack_covers) begin
        slot_fill[slot] = slot_want[slot];
        slot_cell0[slot] = {chunk_in, lowest_index(slack_in[CHUNK_CELLS-2:0])};
        slot_cell1[slot] = {chunk_in, lowest_index(slack_second[CHUNK_CELLS-2:0])};
        slot_slack_out[slot] = (slot_want[slot] == 2'd2) ?
            slack_second & ~lowest_mask(slack_second) : slack_second;
      end else if (slack_any) begin
        // one own cell, the second from the extra chunk
        slot_fill[slot] = (extra_mask != {CHUNK_CELLS{1'b0}}) ? 2'd2 : 2'd1;
        slot_cell0[slot] = {chunk_in, lowest_index(slack_in[CHUNK_CELLS-2:0])};
        slot_cell1[slot] = {extra_chunk, lowest_index(extra_mask[CHUNK_CELLS-2:0])};
        extra_rest = extra_second;
        slot_slack_out[slot] = {CHUNK_CELLS{1'b0}};
      end else begin
        // both from the extra chunk
        slot_fill[slot] = (extra_mask == {CHUNK_CELLS{1'b0}}) ? 2'd0 :
            (slot_want[slot] == 2'd2 && extra_second != {CHUNK_CELLS{1'b0}}) ? 2'd2 : 2'd1;
        slot_cell0[slot] = {extra_chunk, lowest_index(extra_mask[CHUNK_CELLS-2:0])};
        slot_cell1[slot] = {extra_chunk, lowest_index(extra_second[CHUNK_CELLS-2:0])};
        extra_rest = (slot_want[slot] == 2'd2) ? extra_second & ~lowest_mask(extra_second) :
            extra_second;
        slot_slack_out[slot] = {CHUNK_CELLS{1'b0}};
      end

      // a popped chunk becomes the open chunk, a donor keeps what is left of its slack
      if (extra_pop) begin
        pop_next = {pop_next[READ_PORTS-1:0], 1'b0};
        slot_slack_out[slot] = extra_rest;
        slot_chunk_out[slot] = extra_chunk;
      end
      if (extra_steal) begin
        steal_used = 1'b1;
        donor_slack_next = extra_rest;
      end
      granted = granted + {2'b00, slot_fill[slot]};
    end

    // the last slot of each queue writes its open chunk
    for (slot = 0; slot < PIPES; slot = slot + 1) begin
      slot_write[slot] = (slot_want[slot] != 2'd0);
      for (earlier = slot + 1; earlier < PIPES; earlier = earlier + 1) begin
        if (pipe_match[slot_pipe[slot]][slot_pipe[earlier]]) slot_write[slot] = 1'b0;
      end
    end

    // results back in pipe order
    for (pipe_index = 0; pipe_index < PIPES; pipe_index = pipe_index + 1) begin
      pipe_slot = pipe_index[PIPE_W-1:0] - rotate_reg;
      pipe_fill[pipe_index] = slot_fill[pipe_slot];
      pipe_cell0[pipe_index] = slot_cell0[pipe_slot];
      pipe_cell1[pipe_index] = slot_cell1[pipe_slot];
      pipe_write[pipe_index] = slot_write[pipe_slot];
      pipe_slack_out[pipe_index] = slot_slack_out[pipe_slot];
      pipe_chunk_out[pipe_index] = slot_chunk_out[pipe_slot];
    end
  end

  assign pops_taken = pop_next;
  assign cells_granted = granted;

  genvar pipe;
  generate
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin : g_grant
      assign fc_alloc_grant[pipe*2+:2] = pipe_fill[pipe];
    end
  endgenerate

  // open chunk and donor state; each queue has at most one writer in a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      for (queue_index = 0; queue_index < QUEUES; queue_index = queue_index + 1) begin
        open_chunk_reg[queue_index] <= {CHUNK_W{1'b0}};
        open_slack_reg[queue_index] <= {CHUNK_CELLS{1'b0}};
      end
      for (writer = 0; writer < WRITERS; writer = writer + 1) begin
        pending_queue_reg[writer] <= {QUEUE_W{1'b0}};
        pending_slack_reg[writer] <= {CHUNK_CELLS{1'b0}};
        pending_chunk_reg[writer] <= {CHUNK_W{1'b0}};
      end
      pending_valid_reg <= {WRITERS{1'b0}};
      rotate_reg        <= {PIPE_W{1'b0}};
      donor_valid_reg   <= 1'b0;
      donor_queue_reg   <= {QUEUE_W{1'b0}};
    end else begin
      for (queue_index = 0; queue_index < QUEUES; queue_index = queue_index + 1) begin
        for (writer = 0; writer < WRITERS; writer = writer + 1) begin
          if (pending_valid_reg[writer] &&
              pending_queue_reg[writer] == queue_index[QUEUE_W-1:0]) begin
            open_slack_reg[queue_index] <= pending_slack_reg[writer];
            open_chunk_reg[queue_index] <= pending_chunk_reg[writer];
          end
        end
      end
      for (pipe_index = 0; pipe_index < PIPES; pipe_index = pipe_index + 1) begin
        pending_valid_reg[pipe_index] <= pipe_write[pipe_index];
        pending_queue_reg[pipe_index] <= pipe_queue[pipe_index];
        pending_slack_reg[pipe_index] <= pipe_slack_out[pipe_index];
        pending_chunk_reg[pipe_index] <= pipe_chunk_out[pipe_index];
      end
      pending_valid_reg[STEAL_WRITER] <= steal_used;
      pending_queue_reg[STEAL_WRITER] <= donor_queue_reg;
      pending_slack_reg[STEAL_WRITER] <= donor_slack_next;
      pending_chunk_reg[STEAL_WRITER] <= donor_chunk;
      rotate_reg <= rotate_reg + 1'b1;
      donor_valid_reg <= donor_found;
      donor_queue_reg <= donor_queue;
    end
  end

  // delivery line
  reg [SLOTS-1:0] line_valid_reg[0:ALLOC_LATENCY-1];
  reg [SLOTS*CELL_W-1:0] line_cell_reg[0:ALLOC_LATENCY-1];
  reg [SLOTS-1:0] grant_valid;
  reg [SLOTS*CELL_W-1:0] grant_cells;
  integer stage;

  always @(*) begin
    for (slot = 0; slot < PIPES; slot = slot + 1) begin
      grant_valid[slot*2] = pipe_fill[slot] != 2'd0;
      grant_valid[slot*2+1] = pipe_fill[slot] == 2'd2;
      grant_cells[slot*2*CELL_W+:CELL_W] = pipe_cell0[slot];
      grant_cells[(slot*2+1)*CELL_W+:CELL_W] = pipe_cell1[slot];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < ALLOC_LATENCY; stage = stage + 1) begin
        line_valid_reg[stage] <= {SLOTS{1'b0}};
        line_cell_reg[stage]  <= {(SLOTS * CELL_W) {1'b0}};
      end
    end else begin
      line_valid_reg[0] <= grant_valid;
      line_cell_reg[0]  <= grant_cells;
      for (stage = 1; stage < ALLOC_LATENCY; stage = stage + 1) begin
        line_valid_reg[stage] <= line_valid_reg[stage-1];
        line_cell_reg[stage]  <= line_cell_reg[stage-1];
      end
    end
  end

  assign fc_alloc_valid = line_valid_reg[ALLOC_LATENCY-1];
  assign fc_alloc_cell  = line_cell_reg[ALLOC_LATENCY-1];

endmodule
