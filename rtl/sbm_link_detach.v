`include "sbm_defs.vh"

module sbm_link_detach #(
    parameter CELL_W = 16,
    parameter RUN_W  = `SBM_RUN_W(CELL_W)
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          start,
    input  wire [       `SBM_PORT_W-1:0] start_port,
    input  wire [      `SBM_QUEUE_W-1:0] start_queue,
    input  wire [            CELL_W-1:0] start_head_cell,
    input  wire [             RUN_W-1:0] start_head_entry,
    input  wire [            CELL_W-1:0] start_tail_cell,
    input  wire [             RUN_W-1:0] start_tail_entry,
    output wire                          busy,
    output wire [      `SBM_QUEUE_W-1:0] queue,
    output wire                          record_request,
    input  wire                          record_grant,
    output wire [            CELL_W-1:0] record_addr,
    input  wire [`SBM_PKT_W(CELL_W)-1:0] record_data,
    output wire                          link_request,
    input  wire                          link_grant,
    output wire [            CELL_W-1:0] link_addr,
    input  wire [             RUN_W-1:0] link_data,
    output wire                          apply,
    output wire                          apply_empty,
    output wire [            CELL_W-1:0] apply_head_cell,
    output wire [             RUN_W-1:0] apply_head_entry,
    output wire [        `SBM_LEN_W-1:0] apply_head_length,
    output wire [        `SBM_PORTS-1:0] done,
    output wire [        `SBM_LEN_W-1:0] done_length,
    output wire [             RUN_W-1:0] done_first,
    output wire [            CELL_W-1:0] done_first_cell,
    output wire [            CELL_W-1:0] done_last_cell,
    output wire [             RUN_W-1:0] done_last
);

  localparam PORTS = `SBM_PORTS;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam LEN_W = `SBM_LEN_W;
  localparam NEXT_LSB = `SBM_RUN_NEXT_LSB;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_RECORD = 4'd1;
  localparam [STATE_W-1:0] STATE_RECORD_WAIT = 4'd2;
  localparam [STATE_W-1:0] STATE_LAST = 4'd3;
  localparam [STATE_W-1:0] STATE_LAST_WAIT = 4'd4;
  localparam [STATE_W-1:0] STATE_NEXT = 4'd5;
  localparam [STATE_W-1:0] STATE_NEXT_WAIT = 4'd6;
  localparam [STATE_W-1:0] STATE_LENGTH = 4'd7;
  localparam [STATE_W-1:0] STATE_LENGTH_WAIT = 4'd8;
  localparam [STATE_W-1:0] STATE_APPLY = 4'd9;

  reg  [    STATE_W-1:0] state_reg;
  reg  [    STATE_W-1:0] state_next;
  reg  [    QUEUE_W-1:0] queue_reg;
  reg  [`SBM_PORT_W-1:0] port_reg;
  reg  [     CELL_W-1:0] first_cell_reg;
  reg  [      RUN_W-1:0] first_entry_reg;
  reg  [     CELL_W-1:0] tail_cell_reg;
  reg  [      RUN_W-1:0] tail_entry_reg;
  reg  [      LEN_W-1:0] length_reg;
  reg  [     CELL_W-1:0] last_cell_reg;
  reg  [      RUN_W-1:0] last_entry_reg;
  reg  [      RUN_W-1:0] next_entry_reg;
  reg  [      LEN_W-1:0] next_length_reg;
  reg                    empty_reg;
  reg  [      PORTS-1:0] done_reg;
  reg  [      LEN_W-1:0] done_length_reg;
  reg  [      RUN_W-1:0] done_first_reg;
  reg  [     CELL_W-1:0] done_first_cell_reg;
  reg  [     CELL_W-1:0] done_last_cell_reg;
  reg  [      RUN_W-1:0] done_last_reg;

  // run after the packet, the new head
  wire [     CELL_W-1:0] next_cell = last_entry_reg[NEXT_LSB+:CELL_W];
  wire [     CELL_W-1:0] record_last_cell = record_data[LEN_W+:CELL_W];

  assign record_request = (state_reg == STATE_RECORD) || (state_reg == STATE_LENGTH);
  assign record_addr = (state_reg == STATE_RECORD) ? first_cell_reg : next_cell;
  assign link_request = (state_reg == STATE_LAST) || (state_reg == STATE_NEXT);
  assign link_addr = (state_reg == STATE_LAST) ? last_cell_reg : next_cell;

  // the tail run's entry is only in its register
  always @* begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: if (start) state_next = STATE_RECORD;
      STATE_RECORD: if (record_grant) state_next = STATE_RECORD_WAIT;
      STATE_RECORD_WAIT: begin
        state_next = (record_last_cell == tail_cell_reg) ? STATE_APPLY : STATE_LAST;
      end
      STATE_LAST: if (link_grant) state_next = STATE_LAST_WAIT;
      STATE_LAST_WAIT: begin
        if (link_data[NEXT_LSB+:CELL_W] == tail_cell_reg) state_next = STATE_LENGTH;
        else state_next = STATE_NEXT;
      end
      STATE_NEXT: if (link_grant) state_next = STATE_NEXT_WAIT;
      STATE_NEXT_WAIT: state_next = STATE_LENGTH;
      STATE_LENGTH: if (record_grant) state_next = STATE_LENGTH_WAIT;
      STATE_LENGTH_WAIT: state_next = STATE_APPLY;
      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      queue_reg <= {QUEUE_W{1'b0}};
      done_reg  <= {PORTS{1'b0}};
    end else begin
      state_reg <= state_next;
      done_reg  <= {PORTS{1'b0}};
      if (start) queue_reg <= start_queue;
      if (apply) done_reg <= {{(PORTS - 1) {1'b0}}, 1'b1} << port_reg;
    end
  end

  always @(posedge clk) begin
    case (state_reg)
      STATE_IDLE: begin
        port_reg        <= start_port;
        first_cell_reg  <= start_head_cell;
        first_entry_reg <= start_head_entry;
        tail_cell_reg   <= start_tail_cell;
        tail_entry_reg  <= start_tail_entry;
      end
      STATE_RECORD_WAIT: begin
        length_reg     <= record_data[LEN_W-1:0];
        last_cell_reg  <= record_last_cell;
        last_entry_reg <= tail_entry_reg;
        empty_reg      <= (record_last_cell == tail_cell_reg);
      end
      STATE_LAST_WAIT: begin
        last_entry_reg <= link_data;
        next_entry_reg <= tail_entry_reg;
      end
      STATE_NEXT_WAIT: next_entry_reg <= link_data;
      STATE_LENGTH_WAIT: next_length_reg <= record_data[LEN_W-1:0];
      default: ;
    endcase

    if (apply) begin
      done_length_reg     <= length_reg;
      done_first_reg      <= first_entry_reg;
      done_first_cell_reg <= first_cell_reg;
      done_last_cell_reg  <= last_cell_reg;
      done_last_reg       <= last_entry_reg;
    end
  end

  assign busy              = (state_reg != STATE_IDLE);
  assign queue             = queue_reg;
  assign apply             = (state_reg == STATE_APPLY);
  assign apply_empty       = empty_reg;
  assign apply_head_cell   = next_cell;
  assign apply_head_entry  = next_entry_reg;
  assign apply_head_length = next_length_reg;
  assign done              = done_reg;
  assign done_length       = done_length_reg;
  assign done_first        = done_first_reg;
  assign done_first_cell   = done_first_cell_reg;
  assign done_last_cell    = done_last_cell_reg;
  assign done_last         = done_last_reg;

endmodule
