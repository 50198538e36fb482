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
    output wire                        write_valid,
    input  wire                        write_grant,
    output wire [          CELL_W-1:0] write_addr,
    output wire [           RUN_W-1:0] write_data,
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

  // packet in progress
  reg busy_reg;
  reg half_reg;
  reg [INDEX_W-1:0] open_index_reg;
  reg [CELL_W-1:0] open_cell_reg;
  reg [COUNT_W-1:0] open_count_reg;
  reg [CELL_W-1:0] prev_cell_reg;
  reg [CELL_W-1:0] prev2_cell_reg;
  reg [CELL_W-1:0] first_cell_reg;
  reg [COUNT_W-1:0] first_count_reg;
  reg [CELL_W-1:0] second_cell_reg;

  // closed run waiting for the link ram
  reg write_valid_reg;
  reg [CELL_W-1:0] write_addr_reg;
  reg [RUN_W-1:0] write_data_reg;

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

  // cell under consideration
  wire [CELL_W-1:0] step_cell = half_reg ? beat_cell1 : beat_cell0;
  wire beat_end = (beat_count != 2'd2) || half_reg;
  wire packet_end = beat_end && beat_last;
  wire [CELL_W-1:0] open_last = open_cell_reg + {{(CELL_W - COUNT_W) {1'b0}}, open_count_reg};
  wire [CELL_W-1:0] open_after = open_last + 1'b1;

  // a run grows only into the next cell of its own chunk
  wire extend = busy_reg && (step_cell == open_after) && (step_cell[`SBM_CHUNK_SHIFT-1:0] != 2'b00);
  wire close_run = busy_reg && !extend;
  wire close_write = close_run;
  wire write_room = !write_valid_reg || write_grant;
  wire step = beat_valid && (!close_write || write_room) && (!packet_end || !done_valid_reg);

  assign beat_pop = step && beat_end;

  reg [INDEX_W-1:0] open_index_next;
  reg [ CELL_W-1:0] open_cell_next;
  reg [COUNT_W-1:0] open_count_next;
  reg [ CELL_W-1:0] prev_cell_next;
  reg [ CELL_W-1:0] prev2_cell_next;
  reg [ CELL_W-1:0] first_cell_next;
  reg [COUNT_W-1:0] first_count_next;
  reg [ CELL_W-1:0] second_cell_next;

  always @* begin
    open_index_next  = open_index_reg;
    open_cell_next   = open_cell_reg;
    open_count_next  = open_count_reg;
    prev_cell_next   = prev_cell_reg;
    prev2_cell_next  = prev2_cell_reg;
    first_cell_next  = first_cell_reg;
    first_count_next = first_count_reg;
    second_cell_next = second_cell_reg;

    if (!busy_reg) begin
      open_index_next = INDEX_FIRST;
      open_cell_next  = step_cell;
      open_count_next = {COUNT_W{1'b0}};
      first_cell_next = step_cell;
    end else if (extend) begin
      open_count_next = open_count_reg + 1'b1;
    end else begin
      open_cell_next  = step_cell;
      open_count_next = {COUNT_W{1'b0}};
      prev_cell_next  = open_cell_reg;
      prev2_cell_next = prev_cell_reg;
      case (open_index_reg)
        INDEX_FIRST: begin
          first_count_next = open_count_reg;
          second_cell_next = step_cell;
          open_index_next  = INDEX_SECOND;
        end
        INDEX_SECOND: open_index_next = INDEX_LATER;
        default: open_index_next = INDEX_LATER;
      endcase
    end
  end

  // a run is fully known once its successor opens; the first two runs have no
  // older runs of their packet
  wire [CELL_W-1:0] closed_prev = (open_index_reg == INDEX_FIRST) ? {CELL_W{1'b0}} : prev_cell_reg;
  wire [CELL_W-1:0] closed_prev2 = (open_index_reg == INDEX_LATER) ? prev2_cell_reg :
      {CELL_W{1'b0}};
  wire [RUN_W-1:0] closed_entry = {
    closed_prev2, closed_prev, step_cell, {`SBM_RUN_EOP_W{1'b0}}, open_count_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      half_reg        <= 1'b0;
      write_valid_reg <= 1'b0;
      done_valid_reg  <= 1'b0;
      open_index_reg  <= INDEX_FIRST;
    end else begin
      if (write_valid_reg && write_grant) write_valid_reg <= 1'b0;
      if (done_take) done_valid_reg <= 1'b0;

      if (step) begin
        half_reg       <= !beat_end;
        busy_reg       <= !packet_end;
        open_index_reg <= open_index_next;
        if (close_write) write_valid_reg <= 1'b1;
        if (packet_end) done_valid_reg <= 1'b1;
      end
    end
  end

  // run and packet fields
  always @(posedge clk) begin
    if (step) begin
      open_cell_reg   <= open_cell_next;
      open_count_reg  <= open_count_next;
      prev_cell_reg   <= prev_cell_next;
      prev2_cell_reg  <= prev2_cell_next;
      first_cell_reg  <= first_cell_next;
      first_count_reg <= first_count_next;
      second_cell_reg <= second_cell_next;

      if (close_write) begin
        write_addr_reg <= open_cell_reg;
        write_data_reg <= closed_entry;
      end

      if (packet_end) begin
        done_queue_reg       <= beat_queue;
        done_length_reg      <= beat_length;
        done_ticket_reg      <= beat_ticket;
        done_runs_reg        <= open_index_next + 1'b1;
        done_first_cell_reg  <= first_cell_next;
        done_first_count_reg <= first_count_next;
        done_second_cell_reg <= second_cell_next;
        done_last_cell_reg   <= open_cell_next;
        done_last_count_reg  <= open_count_next;
      end
    end
  end

  assign write_valid      = write_valid_reg;
  assign write_addr       = write_addr_reg;
  assign write_data       = write_data_reg;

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
