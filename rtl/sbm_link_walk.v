`include "sbm_defs.vh"

module sbm_link_walk #(
    parameter CELL_W = 16,
    parameter RUN_W  = `SBM_RUN_W(CELL_W),
    parameter FREE_W = `SBM_FREE_W(CELL_W)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire [    `SBM_QUEUE_W-1:0] start_queue,
    input  wire [          CELL_W-1:0] start_head_cell,
    input  wire [          CELL_W-1:0] start_tail_cell,
    input  wire [          CELL_W-1:0] start_tail_prev,
    input  wire [`SBM_RUN_COUNT_W-1:0] start_tail_count,
    output wire                        busy,
    output wire [    `SBM_QUEUE_W-1:0] queue,
    output wire                        link_request,
    input  wire                        link_grant,
    output wire [          CELL_W-1:0] link_addr,
    input  wire [           RUN_W-1:0] link_data,
    output wire                        apply,
    output wire                        apply_empty,
    output wire [          CELL_W-1:0] apply_tail_cell,
    output wire [           RUN_W-1:0] apply_tail_entry,
    output wire                        run_valid,
    output wire [          FREE_W-1:0] run,
    output wire                        run_first,
    output wire [`SBM_PKT_CELLS_W-1:0] run_cells
);

  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam COUNT_W = `SBM_RUN_COUNT_W;
  localparam EOP_W = `SBM_RUN_EOP_W;
  localparam COUNT_LSB = `SBM_RUN_COUNT_LSB;
  localparam EOP_LSB = `SBM_RUN_EOP_LSB;
  localparam PREV_LSB = `SBM_RUN_PREV_LSB(CELL_W);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_STEP = 2'd1;
  localparam [STATE_W-1:0] STATE_WAIT = 2'd2;

  reg  [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;
  reg  [QUEUE_W-1:0] queue_reg;
  reg  [ CELL_W-1:0] head_cell_reg;
  reg  [ CELL_W-1:0] cell_reg;
  reg  [ CELL_W-1:0] prev_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg  [CELLS_W-1:0] cells_reg;
  reg                run_valid_reg;
  reg  [ FREE_W-1:0] run_reg;
  reg                run_first_reg;
  reg  [CELLS_W-1:0] run_cells_reg;

  wire [CELLS_W-1:0] cells_next = cells_reg + {{(CELLS_W - COUNT_W) {1'b0}}, count_reg} + 1'b1;
  wire               at_head = (cell_reg == head_cell_reg);
  wire               prev_ends = (link_data[EOP_LSB+:EOP_W] != {EOP_W{1'b0}});

  // the run under the walk starts its packet at the head or after an end
  wire               step_head = (state_reg == STATE_STEP) && at_head;
  wire               emit = step_head || (state_reg == STATE_WAIT);
  wire               finish = step_head || ((state_reg == STATE_WAIT) && prev_ends);

  assign link_request = (state_reg == STATE_STEP) && !at_head;
  assign link_addr = prev_reg;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: if (start) state_next = STATE_STEP;
      STATE_STEP: begin
        if (at_head) state_next = STATE_IDLE;
        else if (link_grant) state_next = STATE_WAIT;
      end
      default: state_next = prev_ends ? STATE_IDLE : STATE_STEP;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= STATE_IDLE;
      queue_reg     <= {QUEUE_W{1'b0}};
      run_valid_reg <= 1'b0;
    end else begin
      state_reg     <= state_next;
      run_valid_reg <= emit;
      if (start) queue_reg <= start_queue;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      head_cell_reg <= start_head_cell;
      cell_reg      <= start_tail_cell;
      prev_reg      <= start_tail_prev;
      count_reg     <= start_tail_count;
      cells_reg     <= {CELLS_W{1'b0}};
    end else if ((state_reg == STATE_WAIT) && !prev_ends) begin
      cell_reg  <= prev_reg;
      prev_reg  <= link_data[PREV_LSB+:CELL_W];
      count_reg <= link_data[COUNT_LSB+:COUNT_W];
      cells_reg <= cells_next;
    end
    if (emit) begin
      run_reg       <= {count_reg, cell_reg};
      run_first_reg <= finish;
      run_cells_reg <= finish ? cells_next : {CELLS_W{1'b0}};
    end
  end

  assign busy             = (state_reg != STATE_IDLE);
  assign queue            = queue_reg;
  assign apply            = finish;
  assign apply_empty      = step_head;
  assign apply_tail_cell  = prev_reg;
  assign apply_tail_entry = link_data;
  assign run_valid        = run_valid_reg;
  assign run              = run_reg;
  assign run_first        = run_first_reg;
  assign run_cells        = run_cells_reg;

endmodule
