`include "sbm_defs.vh"

module sbm_link_commit #(
    parameter CELL_W = 16,
    parameter RUN_W  = `SBM_RUN_W(CELL_W)
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          start,
    input  wire [       `SBM_PIPE_W-1:0] start_pipe,
    input  wire [      `SBM_QUEUE_W-1:0] start_queue,
    input  wire                          start_empty,
    input  wire                          start_single,
    input  wire [            CELL_W-1:0] start_tail_cell,
    input  wire [          2*CELL_W-1:0] start_tail_prevs,
    input  wire [ `SBM_RUN_NEXT_LSB-1:0] start_tail_low,
    input  wire [          2*CELL_W-1:0] start_head_prevs,
    input  wire [ `SBM_RUN_NEXT_LSB-1:0] start_head_low,
    input  wire [        `SBM_LEN_W-1:0] packet_length,
    input  wire [  `SBM_PKT_CELLS_W-1:0] packet_cells,
    input  wire [                   1:0] packet_runs,
    input  wire [            CELL_W-1:0] first_cell,
    input  wire [  `SBM_RUN_COUNT_W-1:0] first_count,
    input  wire [            CELL_W-1:0] second_cell,
    input  wire [  `SBM_RUN_COUNT_W-1:0] second_count,
    input  wire [            CELL_W-1:0] third_cell,
    input  wire [            CELL_W-1:0] last_cell,
    input  wire [  `SBM_RUN_COUNT_W-1:0] last_count,
    input  wire [            CELL_W-1:0] last_prev,
    input  wire [            CELL_W-1:0] last_prev2,
    output wire                          busy,
    output wire [      `SBM_QUEUE_W-1:0] queue,
    output wire                          record_request,
    input  wire                          record_grant,
    output wire [            CELL_W-1:0] record_addr,
    output wire [`SBM_PKT_W(CELL_W)-1:0] record_data,
    output wire                          link_request,
    input  wire                          link_grant,
    output reg  [            CELL_W-1:0] link_addr,
    output reg  [             RUN_W-1:0] link_data,
    output wire                          apply,
    output wire                          apply_empty,
    output wire                          apply_single,
    output wire [        `SBM_LEN_W-1:0] apply_length,
    output wire [            CELL_W-1:0] apply_first_cell,
    output wire [             RUN_W-1:0] apply_first_entry,
    output wire [             RUN_W-1:0] apply_head_entry,
    output wire [            CELL_W-1:0] apply_last_cell,
    output reg  [             RUN_W-1:0] apply_last_entry,
    output wire [        `SBM_PIPES-1:0] commit_valid,
    output wire [      `SBM_QUEUE_W-1:0] commit_queue,
    output wire [  `SBM_PKT_CELLS_W-1:0] commit_cells
);

  localparam PIPES = `SBM_PIPES;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam LEN_W = `SBM_LEN_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam COUNT_W = `SBM_RUN_COUNT_W;
  localparam EOP_W = `SBM_RUN_EOP_W;
  localparam LOW_W = `SBM_RUN_NEXT_LSB;
  localparam PREV_IN_PREVS = `SBM_RUN_PREV_LSB(CELL_W) - `SBM_RUN_NEXT_LSB - CELL_W;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_RECORD = 3'd1;
  localparam [STATE_W-1:0] STATE_FIRST = 3'd2;
  localparam [STATE_W-1:0] STATE_SECOND = 3'd3;
  localparam [STATE_W-1:0] STATE_TAIL = 3'd4;
  localparam [STATE_W-1:0] STATE_APPLY = 3'd5;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [QUEUE_W-1:0] queue_reg;
  reg [`SBM_PIPE_W-1:0] pipe_reg;
  reg empty_reg;
  reg single_reg;
  reg [CELL_W-1:0] tail_cell_reg;
  reg [2*CELL_W-1:0] tail_prevs_reg;
  reg [LOW_W-1:0] tail_low_reg;
  reg [2*CELL_W-1:0] head_prevs_reg;
  reg [LOW_W-1:0] head_low_reg;
  reg [LEN_W-1:0] length_reg;
  reg [CELLS_W-1:0] cells_reg;
  reg [1:0] runs_reg;
  reg [CELL_W-1:0] first_cell_reg;
  reg [COUNT_W-1:0] first_count_reg;
  reg [CELL_W-1:0] second_cell_reg;
  reg [COUNT_W-1:0] second_count_reg;
  reg [CELL_W-1:0] third_cell_reg;
  reg [CELL_W-1:0] last_cell_reg;
  reg [COUNT_W-1:0] last_count_reg;
  reg [CELL_W-1:0] last_prev_reg;
  reg [CELL_W-1:0] last_prev2_reg;
  reg [PIPES-1:0] commit_valid_reg;
  reg [QUEUE_W-1:0] commit_queue_reg;
  reg [CELLS_W-1:0] commit_cells_reg;

  // links to the old tail, zero into an empty queue
  wire [CELL_W-1:0] link_prev = empty_reg ? {CELL_W{1'b0}} : tail_cell_reg;
  wire [CELL_W-1:0] link_prev2 = empty_reg ? {CELL_W{1'b0}} : tail_prevs_reg[PREV_IN_PREVS+:CELL_W];
  wire [EOP_W-1:0] last_eop = {{(EOP_W - 1) {1'b0}}, 1'b1} << last_count_reg;
  wire [CELL_W-1:0] no_cell = {CELL_W{1'b0}};

  // run entries of the packet
  wire [RUN_W-1:0] first_entry = {
    link_prev2, link_prev, second_cell_reg, {EOP_W{1'b0}}, first_count_reg
  };
  wire [RUN_W-1:0] second_entry = {
    link_prev, first_cell_reg, third_cell_reg, {EOP_W{1'b0}}, second_count_reg
  };

  always @* begin
    case (runs_reg)
      2'd1: apply_last_entry = {link_prev2, link_prev, no_cell, last_eop, last_count_reg};
      2'd2: apply_last_entry = {link_prev, first_cell_reg, no_cell, last_eop, last_count_reg};
      default:
      apply_last_entry = {last_prev2_reg, last_prev_reg, no_cell, last_eop, last_count_reg};
    endcase
  end

  // old tail and head entries now point at the packet
  wire [RUN_W-1:0] tail_link_entry = {tail_prevs_reg, first_cell_reg, tail_low_reg};
  wire [RUN_W-1:0] head_link_entry = {head_prevs_reg, first_cell_reg, head_low_reg};

  assign record_request = (state_reg == STATE_RECORD);
  assign record_addr = first_cell_reg;
  assign record_data = {last_cell_reg, length_reg};

  assign link_request = (state_reg == STATE_FIRST) || (state_reg == STATE_SECOND) ||
      (state_reg == STATE_TAIL);

  always @* begin
    case (state_reg)
      STATE_FIRST: begin
        link_addr = first_cell_reg;
        link_data = first_entry;
      end
      STATE_SECOND: begin
        link_addr = second_cell_reg;
        link_data = second_entry;
      end
      default: begin
        link_addr = tail_cell_reg;
        link_data = tail_link_entry;
      end
    endcase
  end

  // writes after the record: first run, second run, old tail
  wire [STATE_W-1:0] after_second = empty_reg ? STATE_APPLY : STATE_TAIL;
  wire [STATE_W-1:0] after_first = (runs_reg == 2'd3) ? STATE_SECOND : after_second;
  wire [STATE_W-1:0] after_record = (runs_reg == 2'd1) ? after_second : STATE_FIRST;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE:   if (start) state_next = STATE_RECORD;
      STATE_RECORD: if (record_grant) state_next = after_record;
      STATE_FIRST:  if (link_grant) state_next = after_first;
      STATE_SECOND: if (link_grant) state_next = after_second;
      STATE_TAIL:   if (link_grant) state_next = STATE_APPLY;
      default:      state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= STATE_IDLE;
      queue_reg        <= {QUEUE_W{1'b0}};
      commit_valid_reg <= {PIPES{1'b0}};
    end else begin
      state_reg        <= state_next;
      commit_valid_reg <= {PIPES{1'b0}};
      if (start) queue_reg <= start_queue;
      if (apply) commit_valid_reg <= {{(PIPES - 1) {1'b0}}, 1'b1} << pipe_reg;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      pipe_reg         <= start_pipe;
      empty_reg        <= start_empty;
      single_reg       <= start_single;
      tail_cell_reg    <= start_tail_cell;
      tail_prevs_reg   <= start_tail_prevs;
      tail_low_reg     <= start_tail_low;
      head_prevs_reg   <= start_head_prevs;
      head_low_reg     <= start_head_low;
      length_reg       <= packet_length;
      cells_reg        <= packet_cells;
      runs_reg         <= packet_runs;
      first_cell_reg   <= first_cell;
      first_count_reg  <= first_count;
      second_cell_reg  <= second_cell;
      second_count_reg <= second_count;
      third_cell_reg   <= third_cell;
      last_cell_reg    <= last_cell;
      last_count_reg   <= last_count;
      last_prev_reg    <= last_prev;
      last_prev2_reg   <= last_prev2;
    end
    if (apply) begin
      commit_queue_reg <= queue_reg;
      commit_cells_reg <= cells_reg;
    end
  end

  assign busy              = (state_reg != STATE_IDLE);
  assign queue             = queue_reg;
  assign apply             = (state_reg == STATE_APPLY);
  assign apply_empty       = empty_reg;
  assign apply_single      = single_reg;
  assign apply_length      = length_reg;
  assign apply_first_cell  = first_cell_reg;
  assign apply_first_entry = (runs_reg == 2'd1) ? apply_last_entry : first_entry;
  assign apply_head_entry  = head_link_entry;
  assign apply_last_cell   = last_cell_reg;
  assign commit_valid      = commit_valid_reg;
  assign commit_queue      = commit_queue_reg;
  assign commit_cells      = commit_cells_reg;

endmodule
