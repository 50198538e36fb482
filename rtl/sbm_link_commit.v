`include "sbm_defs.vh"

module sbm_link_commit #(
    parameter CELL_W   = 16,
    parameter TICKET_W = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire [    `SBM_QUEUE_W-1:0] start_queue,
    input  wire [        TICKET_W-1:0] start_ticket,
    input  wire [      `SBM_LEN_W-1:0] packet_length,
    input  wire [                 1:0] packet_runs,
    input  wire [          CELL_W-1:0] first_cell,
    input  wire [`SBM_RUN_COUNT_W-1:0] first_count,
    input  wire [          CELL_W-1:0] second_cell,
    input  wire [          CELL_W-1:0] last_cell,
    input  wire [`SBM_RUN_COUNT_W-1:0] last_count,
    output wire                        busy,
    input  wire                        splice_room,
    output wire                        splice,
    output wire [    `SBM_QUEUE_W-1:0] splice_queue,
    output wire [        TICKET_W-1:0] splice_ticket,
    output wire [          CELL_W-1:0] splice_first_cell,
    output wire [          CELL_W-1:0] splice_second_cell,
    output wire [          CELL_W-1:0] splice_last_cell,
    output wire [`SBM_RUN_COUNT_W-1:0] splice_first_count,
    output wire [`SBM_RUN_COUNT_W-1:0] splice_last_count,
    output wire [      `SBM_LEN_W-1:0] splice_length
);

  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam LEN_W = `SBM_LEN_W;
  localparam COUNT_W = `SBM_RUN_COUNT_W;

  reg valid_reg;
  reg [QUEUE_W-1:0] queue_reg;
  reg [TICKET_W-1:0] ticket_reg;
  reg [LEN_W-1:0] length_reg;
  reg [CELL_W-1:0] first_cell_reg;
  reg [COUNT_W-1:0] first_count_reg;
  reg [CELL_W-1:0] second_cell_reg;
  reg [CELL_W-1:0] last_cell_reg;
  reg [COUNT_W-1:0] last_count_reg;

  // the builders have written every run entry, so a packet waits only for record room
  assign busy   = valid_reg;
  assign splice = valid_reg && splice_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= 1'b0;
      queue_reg  <= {QUEUE_W{1'b0}};
      ticket_reg <= {TICKET_W{1'b0}};
    end else begin
      if (start) begin
        valid_reg  <= 1'b1;
        queue_reg  <= start_queue;
        ticket_reg <= start_ticket;
      end else if (splice) begin
        valid_reg <= 1'b0;
      end
    end
  end

  // a one-run packet has its only run as first and last
  always @(posedge clk) begin
    if (start) begin
      length_reg      <= packet_length;
      first_cell_reg  <= first_cell;
      first_count_reg <= (packet_runs == 2'd1) ? last_count : first_count;
      second_cell_reg <= (packet_runs == 2'd1) ? last_cell : second_cell;
      last_cell_reg   <= last_cell;
      last_count_reg  <= last_count;
    end
  end

  assign splice_queue       = queue_reg;
  assign splice_ticket      = ticket_reg;
  assign splice_first_cell  = first_cell_reg;
  assign splice_second_cell = second_cell_reg;
  assign splice_last_cell   = last_cell_reg;
  assign splice_first_count = first_count_reg;
  assign splice_last_count  = last_count_reg;
  assign splice_length      = length_reg;

endmodule
