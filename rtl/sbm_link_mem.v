`include "sbm_defs.vh"

module sbm_link_mem #(
    parameter NUM_CELLS = 65536,
    parameter CELL_W    = $clog2(NUM_CELLS),
    parameter RUN_W     = `SBM_RUN_W(CELL_W),
    parameter FREE_W    = `SBM_FREE_W(CELL_W)
) (
    input wire clk,
    input wire rst_n,

    output wire [         3:0] lm_append_ready,
    input  wire [         3:0] tr_append_valid,
    input  wire [         7:0] tr_append_count,
    input  wire [4*CELL_W-1:0] tr_append_cell0,
    input  wire [4*CELL_W-1:0] tr_append_cell1,
    input  wire [         3:0] tr_append_last,
    input  wire [        23:0] tr_append_queue,
    input  wire [        55:0] tr_append_length,

    output wire [ 3:0] lm_commit_valid,
    output wire [23:0] lm_commit_queue,
    output wire [27:0] lm_commit_cells,

    output wire [    63:0] lm_head_valid,
    output wire [64*7-1:0] lm_head_cells,

    input  wire [       7:0] dq_detach_valid,
    input  wire [      23:0] dq_detach_class,
    output wire [       7:0] lm_detach_done,
    output wire [      13:0] lm_detach_length,
    output wire [ RUN_W-1:0] lm_detach_first,
    output wire [CELL_W-1:0] lm_detach_first_cell,
    output wire [CELL_W-1:0] lm_detach_last_cell,
    output wire [ RUN_W-1:0] lm_detach_last,

    input  wire [         7:0] dq_read_valid,
    input  wire [8*CELL_W-1:0] dq_read_addr,
    output wire [         7:0] lm_read_ready,
    output wire [         7:0] lm_read_valid,
    output wire [ 8*RUN_W-1:0] lm_read_data,

    input  wire              po_evict_valid,
    input  wire [       5:0] po_evict_queue,
    output wire              lm_evict_ready,
    output wire              lm_evict_run_valid,
    output wire [FREE_W-1:0] lm_evict_run,
    output wire              lm_evict_run_first,
    output wire [       6:0] lm_evict_cells
);

  localparam PIPES = `SBM_PIPES;
  localparam PORTS = `SBM_PORTS;
  localparam QUEUES = `SBM_QUEUES;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam LEN_W = `SBM_LEN_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam COUNT_W = `SBM_RUN_COUNT_W;
  localparam PKT_W = `SBM_PKT_W(CELL_W);

  // run entry fields
  localparam COUNT_LSB = `SBM_RUN_COUNT_LSB;
  localparam NEXT_LSB = `SBM_RUN_NEXT_LSB;
  localparam PREV_LSB = `SBM_RUN_PREV_LSB(CELL_W);

  // append fifo
  localparam APPEND_DEPTH = 8;
  // at most ten packets per pipe hold a ticket, so eight bits never wrap onto a live one
  localparam TICKET_W = 8;
  localparam BEAT_CELL0_LSB = 2;
  localparam BEAT_CELL1_LSB = BEAT_CELL0_LSB + CELL_W;
  localparam BEAT_LAST_BIT = BEAT_CELL1_LSB + CELL_W;
  localparam BEAT_QUEUE_LSB = BEAT_LAST_BIT + 1;
  localparam BEAT_LENGTH_LSB = BEAT_QUEUE_LSB + QUEUE_W;
  localparam BEAT_TICKET_LSB = BEAT_LENGTH_LSB + LEN_W;
  localparam BEAT_W = BEAT_TICKET_LSB + TICKET_W;

  // link ram clients
  localparam LINK_CLIENTS = 15;
  localparam LINK_BUILD = 0;
  localparam LINK_COMMIT = 4;
  localparam LINK_DETACH = 5;
  localparam LINK_WALK = 6;
  localparam LINK_READ = 7;
  localparam LINK_INDEX_W = 4;

  // packet ram clients
  localparam RECORD_CLIENTS = 2;
  localparam RECORD_COMMIT = 0;
  localparam RECORD_DETACH = 1;

  integer i;

  // per-queue state

  reg  [QUEUES-1:0] head_valid_reg;
  reg  [ CELLS_W-1:0] head_cells_reg[0:QUEUES-1];
  reg  [  CELL_W-1:0] head_cell_reg[0:QUEUES-1];
  reg  [   RUN_W-1:0] head_entry_reg[0:QUEUES-1];
  reg  [  CELL_W-1:0] tail_cell_reg[0:QUEUES-1];
  reg  [   RUN_W-1:0] tail_entry_reg[0:QUEUES-1];

  // append fifos and commit tickets

  reg  [TICKET_W-1:0] ticket_issue_reg;
  reg  [PIPES*TICKET_W-1:0] beat_ticket;
  reg  [TICKET_W-1:0] ticket_offset;

  wire [PIPES-1:0] last_beat = tr_append_valid & tr_append_last;

  // same-cycle packet ends take tickets in pipe order
  always @* begin
    ticket_offset = {TICKET_W{1'b0}};
    for (i = 0; i < PIPES; i = i + 1) begin
      beat_ticket[i*TICKET_W+:TICKET_W] = ticket_issue_reg + ticket_offset;
      ticket_offset = ticket_offset + {{(TICKET_W - 1) {1'b0}}, last_beat[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ticket_issue_reg <= {TICKET_W{1'b0}};
    end else begin
      ticket_issue_reg <= ticket_issue_reg + ticket_offset;
    end
  end

  wire [         PIPES-1:0] beat_valid;
  wire [         PIPES-1:0] beat_pop;
  wire [  BEAT_W*PIPES-1:0] beat_data;
  wire [         PIPES-1:0] fifo_full;

  wire [         PIPES-1:0] build_write_valid;
  wire [         PIPES-1:0] build_write_grant;
  wire [  PIPES*CELL_W-1:0] build_write_addr;
  wire [   PIPES*RUN_W-1:0] build_write_data;

  wire [         PIPES-1:0] done_valid;
  wire [         PIPES-1:0] done_take;
  wire [ PIPES*QUEUE_W-1:0] done_queue;
  wire [   PIPES*LEN_W-1:0] done_length;
  wire [PIPES*TICKET_W-1:0] done_ticket;
  wire [ PIPES*CELLS_W-1:0] done_cells;
  wire [       PIPES*2-1:0] done_runs;
  wire [  PIPES*CELL_W-1:0] done_first_cell;
  wire [ PIPES*COUNT_W-1:0] done_first_count;
  wire [  PIPES*CELL_W-1:0] done_second_cell;
  wire [ PIPES*COUNT_W-1:0] done_second_count;
  wire [  PIPES*CELL_W-1:0] done_third_cell;
  wire [  PIPES*CELL_W-1:0] done_last_cell;
  wire [ PIPES*COUNT_W-1:0] done_last_count;
  wire [  PIPES*CELL_W-1:0] done_last_prev;
  wire [  PIPES*CELL_W-1:0] done_last_prev2;

  genvar p;
  generate
    for (p = 0; p < PIPES; p = p + 1) begin : g_pipe
      wire [BEAT_W-1:0] push_data = {
        beat_ticket[p*TICKET_W+:TICKET_W],
        tr_append_length[p*LEN_W+:LEN_W],
        tr_append_queue[p*QUEUE_W+:QUEUE_W],
        tr_append_last[p],
        tr_append_cell1[p*CELL_W+:CELL_W],
        tr_append_cell0[p*CELL_W+:CELL_W],
        tr_append_count[p*2+:2]
      };
      wire [BEAT_W-1:0] head_beat = beat_data[p*BEAT_W+:BEAT_W];
      wire fifo_empty;

      sbm_fifo #(
          .WIDTH(BEAT_W),
          .DEPTH(APPEND_DEPTH)
      ) u_append_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (tr_append_valid[p]),
          .push_data(push_data),
          .pop      (beat_pop[p]),
          .pop_data (beat_data[p*BEAT_W+:BEAT_W]),
          .empty    (fifo_empty),
          .full     (fifo_full[p]),
          // verilator lint_off PINCONNECTEMPTY
          // readiness needs the full flag only
          .count    ()
          // verilator lint_on PINCONNECTEMPTY
      );

      assign beat_valid[p] = !fifo_empty;

      sbm_link_builder #(
          .CELL_W  (CELL_W),
          .TICKET_W(TICKET_W),
          .RUN_W   (RUN_W)
      ) u_builder (
          .clk              (clk),
          .rst_n            (rst_n),
          .beat_valid       (beat_valid[p]),
          .beat_count       (head_beat[BEAT_CELL0_LSB-1:0]),
          .beat_cell0       (head_beat[BEAT_CELL0_LSB+:CELL_W]),
          .beat_cell1       (head_beat[BEAT_CELL1_LSB+:CELL_W]),
          .beat_last        (head_beat[BEAT_LAST_BIT]),
          .beat_queue       (head_beat[BEAT_QUEUE_LSB+:QUEUE_W]),
          .beat_length      (head_beat[BEAT_LENGTH_LSB+:LEN_W]),
          .beat_ticket      (head_beat[BEAT_TICKET_LSB+:TICKET_W]),
          .beat_pop         (beat_pop[p]),
          .write_valid      (build_write_valid[p]),
          .write_grant      (build_write_grant[p]),
          .write_addr       (build_write_addr[p*CELL_W+:CELL_W]),
          .write_data       (build_write_data[p*RUN_W+:RUN_W]),
          .done_valid       (done_valid[p]),
          .done_take        (done_take[p]),
          .done_queue       (done_queue[p*QUEUE_W+:QUEUE_W]),
          .done_length      (done_length[p*LEN_W+:LEN_W]),
          .done_ticket      (done_ticket[p*TICKET_W+:TICKET_W]),
          .done_cells       (done_cells[p*CELLS_W+:CELLS_W]),
          .done_runs        (done_runs[p*2+:2]),
          .done_first_cell  (done_first_cell[p*CELL_W+:CELL_W]),
          .done_first_count (done_first_count[p*COUNT_W+:COUNT_W]),
          .done_second_cell (done_second_cell[p*CELL_W+:CELL_W]),
          .done_second_count(done_second_count[p*COUNT_W+:COUNT_W]),
          .done_third_cell  (done_third_cell[p*CELL_W+:CELL_W]),
          .done_last_cell   (done_last_cell[p*CELL_W+:CELL_W]),
          .done_last_count  (done_last_count[p*COUNT_W+:COUNT_W]),
          .done_last_prev   (done_last_prev[p*CELL_W+:CELL_W]),
          .done_last_prev2  (done_last_prev2[p*CELL_W+:CELL_W])
      );
    end
  endgenerate

  assign lm_append_ready = ~fifo_full;

  // rams and their arbiters

  wire [LINK_CLIENTS-1:0] link_grant;
  reg  [       PORTS-1:0] link_return_reg;
  reg  [LINK_INDEX_W-1:0] link_index;
  reg                     link_write;
  reg  [      CELL_W-1:0] link_addr;
  reg  [       RUN_W-1:0] link_write_data;
  wire [       RUN_W-1:0] link_read_data;

  wire                    commit_link_request;
  wire [      CELL_W-1:0] commit_link_addr;
  wire [       RUN_W-1:0] commit_link_data;
  wire                    detach_link_request;
  wire [      CELL_W-1:0] detach_link_addr;
  wire                    walk_link_request;
  wire [      CELL_W-1:0] walk_link_addr;

  // queue-state engines and the shared clients take turns when both ask, so
  // a commit is not queued behind twelve run writers and dequeue readers,
  // and a dequeue read still waits for at most two rounds of the others
  wire urgent_commit = commit_link_request;
  wire urgent_walk = walk_link_request && !urgent_commit;
  wire urgent_detach = detach_link_request && !urgent_commit && !urgent_walk;
  wire [LINK_CLIENTS-1:0] urgent_grant = {
    {PORTS{1'b0}}, urgent_walk, urgent_detach, urgent_commit, {PIPES{1'b0}}
  };
  wire urgent = urgent_commit || urgent_walk || urgent_detach;
  wire [LINK_CLIENTS-1:0] shared_request = {dq_read_valid, 3'b000, build_write_valid};
  wire shared = |shared_request;
  reg shared_turn_reg;
  wire urgent_wins = urgent && !(shared && shared_turn_reg);
  wire [LINK_CLIENTS-1:0] shared_grant;

  sbm_link_arbiter #(
      .CLIENTS(LINK_CLIENTS)
  ) u_link_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(urgent_wins ? {LINK_CLIENTS{1'b0}} : shared_request),
      .grant  (shared_grant)
  );

  assign link_grant = urgent_wins ? urgent_grant : shared_grant;

  always @(posedge clk) begin
    if (!rst_n) shared_turn_reg <= 1'b0;
    else if (urgent && shared) shared_turn_reg <= !shared_turn_reg;
  end

  always @* begin
    link_index = {LINK_INDEX_W{1'b0}};
    for (i = 0; i < LINK_CLIENTS; i = i + 1) begin
      if (link_grant[i]) link_index = i[LINK_INDEX_W-1:0];
    end
  end

  reg [CELL_W-1:0] read_port_addr;

  always @* begin
    read_port_addr = {CELL_W{1'b0}};
    for (i = 0; i < PORTS; i = i + 1) begin
      if (link_grant[LINK_READ+i]) read_port_addr = dq_read_addr[i*CELL_W+:CELL_W];
    end
  end

  always @* begin
    link_write      = 1'b0;
    link_addr       = {CELL_W{1'b0}};
    link_write_data = {RUN_W{1'b0}};
    if (link_index < LINK_COMMIT) begin
      link_write      = 1'b1;
      link_addr       = build_write_addr[link_index[1:0]*CELL_W+:CELL_W];
      link_write_data = build_write_data[link_index[1:0]*RUN_W+:RUN_W];
    end else if (link_index == LINK_COMMIT) begin
      link_write      = 1'b1;
      link_addr       = commit_link_addr;
      link_write_data = commit_link_data;
    end else if (link_index == LINK_DETACH) begin
      link_addr = detach_link_addr;
    end else if (link_index == LINK_WALK) begin
      link_addr = walk_link_addr;
    end else begin
      link_addr = read_port_addr;
    end
  end

  sbm_ram_sp #(
      .WIDTH(RUN_W),
      .DEPTH(NUM_CELLS)
  ) u_link_ram (
      .clk       (clk),
      .enable    (|link_grant),
      .write     (link_write),
      .addr      (link_addr),
      .write_data(link_write_data),
      .read_data (link_read_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      link_return_reg <= {PORTS{1'b0}};
    end else begin
      link_return_reg <= link_grant[LINK_READ+:PORTS];
    end
  end

  assign build_write_grant = link_grant[LINK_BUILD+:PIPES];
  assign lm_read_ready = link_grant[LINK_READ+:PORTS];
  assign lm_read_valid = link_return_reg;
  assign lm_read_data = {PORTS{link_read_data}};

  wire                      commit_record_request;
  wire [        CELL_W-1:0] commit_record_addr;
  wire [         PKT_W-1:0] commit_record_data;
  wire                      detach_record_request;
  wire [        CELL_W-1:0] detach_record_addr;
  wire [RECORD_CLIENTS-1:0] record_grant;
  wire [         PKT_W-1:0] record_read_data;

  sbm_link_arbiter #(
      .CLIENTS(RECORD_CLIENTS)
  ) u_record_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request({detach_record_request, commit_record_request}),
      .grant  (record_grant)
  );

  sbm_ram_sp #(
      .WIDTH(PKT_W),
      .DEPTH(NUM_CELLS)
  ) u_record_ram (
      .clk       (clk),
      .enable    (|record_grant),
      .write     (record_grant[RECORD_COMMIT]),
      .addr      (record_grant[RECORD_COMMIT] ? commit_record_addr : detach_record_addr),
      .write_data(commit_record_data),
      .read_data (record_read_data)
  );

  // queue locks
  wire commit_busy;
  wire [QUEUE_W-1:0] commit_queue;
  wire detach_busy;
  wire [QUEUE_W-1:0] detach_queue;
  wire walk_busy;
  wire [QUEUE_W-1:0] walk_queue;

  wire [QUEUES-1:0] one_queue = {{(QUEUES - 1) {1'b0}}, 1'b1};
  wire [QUEUES-1:0] locked = ({QUEUES{commit_busy}} & (one_queue << commit_queue)) |
      ({QUEUES{detach_busy}} & (one_queue << detach_queue)) |
      ({QUEUES{walk_busy}} & (one_queue << walk_queue));

  // detach requests, one port at a time
  reg [PORTS-1:0] detach_request;
  reg [PORTS*QUEUE_W-1:0] detach_port_queue;
  wire [PORTS-1:0] detach_grant;
  wire [PORTS-1:0] detach_done;
  reg [QUEUE_W-1:0] detach_pick_queue;
  reg [`SBM_PORT_W-1:0] detach_pick_port;

  // a port whose done pulse is showing still holds its valid
  always @* begin
    for (i = 0; i < PORTS; i = i + 1) begin
      detach_port_queue[i*QUEUE_W+:QUEUE_W] = {
        i[`SBM_PORT_W-1:0], dq_detach_class[i*`SBM_CLASS_W+:`SBM_CLASS_W]
      };
      detach_request[i] = dq_detach_valid[i] && !detach_done[i] && !detach_busy &&
          !locked[detach_port_queue[i*QUEUE_W+:QUEUE_W]];
    end
  end

  sbm_link_arbiter #(
      .CLIENTS(PORTS)
  ) u_detach_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(detach_request),
      .grant  (detach_grant)
  );

  always @* begin
    detach_pick_queue = {QUEUE_W{1'b0}};
    detach_pick_port  = {`SBM_PORT_W{1'b0}};
    for (i = 0; i < PORTS; i = i + 1) begin
      if (detach_grant[i]) begin
        detach_pick_queue = detach_port_queue[i*QUEUE_W+:QUEUE_W];
        detach_pick_port  = i[`SBM_PORT_W-1:0];
      end
    end
  end

  wire                   detach_start = |detach_grant;

  // commit candidate: the next ticket, with its run entries already written
  reg  [   TICKET_W-1:0] commit_ticket_reg;
  reg  [      PIPES-1:0] commit_match;
  reg  [    QUEUE_W-1:0] commit_pick_queue;
  reg  [`SBM_PIPE_W-1:0] commit_pick_pipe;
  wire                   commit_apply;

  always @* begin
    commit_pick_queue = {QUEUE_W{1'b0}};
    commit_pick_pipe  = {`SBM_PIPE_W{1'b0}};
    for (i = 0; i < PIPES; i = i + 1) begin
      commit_match[i] = done_valid[i] && !build_write_valid[i] &&
          (done_ticket[i*TICKET_W+:TICKET_W] == commit_ticket_reg);
      if (commit_match[i]) begin
        commit_pick_queue = done_queue[i*QUEUE_W+:QUEUE_W];
        commit_pick_pipe  = i[`SBM_PIPE_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_ticket_reg <= {TICKET_W{1'b0}};
    end else if (commit_apply) begin
      commit_ticket_reg <= commit_ticket_reg + 1'b1;
    end
  end

  wire commit_taken = detach_start && (detach_pick_queue == commit_pick_queue);
  wire walk_taken = detach_start && (detach_pick_queue == po_evict_queue);
  wire commit_free = !locked[commit_pick_queue] && !commit_taken;
  wire walk_free = !locked[po_evict_queue] && !walk_taken;
  wire commit_want = (|commit_match) && !commit_busy && commit_free;
  wire walk_want = po_evict_valid && !walk_busy && head_valid_reg[po_evict_queue] && walk_free;

  // a commit and a walk meeting on one free queue take turns
  reg  walk_first_reg;
  wire meet = commit_want && walk_want && (commit_pick_queue == po_evict_queue);
  wire commit_start = commit_want && !(meet && walk_first_reg);
  wire walk_start = walk_want && !(meet && !walk_first_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_first_reg <= 1'b0;
    end else if (meet) begin
      walk_first_reg <= !walk_first_reg;
    end
  end

  assign lm_evict_ready = walk_start;
  assign done_take = commit_start ? ({{(PIPES - 1) {1'b0}}, 1'b1} << commit_pick_pipe) :
      {PIPES{1'b0}};

  // commit engine
  wire               commit_apply_empty;
  wire               commit_apply_single;
  wire [  LEN_W-1:0] commit_apply_length;
  wire [ CELL_W-1:0] commit_apply_first_cell;
  wire [  RUN_W-1:0] commit_apply_first_entry;
  wire [  RUN_W-1:0] commit_apply_head_entry;
  wire [ CELL_W-1:0] commit_apply_last_cell;
  wire [  RUN_W-1:0] commit_apply_last_entry;
  wire [CELLS_W-1:0] commit_out_cells;
  wire [QUEUE_W-1:0] commit_out_queue;

  sbm_link_commit #(
      .CELL_W(CELL_W),
      .RUN_W (RUN_W)
  ) u_commit (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (commit_start),
      .start_pipe       (commit_pick_pipe),
      .start_queue      (commit_pick_queue),
      .start_empty      (!head_valid_reg[commit_pick_queue]),
      .start_single     (head_cell_reg[commit_pick_queue] == tail_cell_reg[commit_pick_queue]),
      .start_tail_cell  (tail_cell_reg[commit_pick_queue]),
      .start_tail_prevs (tail_entry_reg[commit_pick_queue][RUN_W-1:NEXT_LSB+CELL_W]),
      .start_tail_low   (tail_entry_reg[commit_pick_queue][NEXT_LSB-1:0]),
      .start_head_prevs (head_entry_reg[commit_pick_queue][RUN_W-1:NEXT_LSB+CELL_W]),
      .start_head_low   (head_entry_reg[commit_pick_queue][NEXT_LSB-1:0]),
      .packet_length    (done_length[commit_pick_pipe*LEN_W+:LEN_W]),
      .packet_cells     (done_cells[commit_pick_pipe*CELLS_W+:CELLS_W]),
      .packet_runs      (done_runs[commit_pick_pipe*2+:2]),
      .first_cell       (done_first_cell[commit_pick_pipe*CELL_W+:CELL_W]),
      .first_count      (done_first_count[commit_pick_pipe*COUNT_W+:COUNT_W]),
      .second_cell      (done_second_cell[commit_pick_pipe*CELL_W+:CELL_W]),
      .second_count     (done_second_count[commit_pick_pipe*COUNT_W+:COUNT_W]),
      .third_cell       (done_third_cell[commit_pick_pipe*CELL_W+:CELL_W]),
      .last_cell        (done_last_cell[commit_pick_pipe*CELL_W+:CELL_W]),
      .last_count       (done_last_count[commit_pick_pipe*COUNT_W+:COUNT_W]),
      .last_prev        (done_last_prev[commit_pick_pipe*CELL_W+:CELL_W]),
      .last_prev2       (done_last_prev2[commit_pick_pipe*CELL_W+:CELL_W]),
      .busy             (commit_busy),
      .queue            (commit_queue),
      .record_request   (commit_record_request),
      .record_grant     (record_grant[RECORD_COMMIT]),
      .record_addr      (commit_record_addr),
      .record_data      (commit_record_data),
      .link_request     (commit_link_request),
      .link_grant       (link_grant[LINK_COMMIT]),
      .link_addr        (commit_link_addr),
      .link_data        (commit_link_data),
      .apply            (commit_apply),
      .apply_empty      (commit_apply_empty),
      .apply_single     (commit_apply_single),
      .apply_length     (commit_apply_length),
      .apply_first_cell (commit_apply_first_cell),
      .apply_first_entry(commit_apply_first_entry),
      .apply_head_entry (commit_apply_head_entry),
      .apply_last_cell  (commit_apply_last_cell),
      .apply_last_entry (commit_apply_last_entry),
      .commit_valid     (lm_commit_valid),
      .commit_queue     (commit_out_queue),
      .commit_cells     (commit_out_cells)
  );

  generate
    for (p = 0; p < PIPES; p = p + 1) begin : g_commit_out
      assign lm_commit_queue[p*QUEUE_W+:QUEUE_W] = commit_out_queue;
      assign lm_commit_cells[p*CELLS_W+:CELLS_W] = commit_out_cells;
    end
  endgenerate

  // detach engine
  wire              detach_apply;
  wire              detach_apply_empty;
  wire [CELL_W-1:0] detach_apply_head_cell;
  wire [ RUN_W-1:0] detach_apply_head_entry;
  wire [ LEN_W-1:0] detach_apply_head_length;

  sbm_link_detach #(
      .CELL_W(CELL_W),
      .RUN_W (RUN_W)
  ) u_detach (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (detach_start),
      .start_port       (detach_pick_port),
      .start_queue      (detach_pick_queue),
      .start_head_cell  (head_cell_reg[detach_pick_queue]),
      .start_head_entry (head_entry_reg[detach_pick_queue]),
      .start_tail_cell  (tail_cell_reg[detach_pick_queue]),
      .start_tail_entry (tail_entry_reg[detach_pick_queue]),
      .busy             (detach_busy),
      .queue            (detach_queue),
      .record_request   (detach_record_request),
      .record_grant     (record_grant[RECORD_DETACH]),
      .record_addr      (detach_record_addr),
      .record_data      (record_read_data),
      .link_request     (detach_link_request),
      .link_grant       (link_grant[LINK_DETACH]),
      .link_addr        (detach_link_addr),
      .link_data        (link_read_data),
      .apply            (detach_apply),
      .apply_empty      (detach_apply_empty),
      .apply_head_cell  (detach_apply_head_cell),
      .apply_head_entry (detach_apply_head_entry),
      .apply_head_length(detach_apply_head_length),
      .done             (detach_done),
      .done_length      (lm_detach_length),
      .done_first       (lm_detach_first),
      .done_first_cell  (lm_detach_first_cell),
      .done_last_cell   (lm_detach_last_cell),
      .done_last        (lm_detach_last)
  );

  assign lm_detach_done = detach_done;

  // eviction walk
  wire              walk_apply;
  wire              walk_apply_empty;
  wire [CELL_W-1:0] walk_apply_tail_cell;
  wire [ RUN_W-1:0] walk_apply_tail_entry;

  sbm_link_walk #(
      .CELL_W(CELL_W),
      .RUN_W (RUN_W),
      .FREE_W(FREE_W)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (walk_start),
      .start_queue     (po_evict_queue),
      .start_head_cell (head_cell_reg[po_evict_queue]),
      .start_tail_cell (tail_cell_reg[po_evict_queue]),
      .start_tail_prev (tail_entry_reg[po_evict_queue][PREV_LSB+:CELL_W]),
      .start_tail_count(tail_entry_reg[po_evict_queue][COUNT_LSB+:COUNT_W]),
      .busy            (walk_busy),
      .queue           (walk_queue),
      .link_request    (walk_link_request),
      .link_grant      (link_grant[LINK_WALK]),
      .link_addr       (walk_link_addr),
      .link_data       (link_read_data),
      .apply           (walk_apply),
      .apply_empty     (walk_apply_empty),
      .apply_tail_cell (walk_apply_tail_cell),
      .apply_tail_entry(walk_apply_tail_entry),
      .run_valid       (lm_evict_run_valid),
      .run             (lm_evict_run),
      .run_first       (lm_evict_run_first),
      .run_cells       (lm_evict_cells)
  );

  // head packet length in cells
  function [CELLS_W-1:0] length_cells;
    input [LEN_W-1:0] length;
    begin
      length_cells = length[LEN_W-1:`SBM_CELL_SHIFT] +
          {{(CELLS_W - 1) {1'b0}}, |length[`SBM_CELL_SHIFT-1:0]};
    end
  endfunction

  // queue register updates: head advance, unlink, splice
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= {QUEUES{1'b0}};
      for (i = 0; i < QUEUES; i = i + 1) head_cells_reg[i] <= {CELLS_W{1'b0}};
    end else begin
      if (detach_apply) begin
        head_valid_reg[detach_queue] <= !detach_apply_empty;
        head_cells_reg[detach_queue] <= detach_apply_empty ? {CELLS_W{1'b0}} : length_cells(
            detach_apply_head_length
        );
      end
      if (walk_apply && walk_apply_empty) begin
        head_valid_reg[walk_queue] <= 1'b0;
        head_cells_reg[walk_queue] <= {CELLS_W{1'b0}};
      end
      if (commit_apply && commit_apply_empty) begin
        head_valid_reg[commit_queue] <= 1'b1;
        head_cells_reg[commit_queue] <= length_cells(commit_apply_length);
      end
    end
  end

  always @(posedge clk) begin
    if (detach_apply && !detach_apply_empty) begin
      head_cell_reg[detach_queue]  <= detach_apply_head_cell;
      head_entry_reg[detach_queue] <= detach_apply_head_entry;
    end
    if (walk_apply && !walk_apply_empty) begin
      tail_cell_reg[walk_queue]  <= walk_apply_tail_cell;
      tail_entry_reg[walk_queue] <= walk_apply_tail_entry;
    end
    if (commit_apply) begin
      tail_cell_reg[commit_queue]  <= commit_apply_last_cell;
      tail_entry_reg[commit_queue] <= commit_apply_last_entry;
      if (commit_apply_empty) begin
        head_cell_reg[commit_queue]  <= commit_apply_first_cell;
        head_entry_reg[commit_queue] <= commit_apply_first_entry;
      end else if (commit_apply_single) begin
        head_entry_reg[commit_queue] <= commit_apply_head_entry;
      end
    end
  end

  generate
    for (p = 0; p < QUEUES; p = p + 1) begin : g_head_out
      assign lm_head_cells[p*CELLS_W+:CELLS_W] = head_cells_reg[p];
    end
  endgenerate

  assign lm_head_valid = head_valid_reg;

endmodule
