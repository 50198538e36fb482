`include "sbm_defs.vh"

module sbm_link_builder #(
    parameter CELL_W   = 16,
    parameter TICKET_W = 8,
    parameter RUN_W    = `SBM_RUN_W(CELL_W)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        beat_valid,
    input  wire [                 1:0] beat_count,
    input  wire [          CELL_W-1:0] beat_cell0,
    input  wire [          CELL_W-1:0] beat_cell1,
    input  wire                        beat_last,
    input  wire [    `SBM_QUEUE_W-1:0] beat_queue,
    input  wire [      `SBM_LEN_W-1:0] beat_length,
    input  wire [        TICKET_W-1:0] beat_ticket,
    output wire                        beat_pop,
    output wire [                 1:0] write_valid,
    input  wire [                 1:0] write_grant,
    output wire [        2*CELL_W-1:0] write_addr,
    output wire [         2*RUN_W-1:0] write_data,
    output wire                        done_valid,
    input  wire                        done_take,
    output wire [    `SBM_QUEUE_W-1:0] done_queue,
    output wire [      `SBM_LEN_W-1:0] done_length,
    output wire [        TICKET_W-1:0] done_ticket,
    output wire [                 1:0] done_runs,
    output wire [          CELL_W-1:0] done_first_cell,
    output wire [`SBM_RUN_COUNT_W-1:0] done_first_count,
    output wire [          CELL_W-1:0] done_second_cell,
    output wire [          CELL_W-1:0] done_last_cell,
    output wire [`SBM_RUN_COUNT_W-1:0] done_last_count
);

  // run index of the open run, saturating
  localparam INDEX_W = 2;
  localparam [INDEX_W-1:0] INDEX_FIRST = 2'd0;
  localparam [INDEX_W-1:0] INDEX_SECOND = 2'd1;
  localparam [INDEX_W-1:0] INDEX_LATER = 2'd2;

  localparam COUNT_W = `SBM_RUN_COUNT_W;
  localparam CHUNK_SHIFT = `SBM_CHUNK_SHIFT;

  // a run grows only into the next cell of its own chunk
  function follows;
    input [CELL_W-1:0] previous;
    input [CELL_W-1:0] address;
    begin
      follows = (address[CELL_W-1:CHUNK_SHIFT] == previous[CELL_W-1:CHUNK_SHIFT]) &&
          (previous[CHUNK_SHIFT-1:0] != {CHUNK_SHIFT{1'b1}}) &&
          (address[CHUNK_SHIFT-1:0] == previous[CHUNK_SHIFT-1:0] + 1'b1);
    end
  endfunction

  // packet in progress
  reg busy_reg;
  reg [INDEX_W-1:0] open_index_reg;
  reg [CELL_W-1:0] open_cell_reg;
  reg [COUNT_W-1:0] open_count_reg;
  reg [CELL_W-1:0] tail_cell_reg;
  reg [CELL_W-1:0] prev_cell_reg;
  reg [CELL_W-1:0] prev2_cell_reg;
  reg [CELL_W-1:0] first_cell_reg;
  reg [COUNT_W-1:0] first_count_reg;
  reg [CELL_W-1:0] second_cell_reg;

  // closed runs waiting for the link ram, one port per cell of the beat
  reg [1:0] write_valid_reg;
  reg [CELL_W-1:0] write_addr_reg[0:1];
  reg [RUN_W-1:0] write_data_reg[0:1];

  // finished packet waiting for its commit
  reg done_valid_reg;
  reg [`SBM_QUEUE_W-1:0] done_queue_reg;
  reg [`SBM_LEN_W-1:0] done_length_reg;
  reg [TICKET_W-1:0] done_ticket_reg;
  reg [1:0] done_runs_reg;
  reg [CELL_W-1:0] done_first_cell_reg;
  reg [COUNT_W-1:0] done_first_count_reg;
  reg [CELL_W-1:0] done_second_cell_reg;
  reg [CELL_W-1:0] done_last_cell_reg;
  reg [COUNT_W-1:0] done_last_count_reg;

  wire two = (beat_count == 2'd2);

  // first cell against the open run
  wire close0 = busy_reg && !follows(tail_cell_reg, beat_cell0);
  wire extend0 = busy_reg && !close0;

  reg [INDEX_W-1:0] index0;
  reg [CELL_W-1:0] open_cell0;
  reg [COUNT_W-1:0] open_count0;
  reg [CELL_W-1:0] prev_cell0;
  reg [CELL_W-1:0] prev2_cell0;
  reg [CELL_W-1:0] first_cell0;
  reg [COUNT_W-1:0] first_count0;
  reg [CELL_W-1:0] second_cell0;

  always @* begin
    index0       = open_index_reg;
    open_cell0   = beat_cell0;
    open_count0  = {COUNT_W{1'b0}};
    prev_cell0   = prev_cell_reg;
    prev2_cell0  = prev2_cell_reg;
    first_cell0  = first_cell_reg;
    first_count0 = first_count_reg;
    second_cell0 = second_cell_reg;

    if (!busy_reg) begin
      index0      = INDEX_FIRST;
      first_cell0 = beat_cell0;
    end else if (extend0) begin
      open_cell0  = open_cell_reg;
      open_count0 = open_count_reg + 1'b1;
    end else begin
      prev_cell0  = open_cell_reg;
      prev2_cell0 = prev_cell_reg;
      case (open_index_reg)
        INDEX_FIRST: begin
          index0       = INDEX_SECOND;
          first_count0 = open_count_reg;
          second_cell0 = beat_cell0;
        end
        default: index0 = INDEX_LATER;
      endcase
    end
  end

  // second cell against the run left by the first
  wire close1 = two && !follows(beat_cell0, beat_cell1);

  reg [INDEX_W-1:0] index1;
  reg [CELL_W-1:0] open_cell1;
  reg [COUNT_W-1:0] open_count1;
  reg [CELL_W-1:0] prev_cell1;
  reg [CELL_W-1:0] prev2_cell1;
  reg [COUNT_W-1:0] first_count1;
  reg [CELL_W-1:0] second_cell1;

  always @* begin
    index1       = index0;
    open_cell1   = open_cell0;
    open_count1  = open_count0;
    prev_cell1   = prev_cell0;
    prev2_cell1  = prev2_cell0;
    first_count1 = first_count0;
    second_cell1 = second_cell0;

    if (two && !close1) begin
      open_count1 = open_count0 + 1'b1;
    end else if (close1) begin
      open_cell1  = beat_cell1;
      open_count1 = {COUNT_W{1'b0}};
      prev_cell1  = open_cell0;
      prev2_cell1 = prev_cell0;
      case (index0)
        INDEX_FIRST: begin
          index1       = INDEX_SECOND;
          first_count1 = open_count0;
          second_cell1 = beat_cell1;
        end
        default: index1 = INDEX_LATER;
      endcase
    end
  end

  // a run is fully known once its successor opens; the first two runs have no
  // older runs of their packet
  wire [RUN_W-1:0] entry0 = {
    (open_index_reg == INDEX_LATER) ? prev2_cell_reg : {CELL_W{1'b0}},
    (open_index_reg == INDEX_FIRST) ? {CELL_W{1'b0}} : prev_cell_reg,
    beat_cell0,
    {`SBM_RUN_EOP_W{1'b0}},
    open_count_reg
  };
  wire [RUN_W-1:0] entry1 = {
    (index0 == INDEX_LATER) ? prev2_cell0 : {CELL_W{1'b0}},
    (index0 == INDEX_FIRST) ? {CELL_W{1'b0}} : prev_cell0,
    beat_cell1,
    {`SBM_RUN_EOP_W{1'b0}},
    open_count0
  };

  // the whole beat goes in one step
  wire [1:0] write_room = ~write_valid_reg | write_grant;
  wire done_room = !done_valid_reg || done_take;
  wire step = beat_valid && (!close0 || write_room[0]) && (!close1 || write_room[1]) &&
      (!beat_last || done_room);

  assign beat_pop = step;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      write_valid_reg <= 2'b00;
      done_valid_reg  <= 1'b0;
      open_index_reg  <= INDEX_FIRST;
    end else begin
      write_valid_reg <= write_valid_reg & ~write_grant;
      if (done_take) done_valid_reg <= 1'b0;

      if (step) begin
        busy_reg       <= !beat_last;
        open_index_reg <= index1;
        if (close0) write_valid_reg[0] <= 1'b1;
        if (close1) write_valid_reg[1] <= 1'b1;
        if (beat_last) done_valid_reg <= 1'b1;
      end
    end
  end

  // run and packet fields
  always @(posedge clk) begin
    if (step) begin
      open_cell_reg   <= open_cell1;
      open_count_reg  <= open_count1;
      tail_cell_reg   <= two ? beat_cell1 : beat_cell0;
      prev_cell_reg   <= prev_cell1;
      prev2_cell_reg  <= prev2_cell1;
      first_cell_reg  <= first_cell0;
      first_count_reg <= first_count1;
      second_cell_reg <= second_cell1;

      if (close0) begin
        write_addr_reg[0] <= open_cell_reg;
        write_data_reg[0] <= entry0;
      end
      if (close1) begin
        write_addr_reg[1] <= open_cell0;
        write_data_reg[1] <= entry1;
      end

      if (beat_last) begin
        done_queue_reg       <= beat_queue;
        done_length_reg      <= beat_length;
        done_ticket_reg      <= beat_ticket;
        done_runs_reg        <= index1 + 1'b1;
        done_first_cell_reg  <= first_cell0;
        done_first_count_reg <= first_count1;
        done_second_cell_reg <= second_cell1;
        done_last_cell_reg   <= open_cell1;
        done_last_count_reg  <= open_count1;
      end
    end
  end

  assign write_valid      = write_valid_reg;
  assign write_addr       = {write_addr_reg[1], write_addr_reg[0]};
  assign write_data       = {write_data_reg[1], write_data_reg[0]};

  assign done_valid       = done_valid_reg;
  assign done_queue       = done_queue_reg;
  assign done_length      = done_length_reg;
  assign done_ticket      = done_ticket_reg;
  assign done_runs        = done_runs_reg;
  assign done_first_cell  = done_first_cell_reg;
  assign done_first_count = done_first_count_reg;
  assign done_second_cell = done_second_cell_reg;
  assign done_last_cell   = done_last_cell_reg;
  assign done_last_count  = done_last_count_reg;

endmodule
