`include "sbm_defs.vh"

module sbm_link_mem #(
    parameter NUM_CELLS   = 65536,
    parameter CELL_W      = $clog2(NUM_CELLS),
    parameter RUN_W       = `SBM_RUN_W(CELL_W),
    parameter FREE_W      = `SBM_FREE_W(CELL_W),
    parameter BANK_W      = `SBM_LINK_BANK_W(CELL_W),
    parameter WRITE_DEPTH = 8,
    parameter SPLICES     = 4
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

    output wire [         63:0] lm_head_valid,
    output wire [     64*7-1:0] lm_head_cells,
    output wire [64*CELL_W-1:0] lm_head_first_cell,
    output wire [    64*14-1:0] lm_head_length,
    output wire [     64*2-1:0] lm_head_first_count,
    output wire [64*CELL_W-1:0] lm_head_second_cell,
    output wire [64*CELL_W-1:0] lm_head_last_cell,
    output wire [     64*2-1:0] lm_head_last_count,

    input wire [ 7:0] occ_start_valid,
    input wire [47:0] occ_start_queue,
    input wire [63:0] po_queue_busy,

    input  wire [         7:0] dq_read_valid,
    input  wire [8*CELL_W-1:0] dq_read_addr,
    output wire [         7:0] lm_read_ready,
    output wire [         7:0] lm_read_valid,
    output wire [ 8*RUN_W-1:0] lm_read_data,

    input  wire [              `SBM_PIPES-1:0] po_walk_valid,
    output wire [              `SBM_PIPES-1:0] lm_walk_ready,
    input  wire [            `SBM_PIPES*6-1:0] po_walk_queue,
    input  wire [ `SBM_PIPES*`SBM_NAMED_W-1:0] po_walk_named,
    input  wire [`SBM_PIPES*`SBM_BEYOND_W-1:0] po_walk_beyond,
    input  wire [       `SBM_PIPES*CELL_W-1:0] po_walk_first,
    input  wire [           `SBM_PIPES*16-1:0] po_walk_seq,
    input  wire [          `SBM_QUEUES*16-1:0] occ_commit_seq,
    output wire [              `SBM_PIPES-1:0] lm_walk_done,

    output wire [       `SBM_PIPES-1:0] lm_evict_run_valid,
    input  wire [       `SBM_PIPES-1:0] po_evict_run_ready,
    output wire [`SBM_PIPES*FREE_W-1:0] lm_evict_run,
    output wire [       `SBM_PIPES-1:0] lm_evict_packet_valid,
    output wire [`SBM_PIPES*CELL_W-1:0] lm_evict_packet_cell,
    output wire [     `SBM_PIPES*7-1:0] lm_evict_packet_cells
);

  localparam PIPES = `SBM_PIPES;
  localparam LANES = `SBM_PIPES;
  localparam SEQ_W = `SBM_SEQ_W;
  localparam NAMED_W = `SBM_NAMED_W;
  localparam BEYOND_W = `SBM_BEYOND_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam PORTS = `SBM_PORTS;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam LEN_W = `SBM_LEN_W;
  localparam COUNT_W = `SBM_RUN_COUNT_W;

  // packet record: {seq, prev, next, second run, last run, first count, last count, length}
  localparam REC_W = `SBM_SEQ_W + 4 * CELL_W + 2 * COUNT_W + LEN_W;

  // append fifo
  localparam APPEND_DEPTH = 8;
  // at most 40 packets hold a ticket, so eight bits never wrap onto a live one
  localparam TICKET_W = 8;
  localparam BEAT_CELL0_LSB = 2;
  localparam BEAT_CELL1_LSB = BEAT_CELL0_LSB + CELL_W;
  localparam BEAT_LAST_BIT = BEAT_CELL1_LSB + CELL_W;
  localparam BEAT_QUEUE_LSB = BEAT_LAST_BIT + 1;
  localparam BEAT_LENGTH_LSB = BEAT_QUEUE_LSB + QUEUE_W;
  localparam BEAT_TICKET_LSB = BEAT_LENGTH_LSB + LEN_W;
  localparam BEAT_W = BEAT_TICKET_LSB + TICKET_W;

  // link ram clients: two write ports of every builder, walkers, dequeue readers
  localparam LINK_CLIENTS = 20;
  localparam LINK_BUILD = 0;
  localparam LINK_WALK = 8;
  localparam LINK_READ = 12;

  // commit slots
  localparam SLOT_W = $clog2(SPLICES + 1);
  localparam LINK_READERS = LINK_CLIENTS - LINK_WALK;

  integer i;

  // append fifos and commit tickets

  reg [TICKET_W-1:0] ticket_issue_reg;
  reg [PIPES*TICKET_W-1:0] beat_ticket;
  reg [TICKET_W-1:0] ticket_offset;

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

  wire [       2*PIPES-1:0] build_write_valid;
  wire [       2*PIPES-1:0] build_write_grant;
  wire [2*PIPES*CELL_W-1:0] build_write_addr;
  wire [ 2*PIPES*RUN_W-1:0] build_write_data;

  wire [         PIPES-1:0] done_valid;
  wire [         PIPES-1:0] done_take;
  wire [ PIPES*QUEUE_W-1:0] done_queue;
  wire [   PIPES*LEN_W-1:0] done_length;
  wire [PIPES*TICKET_W-1:0] done_ticket;
  wire [       PIPES*2-1:0] done_runs;
  wire [  PIPES*CELL_W-1:0] done_first_cell;
  wire [ PIPES*COUNT_W-1:0] done_first_count;
  wire [  PIPES*CELL_W-1:0] done_second_cell;
  wire [  PIPES*CELL_W-1:0] done_last_cell;
  wire [ PIPES*COUNT_W-1:0] done_last_count;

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
          .clk             (clk),
          .rst_n           (rst_n),
          .beat_valid      (beat_valid[p]),
          .beat_count      (head_beat[BEAT_CELL0_LSB-1:0]),
          .beat_cell0      (head_beat[BEAT_CELL0_LSB+:CELL_W]),
          .beat_cell1      (head_beat[BEAT_CELL1_LSB+:CELL_W]),
          .beat_last       (head_beat[BEAT_LAST_BIT]),
          .beat_queue      (head_beat[BEAT_QUEUE_LSB+:QUEUE_W]),
          .beat_length     (head_beat[BEAT_LENGTH_LSB+:LEN_W]),
          .beat_ticket     (head_beat[BEAT_TICKET_LSB+:TICKET_W]),
          .beat_pop        (beat_pop[p]),
          .write_valid     (build_write_valid[2*p+:2]),
          .write_grant     (build_write_grant[2*p+:2]),
          .write_addr      (build_write_addr[2*p*CELL_W+:2*CELL_W]),
          .write_data      (build_write_data[2*p*RUN_W+:2*RUN_W]),
          .done_valid      (done_valid[p]),
          .done_take       (done_take[p]),
          .done_queue      (done_queue[p*QUEUE_W+:QUEUE_W]),
          .done_length     (done_length[p*LEN_W+:LEN_W]),
          .done_ticket     (done_ticket[p*TICKET_W+:TICKET_W]),
          .done_runs       (done_runs[p*2+:2]),
          .done_first_cell (done_first_cell[p*CELL_W+:CELL_W]),
          .done_first_count(done_first_count[p*COUNT_W+:COUNT_W]),
          .done_second_cell(done_second_cell[p*CELL_W+:CELL_W]),
          .done_last_cell  (done_last_cell[p*CELL_W+:CELL_W]),
          .done_last_count (done_last_count[p*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  assign lm_append_ready = ~fifo_full;

  // link ram banks: run writers first in the client order, then the readers
  wire [LINK_CLIENTS-1:0] link_grant;
  // the walkers time their own reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINK_READERS-1:0] link_read_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINK_READERS*RUN_W-1:0] link_read_data;

  wire [LANES-1:0] walk_link_request;
  wire [LANES*CELL_W-1:0] walk_link_addr;

  sbm_link_banks #(
      .CELL_W (CELL_W),
      .RUN_W  (RUN_W),
      .BANK_W (BANK_W),
      .WRITERS(LINK_WALK),
      .READERS(LINK_READERS)
  ) u_link_banks (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     ({dq_read_valid, walk_link_request, build_write_valid}),
      .request_addr({dq_read_addr, walk_link_addr, build_write_addr}),
      .write_data  (build_write_data),
      .grant       (link_grant),
      .read_valid  (link_read_valid),
      .read_data   (link_read_data)
  );

  assign build_write_grant = link_grant[LINK_BUILD+:2*PIPES];
  assign lm_read_ready = link_grant[LINK_READ+:PORTS];
  assign lm_read_valid = link_read_valid[LINK_READERS-1:LANES];
  assign lm_read_data = link_read_data[LINK_READERS*RUN_W-1:LANES*RUN_W];

  // Commits go in ticket order, up to four packets a cycle, into four slots.
  // Pick k is the packet holding ticket t + k, once its builder has no write
  // left, and the picks are taken in order up to the first missing ticket or
  // the last free slot. Slots of one queue are spliced in ticket order.
  wire [         SPLICES-1:0] commit_busy;
  wire [         SPLICES-1:0] splice;
  reg  [        TICKET_W-1:0] commit_ticket_reg;
  reg  [   SPLICES*PIPES-1:0] pick_match;
  reg  [ SPLICES*QUEUE_W-1:0] pick_queue;
  reg  [         SPLICES-1:0] pick_take;
  reg  [          SLOT_W-1:0] pick_count;
  reg  [           PIPES-1:0] take_pipes;
  reg  [         SPLICES-1:0] slot_take;
  reg  [   SPLICES*PIPES-1:0] slot_match;
  reg  [ SPLICES*QUEUE_W-1:0] slot_queue;
  reg  [SPLICES*TICKET_W-1:0] slot_ticket;
  wire [ SPLICES*QUEUE_W-1:0] splice_queue;
  // the slots' tickets are watched by the checker against the registered order
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPLICES*TICKET_W-1:0] splice_ticket;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [         SPLICES-1:0] slot_free = ~commit_busy | splice;

  always @* begin : group
    integer pick_index;
    integer pipe_index;
    integer other;
    reg [TICKET_W-1:0] ticket;
    reg [SLOT_W-1:0] free_count;
    reg [SLOT_W-1:0] rank;

    free_count = {SLOT_W{1'b0}};
    for (other = 0; other < SPLICES; other = other + 1) begin
      free_count = free_count + {{(SLOT_W - 1) {1'b0}}, slot_free[other]};
    end

    take_pipes = {PIPES{1'b0}};
    pick_count = {SLOT_W{1'b0}};
    for (pick_index = 0; pick_index < SPLICES; pick_index = pick_index + 1) begin
      ticket = commit_ticket_reg + pick_index[TICKET_W-1:0];
      pick_queue[pick_index*QUEUE_W+:QUEUE_W] = {QUEUE_W{1'b0}};
      for (pipe_index = 0; pipe_index < PIPES; pipe_index = pipe_index + 1) begin
        pick_match[pick_index*PIPES+pipe_index] = done_valid[pipe_index] &&
            !(|build_write_valid[2*pipe_index+:2]) &&
            (done_ticket[pipe_index*TICKET_W+:TICKET_W] == ticket);
        pick_queue[pick_index*QUEUE_W+:QUEUE_W] = pick_queue[pick_index*QUEUE_W+:QUEUE_W] |
            (done_queue[pipe_index*QUEUE_W+:QUEUE_W] &
            {QUEUE_W{pick_match[pick_index*PIPES+pipe_index]}});
      end
      pick_take[pick_index] = (|pick_match[pick_index*PIPES+:PIPES]) &&
          (pick_index < free_count) && ((pick_index == 0) || pick_take[pick_index-1]);
      if (pick_take[pick_index]) begin
        take_pipes = take_pipes | pick_match[pick_index*PIPES+:PIPES];
        pick_count = pick_count + 1'b1;
      end
    end

    // the free slots take the picks in slot order
    rank = {SLOT_W{1'b0}};
    for (other = 0; other < SPLICES; other = other + 1) begin
      slot_take[other] = 1'b0;
      slot_match[other*PIPES+:PIPES] = {PIPES{1'b0}};
      slot_queue[other*QUEUE_W+:QUEUE_W] = {QUEUE_W{1'b0}};
      slot_ticket[other*TICKET_W+:TICKET_W] = commit_ticket_reg;
      for (pick_index = 0; pick_index < SPLICES; pick_index = pick_index + 1) begin
        if (slot_free[other] && (rank == pick_index[SLOT_W-1:0])) begin
          slot_take[other] = pick_take[pick_index];
          slot_match[other*PIPES+:PIPES] = pick_match[pick_index*PIPES+:PIPES];
          slot_queue[other*QUEUE_W+:QUEUE_W] = pick_queue[pick_index*QUEUE_W+:QUEUE_W];
          slot_ticket[other*TICKET_W+:TICKET_W] = commit_ticket_reg + pick_index[TICKET_W-1:0];
        end
      end
      rank = rank + {{(SLOT_W - 1) {1'b0}}, slot_free[other]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_ticket_reg <= {TICKET_W{1'b0}};
    end else begin
      commit_ticket_reg <= commit_ticket_reg + {{(TICKET_W - SLOT_W) {1'b0}}, pick_count};
    end
  end

  // Ticket order of the slots, kept as they fill instead of subtracted in the
  // splice cycle. A filled slot is younger than every slot that it joins, and
  // slots filled together take the picks in slot order.
  reg [SPLICES*SPLICES-1:0] slot_older_reg;
  reg [SPLICES*SPLICES-1:0] slot_older_next;

  always @* begin : slot_order
    integer slot_index;
    integer other;
    for (slot_index = 0; slot_index < SPLICES; slot_index = slot_index + 1) begin
      for (other = 0; other < SPLICES; other = other + 1) begin
        if (slot_take[slot_index]) begin
          slot_older_next[slot_index*SPLICES+other] = !slot_take[other] || (other < slot_index);
        end else if (slot_take[other]) begin
          slot_older_next[slot_index*SPLICES+other] = 1'b0;
        end else begin
          slot_older_next[slot_index*SPLICES+other] = slot_older_reg[slot_index*SPLICES+other];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) slot_older_reg <= {(SPLICES * SPLICES) {1'b0}};
    else slot_older_reg <= slot_older_next;
  end

  assign done_take = take_pipes;

  wire [ SPLICES*CELL_W-1:0] splice_first_cell;
  wire [ SPLICES*CELL_W-1:0] splice_second_cell;
  wire [ SPLICES*CELL_W-1:0] splice_last_cell;
  wire [SPLICES*COUNT_W-1:0] splice_first_count;
  wire [SPLICES*COUNT_W-1:0] splice_last_count;
  wire [  SPLICES*LEN_W-1:0] splice_length;
  wire                       record_room;

  genvar slot;
  generate
    for (slot = 0; slot < SPLICES; slot = slot + 1) begin : g_commit
      wire [PIPES-1:0] match = slot_match[slot*PIPES+:PIPES];
      reg [LEN_W-1:0] length;
      reg [1:0] runs;
      reg [CELL_W-1:0] first_cell;
      reg [COUNT_W-1:0] first_count;
      reg [CELL_W-1:0] second_cell;
      reg [CELL_W-1:0] last_cell;
      reg [COUNT_W-1:0] last_count;

      always @* begin : pick
        integer index;
        length      = {LEN_W{1'b0}};
        runs        = 2'd0;
        first_cell  = {CELL_W{1'b0}};
        first_count = {COUNT_W{1'b0}};
        second_cell = {CELL_W{1'b0}};
        last_cell   = {CELL_W{1'b0}};
        last_count  = {COUNT_W{1'b0}};
        for (index = 0; index < PIPES; index = index + 1) begin
          length = length | (done_length[index*LEN_W+:LEN_W] & {LEN_W{match[index]}});
          runs = runs | (done_runs[index*2+:2] & {2{match[index]}});
          first_cell = first_cell |
              (done_first_cell[index*CELL_W+:CELL_W] & {CELL_W{match[index]}});
          first_count = first_count |
              (done_first_count[index*COUNT_W+:COUNT_W] & {COUNT_W{match[index]}});
          second_cell = second_cell |
              (done_second_cell[index*CELL_W+:CELL_W] & {CELL_W{match[index]}});
          last_cell = last_cell | (done_last_cell[index*CELL_W+:CELL_W] & {CELL_W{match[index]}});
          last_count = last_count |
              (done_last_count[index*COUNT_W+:COUNT_W] & {COUNT_W{match[index]}});
        end
      end

      sbm_link_commit #(
          .CELL_W  (CELL_W),
          .TICKET_W(TICKET_W)
      ) u_commit (
          .clk               (clk),
          .rst_n             (rst_n),
          .start             (slot_take[slot]),
          .start_queue       (slot_queue[slot*QUEUE_W+:QUEUE_W]),
          .start_ticket      (slot_ticket[slot*TICKET_W+:TICKET_W]),
          .packet_length     (length),
          .packet_runs       (runs),
          .first_cell        (first_cell),
          .first_count       (first_count),
          .second_cell       (second_cell),
          .last_cell         (last_cell),
          .last_count        (last_count),
          .busy              (commit_busy[slot]),
          .splice_room       (splice[slot]),
          // verilator lint_off PINCONNECTEMPTY
          // the queues decide the splice
          .splice            (),
          // verilator lint_on PINCONNECTEMPTY
          .splice_queue      (splice_queue[slot*QUEUE_W+:QUEUE_W]),
          .splice_ticket     (splice_ticket[slot*TICKET_W+:TICKET_W]),
          .splice_first_cell (splice_first_cell[slot*CELL_W+:CELL_W]),
          .splice_second_cell(splice_second_cell[slot*CELL_W+:CELL_W]),
          .splice_last_cell  (splice_last_cell[slot*CELL_W+:CELL_W]),
          .splice_first_count(splice_first_count[slot*COUNT_W+:COUNT_W]),
          .splice_last_count (splice_last_count[slot*COUNT_W+:COUNT_W]),
          .splice_length     (splice_length[slot*LEN_W+:LEN_W])
      );
    end
  endgenerate

  // eviction walkers, one per push-out lane
  wire [  LANES*QUEUE_W-1:0] walk_queue;
  wire [  LANES*QUEUE_W-1:0] walk_queue_next;
  wire [          LANES-1:0] walk_present;
  wire [   LANES*CELL_W-1:0] walk_head_cell;
  wire [    LANES*REC_W-1:0] walk_head_record;
  wire [   LANES*CELL_W-1:0] walk_tail_cell;
  wire [    LANES*REC_W-1:0] walk_tail_record;
  wire [    LANES*SEQ_W-1:0] walk_splice_seq;
  wire [          LANES-1:0] walk_detach_busy;
  wire [          LANES-1:0] walk_tail_evicted;
  wire [        SPLICES-1:0] snoop_valid;
  wire [SPLICES*QUEUE_W-1:0] snoop_queue;
  wire [ SPLICES*CELL_W-1:0] snoop_old_tail;
  wire [ SPLICES*CELL_W-1:0] snoop_cell;
  wire [          LANES-1:0] walk_record_request;
  wire [   LANES*CELL_W-1:0] walk_record_addr;
  wire [          LANES-1:0] walk_record_grant;
  wire [          LANES-1:0] walk_succ_read;
  wire [          LANES-1:0] walk_succ_loaded;
  wire [          LANES-1:0] walk_unlink_request;
  wire [          LANES-1:0] walk_unlink_grant;
  wire [          LANES-1:0] walk_unlink;
  wire [          LANES-1:0] walk_pred_valid;
  wire [   LANES*CELL_W-1:0] walk_pred_cell;
  wire [    LANES*REC_W-1:0] walk_pred_record;
  wire [          LANES-1:0] walk_succ_valid;
  wire [   LANES*CELL_W-1:0] walk_succ_cell;
  wire [    LANES*REC_W-1:0] walk_succ_record;
  wire [    LANES*REC_W-1:0] record_read_data;
  // the busy flags are watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          LANES-1:0] walk_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_walk
      // the splice on the walker's queue, at most one a cycle
      wire [QUEUE_W-1:0] lane_queue = walk_queue[lane*QUEUE_W+:QUEUE_W];
      reg lane_snoop_valid;
      reg [CELL_W-1:0] lane_snoop_old_tail;
      reg [CELL_W-1:0] lane_snoop_cell;

      always @* begin : snoop
        integer index;
        reg hit;
        lane_snoop_valid    = 1'b0;
        lane_snoop_old_tail = {CELL_W{1'b0}};
        lane_snoop_cell     = {CELL_W{1'b0}};
        for (index = 0; index < SPLICES; index = index + 1) begin
          hit = snoop_valid[index] && (snoop_queue[index*QUEUE_W+:QUEUE_W] == lane_queue);
          lane_snoop_valid = lane_snoop_valid || hit;
          lane_snoop_old_tail = lane_snoop_old_tail |
              (snoop_old_tail[index*CELL_W+:CELL_W] & {CELL_W{hit}});
          lane_snoop_cell = lane_snoop_cell | (snoop_cell[index*CELL_W+:CELL_W] & {CELL_W{hit}});
        end
      end

      sbm_link_walk #(
          .CELL_W(CELL_W),
          .RUN_W (RUN_W),
          .FREE_W(FREE_W),
          .REC_W (REC_W)
      ) u_walk (
          .clk               (clk),
          .rst_n             (rst_n),
          .command_valid     (po_walk_valid[lane]),
          .command_ready     (lm_walk_ready[lane]),
          .command_queue     (po_walk_queue[lane*QUEUE_W+:QUEUE_W]),
          .command_named     (po_walk_named[lane*NAMED_W+:NAMED_W]),
          .command_beyond    (po_walk_beyond[lane*BEYOND_W+:BEYOND_W]),
          .command_first     (po_walk_first[lane*CELL_W+:CELL_W]),
          .command_seq       (po_walk_seq[lane*SEQ_W+:SEQ_W]),
          .queue             (walk_queue[lane*QUEUE_W+:QUEUE_W]),
          .queue_next        (walk_queue_next[lane*QUEUE_W+:QUEUE_W]),
          .busy              (walk_busy[lane]),
          .tail_evicted      (walk_tail_evicted[lane]),
          .present           (walk_present[lane]),
          .head_cell         (walk_head_cell[lane*CELL_W+:CELL_W]),
          .head_record       (walk_head_record[lane*REC_W+:REC_W]),
          .tail_cell         (walk_tail_cell[lane*CELL_W+:CELL_W]),
          .tail_record       (walk_tail_record[lane*REC_W+:REC_W]),
          .splice_seq        (walk_splice_seq[lane*SEQ_W+:SEQ_W]),
          .commit_seq        (occ_commit_seq[walk_queue[lane*QUEUE_W+:QUEUE_W]*SEQ_W+:SEQ_W]),
          .detach_busy       (walk_detach_busy[lane]),
          .snoop_valid       (lane_snoop_valid),
          .snoop_queue       (lane_queue),
          .snoop_old_tail    (lane_snoop_old_tail),
          .snoop_cell        (lane_snoop_cell),
          .record_request    (walk_record_request[lane]),
          .record_addr       (walk_record_addr[lane*CELL_W+:CELL_W]),
          .record_grant      (walk_record_grant[lane]),
          .record_data       (record_read_data[lane*REC_W+:REC_W]),
          .record_room       (record_room),
          .link_request      (walk_link_request[lane]),
          .link_addr         (walk_link_addr[lane*CELL_W+:CELL_W]),
          .link_grant        (link_grant[LINK_WALK+lane]),
          .link_data         (link_read_data[lane*RUN_W+:RUN_W]),
          .run_valid         (lm_evict_run_valid[lane]),
          .run_ready         (po_evict_run_ready[lane]),
          .run               (lm_evict_run[lane*FREE_W+:FREE_W]),
          .packet_valid      (lm_evict_packet_valid[lane]),
          .packet_cell       (lm_evict_packet_cell[lane*CELL_W+:CELL_W]),
          .packet_cells      (lm_evict_packet_cells[lane*CELLS_W+:CELLS_W]),
          .succ_read         (walk_succ_read[lane]),
          .succ_loaded       (walk_succ_loaded[lane]),
          .unlink_request    (walk_unlink_request[lane]),
          .unlink_grant      (walk_unlink_grant[lane]),
          .unlink            (walk_unlink[lane]),
          .unlink_pred_valid (walk_pred_valid[lane]),
          .unlink_pred_cell  (walk_pred_cell[lane*CELL_W+:CELL_W]),
          .unlink_pred_record(walk_pred_record[lane*REC_W+:REC_W]),
          .unlink_succ_valid (walk_succ_valid[lane]),
          .unlink_succ_cell  (walk_succ_cell[lane*CELL_W+:CELL_W]),
          .unlink_succ_record(walk_succ_record[lane*REC_W+:REC_W])
      );
    end
  endgenerate

  // predecessor writes of the unlinks and their record banks
  wire [LANES-1:0] walk_pred_write = walk_pred_valid & walk_succ_valid;
  wire [LANES*BANK_W-1:0] walk_pred_bank;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pred_bank
      assign walk_pred_bank[lane*BANK_W+:BANK_W] =
          walk_pred_cell[lane*CELL_W+`SBM_RECORD_BANK_LSB+:BANK_W];
    end
  endgenerate

  // A successor read goes out only in a cycle without an unlink and alone, so
  // its own unlink in the next cycle is the only one since the room check.
  wire succ_loaded_any = |walk_succ_loaded;
  wire [LANES-1:0] succ_want = walk_record_request & walk_succ_read;

  // Successor reads and the unlinks of walkers with the successor in the
  // registers take turns when both wait. A read that has the turn holds those
  // unlinks back until the banks grant it, so neither side can starve the other.
  reg succ_turn_reg;
  wire succ_first = succ_turn_reg || !(|walk_unlink_request);
  wire succ_hold = succ_turn_reg && (|succ_want);
  wire [LANES-1:0] succ_request = succ_want & {LANES{!succ_loaded_any && succ_first}};

  // one successor reader, rotating, kept until its grant
  reg [LANES-1:0] succ_above_reg;
  reg [LANES-1:0] succ_kept_reg;
  wire [LANES-1:0] succ_kept = succ_request & succ_kept_reg;
  wire [LANES-1:0] succ_above = succ_request & succ_above_reg;
  wire [LANES-1:0] succ_pick = (|succ_kept) ? succ_kept :
      (|succ_above) ? (succ_above & (~succ_above + 1'b1)) :
      (succ_request & (~succ_request + 1'b1));
  wire succ_granted = |(succ_pick & walk_record_grant);

  always @(posedge clk) begin
    if (!rst_n) begin
      succ_above_reg <= {LANES{1'b1}};
      succ_kept_reg  <= {LANES{1'b0}};
      succ_turn_reg  <= 1'b0;
    end else begin
      if (succ_granted) succ_above_reg <= ~((succ_pick << 1) - 1'b1);
      succ_kept_reg <= succ_pick & ~walk_record_grant;
      if (succ_granted) succ_turn_reg <= 1'b0;
      else if ((|walk_unlink_grant) && (|succ_want)) succ_turn_reg <= 1'b1;
    end
  end

  // loads and prefetches of the packet below go in parallel
  wire [LANES-1:0] read_request = (walk_record_request & ~walk_succ_read) | succ_pick;
  // the held reads are watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] read_held = walk_record_request & ~read_request;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register unlinks go together when their queues and record banks differ.
  // A register successor is the tail or none, so only the predecessor can be
  // written to a bank. A walker yields to the walkers ahead of it in rotating
  // order that it meets, whether or not they are granted, so no grant waits on
  // another, and the first requester is always granted.
  localparam LANE_W = $clog2(LANES);

  wire [ LANES-1:0] unlink_offer = walk_unlink_request & {LANES{!succ_loaded_any && !succ_hold}};
  reg  [LANE_W-1:0] unlink_lead_reg;
  reg  [ LANES-1:0] unlink_first;
  reg  [ LANES-1:0] unlink_yield;
  reg  [LANE_W-1:0] unlink_first_lane;

  always @* begin : unlink_grant
    integer lane_index;
    integer other;
    reg [LANE_W-1:0] rank;
    reg [LANE_W-1:0] other_rank;
    reg ahead;
    reg meets;
    unlink_first_lane = {LANE_W{1'b0}};
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      rank = lane_index[LANE_W-1:0] - unlink_lead_reg;
      unlink_first[lane_index] = unlink_offer[lane_index];
      unlink_yield[lane_index] = 1'b0;
      for (other = 0; other < LANES; other = other + 1) begin
        other_rank = other[LANE_W-1:0] - unlink_lead_reg;
        ahead = unlink_offer[other] && (other_rank < rank);
        meets = (walk_queue[other*QUEUE_W+:QUEUE_W] == walk_queue[lane_index*QUEUE_W+:QUEUE_W]) ||
            (walk_pred_write[other] && walk_pred_write[lane_index] &&
            (walk_pred_bank[other*BANK_W+:BANK_W] ==
            walk_pred_bank[lane_index*BANK_W+:BANK_W]));
        if (ahead) unlink_first[lane_index] = 1'b0;
        if (ahead && meets) unlink_yield[lane_index] = 1'b1;
      end
      if (unlink_first[lane_index]) unlink_first_lane = lane_index[LANE_W-1:0];
    end
  end

  assign walk_unlink_grant = unlink_offer & ~unlink_yield;

  // the lane after the first granted one leads next
  always @(posedge clk) begin
    if (!rst_n) begin
      unlink_lead_reg <= {LANE_W{1'b0}};
    end else if (|unlink_offer) begin
      unlink_lead_reg <= unlink_first_lane + 1'b1;
    end
  end

  assign lm_walk_done = walk_unlink;

  // queue heads and tails, packet records, head advance
  sbm_link_queues #(
      .CELL_W     (CELL_W),
      .REC_W      (REC_W),
      .BANK_W     (BANK_W),
      .WRITE_DEPTH(WRITE_DEPTH),
      .SPLICES    (SPLICES)
  ) u_queues (
      .clk                (clk),
      .rst_n              (rst_n),
      .occ_start_valid    (occ_start_valid),
      .occ_start_queue    (occ_start_queue),
      .po_queue_busy      (po_queue_busy),
      .splice_valid       (commit_busy),
      .splice_older       (slot_older_reg),
      .splice             (splice),
      .splice_queue       (splice_queue),
      .splice_first_cell  (splice_first_cell),
      .splice_second_cell (splice_second_cell),
      .splice_last_cell   (splice_last_cell),
      .splice_first_count (splice_first_count),
      .splice_last_count  (splice_last_count),
      .splice_length      (splice_length),
      .unlink             (walk_unlink),
      .unlink_pred_valid  (walk_pred_valid),
      .unlink_pred_cell   (walk_pred_cell),
      .unlink_pred_record (walk_pred_record),
      .unlink_succ_valid  (walk_succ_valid),
      .unlink_succ_cell   (walk_succ_cell),
      .unlink_succ_record (walk_succ_record),
      .walk_queue         (walk_queue),
      .walk_queue_next    (walk_queue_next),
      .walk_present       (walk_present),
      .walk_head_cell     (walk_head_cell),
      .walk_head_record   (walk_head_record),
      .walk_tail_cell     (walk_tail_cell),
      .walk_tail_record   (walk_tail_record),
      .walk_splice_seq    (walk_splice_seq),
      .walk_detach_busy   (walk_detach_busy),
      .walk_tail_evicted  (walk_tail_evicted),
      .snoop_valid        (snoop_valid),
      .snoop_queue        (snoop_queue),
      .snoop_old_tail     (snoop_old_tail),
      .snoop_cell         (snoop_cell),
      .walk_read_request  (read_request),
      .walk_read_addr     (walk_record_addr),
      .walk_read_grant    (walk_record_grant),
      .record_read_data   (record_read_data),
      .record_room        (record_room),
      .lm_head_valid      (lm_head_valid),
      .lm_head_cells      (lm_head_cells),
      .lm_head_first_cell (lm_head_first_cell),
      .lm_head_length     (lm_head_length),
      .lm_head_first_count(lm_head_first_count),
      .lm_head_second_cell(lm_head_second_cell),
      .lm_head_last_cell  (lm_head_last_cell),
      .lm_head_last_count (lm_head_last_count)
  );
endmodule
