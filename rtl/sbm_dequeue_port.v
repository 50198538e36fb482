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
    output wire                         m_deq_start,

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
  localparam REQUESTS = `SBM_DEQ_REQUESTS;
  localparam HELD_W = $clog2(REQUESTS + 1);

  // Beats and starts wait while FREE_ROOM runs are owed. A first beat is
  // loaded without waiting, and each of the REQUESTS started responses can
  // load one, so the free queue holds REQUESTS runs beyond that room.
  localparam FREE_ROOM = READ_LATENCY + 2;
  localparam FREE_DEPTH = FREE_ROOM + REQUESTS;
  localparam OWED_W = $clog2(FREE_DEPTH + 1);
  localparam LINE_STAGES = READ_LATENCY - 1;

  // started response: {empty, length, first cell, first count, second cell, last cell, last count}
  localparam LAST_COUNT_LSB = 0;
  localparam LAST_CELL_LSB = LAST_COUNT_LSB + COUNT_W;
  localparam SECOND_CELL_LSB = LAST_CELL_LSB + CW;
  localparam FIRST_COUNT_LSB = SECOND_CELL_LSB + CW;
  localparam FIRST_CELL_LSB = FIRST_COUNT_LSB + COUNT_W;
  localparam LENGTH_LSB = FIRST_CELL_LSB + CW;
  localparam EMPTY_BIT = LENGTH_LSB + LEN_W;
  localparam RESPONSE_W = EMPTY_BIT + 1;

  // held requests
  reg ready_reg;
  reg ready_next;
  reg [HELD_W-1:0] held_reg;
  reg [HELD_W-1:0] held_next;

  // start stage
  reg start_valid_reg;
  reg start_valid_next;
  reg [CLASS_W-1:0] start_class_reg;
  reg [CLASS_W-1:0] start_class_next;
  reg started_reg;

  // packet being presented
  reg packet_open_reg;
  reg packet_open_next;
  reg [LEN_W-1:0] length_reg;
  reg [LEN_W-1:0] length_next;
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
  wire response_done = beat_handshake && out_last_reg;
  wire free_handshake = dq_free_valid && fc_dq_free_ready;
  wire read_handshake = read_valid_reg && lm_read_ready;
  wire read_return = read_wait_reg && lm_read_valid;
  wire beat_slot = !out_valid_reg || m_deq_ready;
  wire free_room = (owed_reg < FREE_ROOM[OWED_W-1:0]);

  // requests not yet asked for
  wire request_empty;
  wire [CLASS_W-1:0] request_class;
  // full is watched by the checker, and the count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire request_full;
  wire [HELD_W-1:0] request_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The start request is a register, and its next value sees only registers
  // and the answer, so no path runs from m_deq_ready into occupancy.
  wire answer = start_valid_reg && (occ_start_grant || occ_start_empty);
  wire stage_load = (!start_valid_reg || answer) && !request_empty && free_room;

  sbm_fifo #(
      .WIDTH(CLASS_W),
      .DEPTH(REQUESTS)
  ) request_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(request_handshake),
      .push_data(s_deq_class),
      .pop(stage_load),
      .pop_data(request_class),
      .empty(request_empty),
      .full(request_full),
      .count(request_count)
  );

  // head registers of the requested queue
  wire [CW-1:0] head_first_cell = lm_head_first_cell[start_class_reg*CW+:CW];
  wire [LEN_W-1:0] head_length = lm_head_length[start_class_reg*LEN_W+:LEN_W];
  wire [COUNT_W-1:0] head_first_count = lm_head_first_count[start_class_reg*COUNT_W+:COUNT_W];
  wire [CW-1:0] head_second_cell = lm_head_second_cell[start_class_reg*CW+:CW];
  wire [CW-1:0] head_last_cell = lm_head_last_cell[start_class_reg*CW+:CW];
  wire [COUNT_W-1:0] head_last_count = lm_head_last_count[start_class_reg*COUNT_W+:COUNT_W];

  // an empty answer is kept with zero fields
  wire [RESPONSE_W-1:0] answer_record = occ_start_grant ?
      {1'b0, head_length, head_first_cell, head_first_count, head_second_cell, head_last_cell,
       head_last_count} : {1'b1, {(RESPONSE_W - 1) {1'b0}}};

  // started responses
  wire response_empty;
  wire [RESPONSE_W-1:0] response;
  /* verilator lint_off UNUSEDSIGNAL */
  wire response_full;
  wire [HELD_W-1:0] response_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The first beat of a response follows the last beat of the one before in
  // the cycle after its handshake, so it does not wait for free room.
  wire first_load = !response_empty && !packet_open_reg && beat_slot;

  sbm_fifo #(
      .WIDTH(RESPONSE_W),
      .DEPTH(REQUESTS)
  ) response_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(answer),
      .push_data(answer_record),
      .pop(first_load),
      .pop_data(response),
      .empty(response_empty),
      .full(response_full),
      .count(response_count)
  );

  wire first_empty = response[EMPTY_BIT];
  wire [LEN_W-1:0] first_length = response[LENGTH_LSB+:LEN_W];
  wire [CW-1:0] first_cell = response[FIRST_CELL_LSB+:CW];
  wire [COUNT_W-1:0] first_count = response[FIRST_COUNT_LSB+:COUNT_W];
  wire [CW-1:0] second_cell = response[SECOND_CELL_LSB+:CW];
  wire [CW-1:0] first_last_cell = response[LAST_CELL_LSB+:CW];
  wire [COUNT_W-1:0] first_last_count = response[LAST_COUNT_LSB+:COUNT_W];

  wire packet_load = first_load && !first_empty;
  wire first_single = (first_cell == first_last_cell);
  wire first_run_done = packet_load && (first_count == {COUNT_W{1'b0}});
  wire second_is_last = (second_cell == first_last_cell);

  wire beat_load = current_valid_reg && beat_slot && free_room;
  wire run_done = beat_load && (current_left_reg == {COUNT_W{1'b0}});
  wire advance = following_valid_reg && (!current_valid_reg || run_done);
  wire fetch = current_valid_reg && !ahead_reg && !current_is_last_reg;
  wire fetch_is_last = (current_link_reg == last_cell_reg);

  wire [COUNT_W-1:0] read_count = lm_read_data[`SBM_RUN_COUNT_LSB+:COUNT_W];
  wire [CW-1:0] read_link = lm_read_data[`SBM_RUN_NEXT_LSB+:CW];

  // requests and start stage
  always @(*) begin
    held_next = held_reg;
    if (request_handshake && !response_done) held_next = held_reg + 1'b1;
    else if (!request_handshake && response_done) held_next = held_reg - 1'b1;

    ready_next = init_done && (held_next < REQUESTS[HELD_W-1:0]);

    start_valid_next = start_valid_reg && !answer;
    start_class_next = start_class_reg;
    if (stage_load) begin
      start_valid_next = 1'b1;
      start_class_next = request_class;
    end
  end

  // packet being presented
  always @(*) begin
    packet_open_next = packet_open_reg;
    length_next = length_reg;
    last_cell_next = last_cell_reg;
    last_count_next = last_count_reg;

    if (beat_load && run_done && current_is_last_reg) packet_open_next = 1'b0;

    if (packet_load) begin
      packet_open_next = !(first_run_done && first_single);
      length_next = first_length;
      last_cell_next = first_last_cell;
      last_count_next = first_last_count;
    end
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
    if (packet_load) begin
      current_valid_next = !first_run_done;
      current_cell_next = first_cell + 1'b1;
      current_left_next = first_count - 1'b1;
      current_first_next = first_cell;
      current_count_next = first_count;
      current_link_next = second_cell;
      current_is_last_next = first_single;
      ahead_next = 1'b0;
      following_valid_next = 1'b0;
      if (first_run_done && !first_single) begin
        ahead_next = 1'b1;
        if (second_is_last) begin
          following_valid_next = 1'b1;
          following_first_next = first_last_cell;
          following_count_next = first_last_count;
          following_link_next = {CW{1'b0}};
          following_is_last_next = 1'b1;
        end else begin
          read_valid_next = 1'b1;
          read_addr_next  = second_cell;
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

    if (first_load && first_empty) begin
      out_valid_next = 1'b1;
      out_cell_next = {CW{1'b0}};
      out_first_next = 1'b1;
      out_last_next = 1'b1;
      out_empty_next = 1'b1;
      out_length_next = {LEN_W{1'b0}};
      out_run_end_next = 1'b0;
    end

    if (packet_load) begin
      out_valid_next = 1'b1;
      out_cell_next = first_cell;
      out_first_next = 1'b1;
      out_last_next = first_run_done && first_single;
      out_empty_next = 1'b0;
      out_length_next = first_length;
      out_run_end_next = first_run_done;
      out_run_first_next = first_cell;
      out_run_count_next = first_count;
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
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
      held_reg <= {HELD_W{1'b0}};
      start_valid_reg <= 1'b0;
      start_class_reg <= {CLASS_W{1'b0}};
      started_reg <= 1'b0;
      packet_open_reg <= 1'b0;
      length_reg <= {LEN_W{1'b0}};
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
      ready_reg <= ready_next;
      held_reg <= held_next;
      start_valid_reg <= start_valid_next;
      start_class_reg <= start_class_next;
      started_reg <= answer;
      packet_open_reg <= packet_open_next;
      length_reg <= length_next;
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
  assign m_deq_start = started_reg;
  assign dq_start_req = start_valid_reg;
  assign dq_start_class = start_class_reg;
  assign dq_read_valid = read_valid_reg;
  assign dq_read_addr = read_addr_reg;
  assign dq_free_valid = !free_empty;

endmodule
