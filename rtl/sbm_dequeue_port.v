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

    output wire                    dq_detach_valid,
    output wire [`SBM_CLASS_W-1:0] dq_detach_class,

    input wire                                     lm_detach_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                   `SBM_LEN_W-1:0] lm_detach_length,
    input wire [`SBM_RUN_W($clog2(NUM_CELLS))-1:0] lm_detach_first,
    input wire [            $clog2(NUM_CELLS)-1:0] lm_detach_first_cell,
    input wire [            $clog2(NUM_CELLS)-1:0] lm_detach_last_cell,
    input wire [`SBM_RUN_W($clog2(NUM_CELLS))-1:0] lm_detach_last,

    output wire                                     dq_read_valid,
    output wire [            $clog2(NUM_CELLS)-1:0] dq_read_addr,
    input  wire                                     lm_read_ready,
    input  wire                                     lm_read_valid,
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

  // room for the held beat, the delay line and one free at the port
  localparam FREE_DEPTH = READ_LATENCY + 2;
  localparam OWED_W = $clog2(FREE_DEPTH + 1);
  localparam LINE_STAGES = READ_LATENCY - 1;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_START = 2'd1;
  localparam [STATE_W-1:0] STATE_DETACH = 2'd2;
  localparam [STATE_W-1:0] STATE_STREAM = 2'd3;

  // request and packet
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg ready_reg;
  reg ready_next;
  reg [CLASS_W-1:0] class_reg;
  reg [CLASS_W-1:0] class_next;
  reg [LEN_W-1:0] length_reg;
  reg [LEN_W-1:0] length_next;
  reg [CW-1:0] last_cell_reg;
  reg [CW-1:0] last_cell_next;
  reg [COUNT_W-1:0] last_count_reg;
  reg [COUNT_W-1:0] last_count_next;
  reg first_pending_reg;
  reg first_pending_next;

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
  wire free_room = (owed_reg < FREE_DEPTH[OWED_W-1:0]);
  wire beat_load = (state_reg == STATE_STREAM) && current_valid_reg && beat_slot && free_room;
  wire run_done = beat_load && (current_left_reg == {COUNT_W{1'b0}});
  wire advance = following_valid_reg && (!current_valid_reg || run_done);
  wire fetch = (state_reg == STATE_STREAM) && current_valid_reg && !ahead_reg &&
      !current_is_last_reg;
  wire fetch_is_last = (current_link_reg == last_cell_reg);

  wire [COUNT_W-1:0] detach_first_count = lm_detach_first[`SBM_RUN_COUNT_LSB+:COUNT_W];
  wire [CW-1:0] detach_first_link = lm_detach_first[`SBM_RUN_NEXT_LSB+:CW];
  wire [COUNT_W-1:0] detach_last_count = lm_detach_last[`SBM_RUN_COUNT_LSB+:COUNT_W];
  wire [COUNT_W-1:0] read_count = lm_read_data[`SBM_RUN_COUNT_LSB+:COUNT_W];
  wire [CW-1:0] read_link = lm_read_data[`SBM_RUN_NEXT_LSB+:CW];

  // request, start and detach
  always @(*) begin
    state_next = state_reg;
    class_next = class_reg;
    length_next = length_reg;
    last_cell_next = last_cell_reg;
    last_count_next = last_count_reg;

    case (state_reg)
      STATE_IDLE: begin
        if (request_handshake) begin
          class_next = s_deq_class;
          state_next = STATE_START;
        end
      end
      STATE_START: begin
        if (occ_start_grant) state_next = STATE_DETACH;
        else state_next = STATE_STREAM;
      end
      STATE_DETACH: begin
        if (lm_detach_done) begin
          length_next = lm_detach_length;
          last_cell_next = lm_detach_last_cell;
          last_count_next = detach_last_count;
          state_next = STATE_STREAM;
        end
      end
      STATE_STREAM: begin
        if (beat_handshake && out_last_reg) state_next = STATE_IDLE;
      end
      default: ;
    endcase

    ready_next = init_done && (state_next == STATE_IDLE);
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

    // fetch the following run's entry; the last run's entry came with the detach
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

    // first run from the detach
    if ((state_reg == STATE_DETACH) && lm_detach_done) begin
      current_valid_next = 1'b1;
      current_cell_next = lm_detach_first_cell;
      current_left_next = detach_first_count;
      current_first_next = lm_detach_first_cell;
      current_count_next = detach_first_count;
      current_link_next = detach_first_link;
      current_is_last_next = (lm_detach_first_cell == lm_detach_last_cell);
      ahead_next = 1'b0;
      following_valid_next = 1'b0;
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
    first_pending_next = first_pending_reg;

    if (beat_handshake) out_valid_next = 1'b0;

    if ((state_reg == STATE_START) && !occ_start_grant) begin
      out_valid_next = 1'b1;
      out_cell_next = {CW{1'b0}};
      out_first_next = 1'b1;
      out_last_next = 1'b1;
      out_empty_next = 1'b1;
      out_length_next = {LEN_W{1'b0}};
      out_run_end_next = 1'b0;
    end

    if ((state_reg == STATE_DETACH) && lm_detach_done) first_pending_next = 1'b1;

    if (beat_load) begin
      out_valid_next = 1'b1;
      out_cell_next = current_cell_reg;
      out_first_next = first_pending_reg;
      out_last_next = run_done && current_is_last_reg;
      out_empty_next = 1'b0;
      out_length_next = length_reg;
      out_run_end_next = run_done;
      out_run_first_next = current_first_reg;
      out_run_count_next = current_count_reg;
      first_pending_next = 1'b0;
    end

    owed_next = owed_reg;
    if (run_done && !free_handshake) owed_next = owed_reg + 1'b1;
    else if (!run_done && free_handshake) owed_next = owed_reg - 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      ready_reg <= 1'b0;
      class_reg <= {CLASS_W{1'b0}};
      length_reg <= {LEN_W{1'b0}};
      last_cell_reg <= {CW{1'b0}};
      last_count_reg <= {COUNT_W{1'b0}};
      first_pending_reg <= 1'b0;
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
      last_cell_reg <= last_cell_next;
      last_count_reg <= last_count_next;
      first_pending_reg <= first_pending_next;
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
  assign dq_start_req = (state_reg == STATE_START);
  assign dq_start_class = class_reg;
  assign dq_detach_valid = (state_reg == STATE_DETACH);
  assign dq_detach_class = class_reg;
  assign dq_read_valid = read_valid_reg;
  assign dq_read_addr = read_addr_reg;
  assign dq_free_valid = !free_empty;

endmodule
