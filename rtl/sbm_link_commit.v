`include "sbm_defs.vh"

module sbm_link_commit #(
    parameter CELL_W = 16,
    parameter RUN_W  = `SBM_RUN_W(CELL_W)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire [    `SBM_QUEUE_W-1:0] start_queue,
    input  wire [      `SBM_LEN_W-1:0] packet_length,
    input  wire [                 1:0] packet_runs,
    input  wire [          CELL_W-1:0] first_cell,
    input  wire [`SBM_RUN_COUNT_W-1:0] first_count,
    input  wire [          CELL_W-1:0] second_cell,
    input  wire [`SBM_RUN_COUNT_W-1:0] second_count,
    input  wire [          CELL_W-1:0] third_cell,
    input  wire [          CELL_W-1:0] last_cell,
    input  wire [`SBM_RUN_COUNT_W-1:0] last_count,
    output wire                        busy,
    output wire                        link_request,
    input  wire                        link_grant,
    output reg  [          CELL_W-1:0] link_addr,
    output reg  [           RUN_W-1:0] link_data,
    output wire                        splice,
    output wire [    `SBM_QUEUE_W-1:0] splice_queue,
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
  localparam EOP_W = `SBM_RUN_EOP_W;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_FIRST = 2'd1;
  localparam [STATE_W-1:0] STATE_SECOND = 2'd2;
  localparam [STATE_W-1:0] STATE_SPLICE = 2'd3;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [QUEUE_W-1:0] queue_reg;
  reg [LEN_W-1:0] length_reg;
  reg [1:0] runs_reg;
  reg [CELL_W-1:0] first_cell_reg;
  reg [COUNT_W-1:0] first_count_reg;
  reg [CELL_W-1:0] second_cell_reg;
  reg [COUNT_W-1:0] second_count_reg;
  reg [CELL_W-1:0] third_cell_reg;
  reg [CELL_W-1:0] last_cell_reg;
  reg [COUNT_W-1:0] last_count_reg;

  wire [CELL_W-1:0] no_cell = {CELL_W{1'b0}};

  // run entries stay inside the packet, so they do not depend on the queue
  wire [RUN_W-1:0] first_entry = {
    no_cell, no_cell, second_cell_reg, {EOP_W{1'b0}}, first_count_reg
  };
  wire [RUN_W-1:0] second_entry = {
    no_cell, first_cell_reg, third_cell_reg, {EOP_W{1'b0}}, second_count_reg
  };

  assign link_request = (state_reg == STATE_FIRST) || (state_reg == STATE_SECOND);

  always @* begin
    if (state_reg == STATE_SECOND) begin
      link_addr = second_cell_reg;
      link_data = second_entry;
    end else begin
      link_addr = first_cell_reg;
      link_data = first_entry;
    end
  end

  // the last run is never written, its count travels in the packet record
  wire [STATE_W-1:0] after_start = (packet_runs == 2'd1) ? STATE_SPLICE : STATE_FIRST;
  wire [STATE_W-1:0] after_first = (runs_reg == 2'd3) ? STATE_SECOND : STATE_SPLICE;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE:   if (start) state_next = after_start;
      STATE_FIRST:  if (link_grant) state_next = after_first;
      STATE_SECOND: if (link_grant) state_next = STATE_SPLICE;
      default:      state_next = start ? after_start : STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      queue_reg <= {QUEUE_W{1'b0}};
    end else begin
      state_reg <= state_next;
      if (start) queue_reg <= start_queue;
    end
  end

  // a one-run packet has no closed first run
  always @(posedge clk) begin
    if (start) begin
      length_reg       <= packet_length;
      runs_reg         <= packet_runs;
      first_cell_reg   <= first_cell;
      first_count_reg  <= (packet_runs == 2'd1) ? last_count : first_count;
      second_cell_reg  <= (packet_runs == 2'd1) ? last_cell : second_cell;
      second_count_reg <= second_count;
      third_cell_reg   <= third_cell;
      last_cell_reg    <= last_cell;
      last_count_reg   <= last_count;
    end
  end

  assign busy               = (state_reg != STATE_IDLE);
  assign splice             = (state_reg == STATE_SPLICE);
  assign splice_queue       = queue_reg;
  assign splice_first_cell  = first_cell_reg;
  assign splice_second_cell = second_cell_reg;
  assign splice_last_cell   = last_cell_reg;
  assign splice_first_count = first_count_reg;
  assign splice_last_count  = last_count_reg;
  assign splice_length      = length_reg;

endmodule
