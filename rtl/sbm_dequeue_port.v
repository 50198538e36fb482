`include "sbm_defs.vh"

module sbm_dequeue_port #(
    parameter NUM_CELLS = 65536,
    parameter READ_LATENCY = 4
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    input  wire                    s_deq_valid,
    output wire                    s_deq_ready,
    input  wire [`SBM_CLASS_W-1:0] s_deq_class,

    output wire                         m_deq_valid,
    input  wire                         m_deq_ready,
    output wire [$clog2(NUM_CELLS)-1:0] m_deq_cell,
    output wire                         m_deq_first,
    output wire                         m_deq_last,
    output wire [       `SBM_LEN_W-1:0] m_deq_length,
    output wire                         m_deq_empty,

    output wire                    dq_start_req,
    output wire [`SBM_CLASS_W-1:0] dq_start_class,
    input  wire                    occ_start_grant,
    input  wire                    occ_start_empty,

    input wire [`SBM_CLASSES*$clog2(NUM_CELLS)-1:0] lm_head_first_cell,
    input wire [       `SBM_CLASSES*`SBM_LEN_W-1:0] lm_head_length,
    input wire [ `SBM_CLASSES*`SBM_RUN_COUNT_W-1:0] lm_head_first_count,
    input wire [`SBM_CLASSES*$clog2(NUM_CELLS)-1:0] lm_head_second_cell,
    input wire [`SBM_CLASSES*$clog2(NUM_CELLS)-1:0] lm_head_last_cell,
    input wire [ `SBM_CLASSES*`SBM_RUN_COUNT_W-1:0] lm_head_last_count,

    output wire                                     dq_read_valid,
    output wire [            $clog2(NUM_CELLS)-1:0] dq_read_addr,
    input  wire                                     lm_read_ready,
    input  wire                                     lm_read_valid,
    // only count and next of a run entry are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SBM_RUN_W($clog2(NUM_CELLS))-1:0] lm_read_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                                      dq_free_valid,
    output wire [`SBM_FREE_W($clog2(NUM_CELLS))-1:0] dq_free_run,
    input  wire                                      fc_dq_free_ready
);

  localparam CW = $clog2(NUM_CELLS);
  localparam FW = `SBM_FREE_W(CW);
  localparam COUNT_W = `SBM_RUN_COUNT_W;
  localparam CLASS_W = `SBM_CLASS_W;
  localparam LEN_W = `SBM_LEN_W;

  // the first beat is loaded without waiting for room, so the free queue
  // holds one run more than the held beat, the delay line and one free,
  // and a request waits until that run has room
  localparam FREE_ROOM = READ_LATENCY + 2;
  localparam FREE_DEPTH = FREE_ROOM + 1;
  localparam OWED_W = $clog2(FREE_DEPTH + 1);
  localparam LINE_STAGES = READ_LATENCY - 1;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_HOLD = 3'd1;
  localparam [STATE_W-1:0] STATE_REQUEST = 3'd2;
  localparam [STATE_W-1:0] STATE_FIRST = 3'd3;
  localparam [STATE_W-1:0] STATE_EMPTY = 3'd4;
  localparam [STATE_W-1:0] STATE_STREAM = 3'd5;

  // request and packet
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg ready_reg;
  reg ready_next;
  reg [CLASS_W-1:0] class_reg;
  reg [CLASS_W-1:0] class_next;
  reg [LEN_W-1:0] length_reg;
  reg [LEN_W-1:0] length_next;
  reg [CW-1:0] first_cell_reg;
  reg [CW-1:0] first_cell_next;
  reg [COUNT_W-1:0] first_count_reg;
  reg [COUNT_W-1:0] first_count_next;
  reg [CW-1:0] second_cell_reg;
  reg [CW-1:0] second_cell_next;
  reg [CW-1:0] last_cell_reg;
  reg [CW-1:0] last_cell_next;
  reg [COUNT_W-1:0] last_count_reg;
  reg [COUNT_W-1:0] last_count_next;

  // run being presented
  reg current_valid_reg;
  reg current_valid_next;
  reg [CW-1:0] current_cell_reg;
  reg [CW-1:0] current_cell_next;
  reg [COUNT_W-1:0] current_left_reg;
  reg [COUNT_W-1:0] current_left_next;
  reg [CW-1:0] current_first_reg;
  reg [CW-1:0] current_first_next;
  reg [COUNT_W-1:0] current_count_reg;
  reg [COUNT_W-1:0] current_count_next;
  reg [CW-1:0] current_link_reg;
  reg [CW-1:0] current_link_next;
  reg current_is_last_reg;
  reg current_is_last_next;
  reg ahead_reg;
  reg ahead_next;

  // following run
  reg following_valid_reg;
  reg following_valid_next;
  reg [CW-1:0] following_first_reg;
  reg [CW-1:0] following_first_next;
  reg [COUNT_W-1:0] following_count_reg;
  reg [COUNT_W-1:0] following_count_next;
  reg [CW-1:0] following_link_reg;
  reg [CW-1:0] following_link_next;
  reg following_is_last_reg;
  reg following_is_last_next;

  // entry read
  reg read_valid_reg;
  reg read_valid_next;
  reg read_wait_reg;
  reg read_wait_next;
  reg [CW-1:0] read_addr_reg;
  reg [CW-1:0] read_addr_next;

  // beat register
  reg out_valid_reg;
  reg out_valid_next;
  reg [CW-1:0] out_cell_reg;
  reg [CW-1:0] out_cell_next;
  reg out_first_reg;
  reg out_first_next;
  reg out_last_reg;
  reg out_last_next;
  reg out_empty_reg;
  reg out_empty_next;
  reg [LEN_W-1:0] out_length_reg;
  reg [LEN_W-1:0] out_length_next;
  reg out_run_end_reg;
  reg out_run_end_next;
  reg [CW-1:0] out_run_first_reg;
  reg [CW-1:0] out_run_first_next;
  reg [COUNT_W-1:0] out_run_count_reg;
  reg [COUNT_W-1:0] out_run_count_next;

  // frees
  reg [OWED_W-1:0] owed_reg;
  reg [OWED_W-1:0] owed_next;

  wire request_handshake = s_deq_valid && ready_reg;
  wire beat_handshake = out_valid_reg && m_deq_ready;
  wire free_handshake = dq_free_valid && fc_dq_free_ready;
  wire read_handshake = read_valid_reg && lm_read_ready;
  wire read_return = read_wait_reg && lm_read_valid;
  wire beat_slot = !out_valid_reg || m_deq_ready;
  wire free_room = (owed_reg < FREE_ROOM[OWED_W-1:0]);
  wire beat_load = (state_reg == STATE_STREAM) && current_valid_reg && beat_slot && free_room;
  wire run_done = beat_load && (current_left_reg == {COUNT_W{1'b0}});
  wire advance = following_valid_reg && (!current_valid_reg || run_done);
  wire fetch = (state_reg == STATE_STREAM) && current_valid_reg && !ahead_reg &&
      !current_is_last_reg;
  wire fetch_is_last = (current_link_reg == last_cell_reg);

  // first beat, two cycles after the grant
  wire first_load = (state_reg == STATE_FIRST);
  wire first_single = (first_cell_reg == last_cell_reg);
  wire first_run_done = first_load && (first_count_reg == {COUNT_W{1'b0}});
  wire second_is_last = (second_cell_reg == last_cell_reg);

  wire [COUNT_W-1:0] read_count = lm_read_data[`SBM_RUN_COUNT_LSB+:COUNT_W];
  wire [CW-1:0] read_link = lm_read_data[`SBM_RUN_NEXT_LSB+:CW];

  // head registers of the requested queue
  wire [CW-1:0] head_first_cell = lm_head_first_cell[class_reg*CW+:CW];
  wire [LEN_W-1:0] head_length = lm_head_length[class_reg*LEN_W+:LEN_W];
  wire [COUNT_W-1:0] head_first_count = lm_head_first_count[class_reg*COUNT_W+:COUNT_W];
  wire [CW-1:0] head_second_cell = lm_head_second_cell[class_reg*CW+:CW];
  wire [CW-1:0] head_last_cell = lm_head_last_cell[class_reg*CW+:CW];
  wire [COUNT_W-1:0] head_last_count = lm_head_last_count[class_reg*COUNT_W+:COUNT_W];

  // request and start
  always @(*) begin
    state_next = state_reg;
    class_next = class_reg;
    length_next = length_reg;
    first_cell_next = first_cell_reg;
    first_count_next = first_count_reg;
    second_cell_next = second_cell_reg;
    last_cell_next = last_cell_reg;
    last_count_next = last_count_reg;

    case (state_reg)
      STATE_IDLE: begin
        if (request_handshake) begin
          class_next = s_deq_class;
          state_next = STATE_HOLD;
        end
      end
      STATE_HOLD: state_next = STATE_REQUEST;
      STATE_REQUEST: begin
        if (occ_start_grant) begin
          length_next = head_length;
          first_cell_next = head_first_cell;
          first_count_next = head_first_count;
          second_cell_next = head_second_cell;
          last_cell_next = head_last_cell;
          last_count_next = head_last_count;
          state_next = STATE_FIRST;
        end else if (occ_start_empty) begin
          state_next = STATE_EMPTY;
        end
      end
      STATE_FIRST: state_next = STATE_STREAM;
      STATE_EMPTY: state_next = STATE_STREAM;
      STATE_STREAM: begin
        if (beat_handshake && out_last_reg) state_next = STATE_IDLE;
      end
      default: state_next = STATE_IDLE;
    endcase

  end

  // run walk
  always @(*) begin
    current_valid_next = current_valid_reg;
    current_cell_next = current_cell_reg;
    current_left_next = current_left_reg;
    current_first_next = current_first_reg;
    current_count_next = current_count_reg;
    current_link_next = current_link_reg;
    current_is_last_next = current_is_last_reg;
    ahead_next = ahead_reg;
    following_valid_next = following_valid_reg;
    following_first_next = following_first_reg;
    following_count_next = following_count_reg;
    following_link_next = following_link_reg;
    following_is_last_next = following_is_last_reg;
    read_valid_next = read_valid_reg;
    read_wait_next = read_wait_reg;
    read_addr_next = read_addr_reg;

    // step through the run
    if (beat_load) begin
      if (run_done) begin
        current_valid_next = 1'b0;
      end else begin
        current_cell_next = current_cell_reg + 1'b1;
        current_left_next = current_left_reg - 1'b1;
      end
    end

    // move to the following run
    if (advance) begin
      current_valid_next = 1'b1;
      current_cell_next = following_first_reg;
      current_left_next = following_count_reg;
      current_first_next = following_first_reg;
      current_count_next = following_count_reg;
      current_link_next = following_link_reg;
      current_is_last_next = following_is_last_reg;
      ahead_next = 1'b0;
      following_valid_next = 1'b0;
    end

    // fetch the following run's entry; the last run comes from the head registers
    if (fetch) begin
      ahead_next = 1'b1;
      if (fetch_is_last) begin
        following_valid_next = 1'b1;
        following_first_next = last_cell_reg;
        following_count_next = last_count_reg;
        following_link_next = {CW{1'b0}};
        following_is_last_next = 1'b1;
      end else begin
        read_valid_next = 1'b1;
        read_addr_next  = current_link_reg;
      end
    end

    if (read_handshake) begin
      read_valid_next = 1'b0;
      read_wait_next  = 1'b1;
    end

    if (read_return) begin
      read_wait_next = 1'b0;
      following_valid_next = 1'b1;
      following_first_next = read_addr_reg;
      following_count_next = read_count;
      following_link_next = read_link;
      following_is_last_next = 1'b0;
    end

    // first run after its first cell, which the first beat takes
    if (first_load) begin
      current_valid_next = !first_run_done;
      current_cell_next = first_cell_reg + 1'b1;
      current_left_next = first_count_reg - 1'b1;
      current_first_next = first_cell_reg;
      current_count_next = first_count_reg;
      current_link_next = second_cell_reg;
      current_is_last_next = first_single;
      ahead_next = 1'b0;
      following_valid_next = 1'b0;
      if (first_run_done && !first_single) begin
        ahead_next = 1'b1;
        if (second_is_last) begin
          following_valid_next = 1'b1;
          following_first_next = last_cell_reg;
          following_count_next = last_count_reg;
          following_link_next = {CW{1'b0}};
          following_is_last_next = 1'b1;
        end else begin
          read_valid_next = 1'b1;
          read_addr_next  = second_cell_reg;
        end
      end
    end
  end

  // beat register
  always @(*) begin
    out_valid_next = out_valid_reg;
    out_cell_next = out_cell_reg;
    out_first_next = out_first_reg;
    out_last_next = out_last_reg;
    out_empty_next = out_empty_reg;
    out_length_next = out_length_reg;
    out_run_end_next = out_run_end_reg;
    out_run_first_next = out_run_first_reg;
    out_run_count_next = out_run_count_reg;

    if (beat_handshake) out_valid_next = 1'b0;

    if (state_reg == STATE_EMPTY) begin
      out_valid_next = 1'b1;
      out_cell_next = {CW{1'b0}};
      out_first_next = 1'b1;
      out_last_next = 1'b1;
      out_empty_next = 1'b1;
      out_length_next = {LEN_W{1'b0}};
      out_run_end_next = 1'b0;
    end

    if (first_load) begin
      out_valid_next = 1'b1;
      out_cell_next = first_cell_reg;
      out_first_next = 1'b1;
      out_last_next = first_run_done && first_single;
      out_empty_next = 1'b0;
      out_length_next = length_reg;
      out_run_end_next = first_run_done;
      out_run_first_next = first_cell_reg;
      out_run_count_next = first_count_reg;
    end

    if (beat_load) begin
      out_valid_next = 1'b1;
      out_cell_next = current_cell_reg;
      out_first_next = 1'b0;
      out_last_next = run_done && current_is_last_reg;
      out_empty_next = 1'b0;
      out_length_next = length_reg;
      out_run_end_next = run_done;
      out_run_first_next = current_first_reg;
      out_run_count_next = current_count_reg;
    end

    owed_next = owed_reg;
    if ((run_done || first_run_done) && !free_handshake) owed_next = owed_reg + 1'b1;
    else if (!(run_done || first_run_done) && free_handshake) owed_next = owed_reg - 1'b1;

    // a request is taken only with room for the first beat's run
    ready_next = init_done && (state_next == STATE_IDLE) && (owed_next <= FREE_ROOM[OWED_W-1:0]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      ready_reg <= 1'b0;
      class_reg <= {CLASS_W{1'b0}};
      length_reg <= {LEN_W{1'b0}};
      first_cell_reg <= {CW{1'b0}};
      first_count_reg <= {COUNT_W{1'b0}};
      second_cell_reg <= {CW{1'b0}};
      last_cell_reg <= {CW{1'b0}};
      last_count_reg <= {COUNT_W{1'b0}};
      current_valid_reg <= 1'b0;
      current_cell_reg <= {CW{1'b0}};
      current_left_reg <= {COUNT_W{1'b0}};
      current_first_reg <= {CW{1'b0}};
      current_count_reg <= {COUNT_W{1'b0}};
      current_link_reg <= {CW{1'b0}};
      current_is_last_reg <= 1'b0;
      ahead_reg <= 1'b0;
      following_valid_reg <= 1'b0;
      following_first_reg <= {CW{1'b0}};
      following_count_reg <= {COUNT_W{1'b0}};
      following_link_reg <= {CW{1'b0}};
      following_is_last_reg <= 1'b0;
      read_valid_reg <= 1'b0;
      read_wait_reg <= 1'b0;
      read_addr_reg <= {CW{1'b0}};
      out_valid_reg <= 1'b0;
      out_cell_reg <= {CW{1'b0}};
      out_first_reg <= 1'b0;
      out_last_reg <= 1'b0;
      out_empty_reg <= 1'b0;
      out_length_reg <= {LEN_W{1'b0}};
      out_run_end_reg <= 1'b0;
      out_run_first_reg <= {CW{1'b0}};
      out_run_count_reg <= {COUNT_W{1'b0}};
      owed_reg <= {OWED_W{1'b0}};
    end else begin
      state_reg <= state_next;
      ready_reg <= ready_next;
      class_reg <= class_next;
      length_reg <= length_next;
      first_cell_reg <= first_cell_next;
      first_count_reg <= first_count_next;
      second_cell_reg <= second_cell_next;
      last_cell_reg <= last_cell_next;
      last_count_reg <= last_count_next;
      current_valid_reg <= current_valid_next;
      current_cell_reg <= current_cell_next;
      current_left_reg <= current_left_next;
      current_first_reg <= current_first_next;
      current_count_reg <= current_count_next;
      current_link_reg <= current_link_next;
      current_is_last_reg <= current_is_last_next;
      ahead_reg <= ahead_next;
      following_valid_reg <= following_valid_next;
      following_first_reg <= following_first_next;
      following_count_reg <= following_count_next;
      following_link_reg <= following_link_next;
      following_is_last_reg <= following_is_last_next;
      read_valid_reg <= read_valid_next;
      read_wait_reg <= read_wait_next;
      read_addr_reg <= read_addr_next;
      out_valid_reg <= out_valid_next;
      out_cell_reg <= out_cell_next;
      out_first_reg <= out_first_next;
      out_last_reg <= out_last_next;
      out_empty_reg <= out_empty_next;
      out_length_reg <= out_length_next;
      out_run_end_reg <= out_run_end_next;
      out_run_first_reg <= out_run_first_next;
      out_run_count_reg <= out_run_count_next;
      owed_reg <= owed_next;
    end
  end

  // read latency delay line
  wire line_in_valid = beat_handshake && out_run_end_reg;
  wire [FW-1:0] line_in_run = {out_run_count_reg, out_run_first_reg};
  wire line_out_valid;
  wire [FW-1:0] line_out_run;

  generate
    if (LINE_STAGES > 0) begin : g_line
      reg [LINE_STAGES-1:0] stage_valid_reg;
      reg [FW-1:0] stage_run_reg[0:LINE_STAGES-1];
      integer stage;

      always @(posedge clk) begin
        if (!rst_n) begin
          stage_valid_reg <= {LINE_STAGES{1'b0}};
        end else begin
          stage_valid_reg[0] <= line_in_valid;
          for (stage = 1; stage < LINE_STAGES; stage = stage + 1) begin
            stage_valid_reg[stage] <= stage_valid_reg[stage-1];
          end
        end
      end

      always @(posedge clk) begin
        stage_run_reg[0] <= line_in_run;
        for (stage = 1; stage < LINE_STAGES; stage = stage + 1) begin
          stage_run_reg[stage] <= stage_run_reg[stage-1];
        end
      end

      assign line_out_valid = stage_valid_reg[LINE_STAGES-1];
      assign line_out_run   = stage_run_reg[LINE_STAGES-1];
    end else begin : g_no_line
      assign line_out_valid = line_in_valid;
      assign line_out_run   = line_in_run;
    end
  endgenerate

  // matured frees
  wire free_empty;
  // full and count are watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire free_full;
  wire [OWED_W-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sbm_fifo #(
      .WIDTH(FW),
      .DEPTH(FREE_DEPTH)
  ) free_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(line_out_valid),
      .push_data(line_out_run),
      .pop(free_handshake),
      .pop_data(dq_free_run),
      .empty(free_empty),
      .full(free_full),
      .count(free_count)
  );

  // outputs
  assign s_deq_ready = ready_reg;
  assign m_deq_valid = out_valid_reg;
  assign m_deq_cell = out_cell_reg;
  assign m_deq_first = out_first_reg;
  assign m_deq_last = out_last_reg;
  assign m_deq_length = out_length_reg;
  assign m_deq_empty = out_empty_reg;
  assign dq_start_req = (state_reg == STATE_REQUEST);
  assign dq_start_class = class_reg;
  assign dq_read_valid = read_valid_reg;
  assign dq_read_addr = read_addr_reg;
  assign dq_free_valid = !free_empty;

endmodule
