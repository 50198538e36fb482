`include "sbm_defs.vh"

module sbm_link_mem_formal #(
    parameter int PIPES = 1,
    parameter int NUM_CELLS = 16,
    parameter int CELL_W = $clog2(NUM_CELLS),
    parameter int RUN_W = `SBM_RUN_W(CELL_W),
    parameter int FREE_W = `SBM_FREE_W(CELL_W)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [    PIPES-1:0] append_valid,
    input logic [    PIPES-1:0] append_two,
    input logic [  3*PIPES-1:0] append_size,
    input logic [    PIPES-1:0] append_pick,
    input logic [          1:0] start_request,
    input logic                 read_request,
    input logic                 walk_request,
    input logic [          1:0] walk_lane,
    input logic                 walk_pick,
    input logic [NUM_CELLS-1:0] walk_mask,
    input logic [          6:0] walk_beyond,
    input logic [          4:0] walk_seq,
    input logic [          3:0] run_ready
);

  localparam int CELLS = NUM_CELLS;
  localparam int LANES = 4;
  localparam int READERS = LANES + 2;
  // one commit slot for each append pipe, enough to splice all they finish
  localparam int SPLICES = PIPES;
  localparam int PUSHES = 2 * LANES + SPLICES;
  localparam int LEN_W = `SBM_LEN_W;
  localparam int SEQ_W = `SBM_SEQ_W;
  localparam int GHOST_SEQ_W = 5;

  // two queues on two ports; index 0 or 1 stands for the queue below
  localparam logic [5:0] QUEUE_A = 6'd0;
  localparam logic [5:0] QUEUE_B = 6'd9;

  // packets of up to five cells, which span at most two chunks
  localparam int MAX_PACKET_CELLS = 5;

  // packet record fields
  localparam int REC_W = SEQ_W + 4 * CELL_W + 2 * `SBM_RUN_COUNT_W + LEN_W;
  localparam int LENGTH_LSB = 0;
  localparam int NEXT_LSB = LEN_W + 2 * `SBM_RUN_COUNT_W + 2 * CELL_W;
  localparam int PREV_LSB = NEXT_LSB + CELL_W;
  localparam int SEQ_LSB = PREV_LSB + CELL_W;

  // ghost packet states
  localparam logic [2:0] PACKET_NONE = 3'd0;
  localparam logic [2:0] PACKET_SENT = 3'd1;
  localparam logic [2:0] PACKET_SPLICED = 3'd2;
  localparam logic [2:0] PACKET_STARTED = 3'd3;
  localparam logic [2:0] PACKET_EVICTED = 3'd4;

  function automatic logic [5:0] queue_of(input logic side);
    queue_of = side ? QUEUE_B : QUEUE_A;
  endfunction

  function automatic logic [6:0] length_cells(input logic [LEN_W-1:0] length);
    length_cells = length[LEN_W-1:`SBM_CELL_SHIFT] + 7'(|length[`SBM_CELL_SHIFT-1:0]);
  endfunction

  function automatic logic [CELL_W-1:0] lowest(input logic [CELLS-1:0] set);
    lowest = '0;
    for (int slot = CELLS - 1; slot >= 0; slot--) begin
      if (set[slot]) lowest = CELL_W'(slot);
    end
  endfunction

  // one reset at the start
  logic init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @* begin
    if (init_reg)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ghost packets, under their first cell
  logic [            2:0] packet_state       [CELLS];
  logic                   packet_queue       [CELLS];
  logic [GHOST_SEQ_W-1:0] packet_seq         [CELLS];
  logic [            2:0] packet_cells       [CELLS];

  // cells are handed out in increasing order and not reused within the bound
  logic [       CELL_W:0] next_cell;
  logic [      CELLS-1:0] cell_used;
  logic [     CELL_W-1:0] cell_owner         [CELLS];
  logic [      CELLS-1:0] cell_returned;

  // packets being appended
  logic [      PIPES-1:0] pipe_sending;
  logic [     CELL_W-1:0] pipe_first         [PIPES];
  logic [            2:0] pipe_done          [PIPES];
  logic [            2:0] pipe_size          [PIPES];
  logic                   pipe_queue         [PIPES];

  // per queue; occupancy counts a commit a cycle after the ghost count
  logic [GHOST_SEQ_W-1:0] commit_count       [    2];
  logic [GHOST_SEQ_W-1:0] commit_seen_reg    [    2];
  logic [GHOST_SEQ_W-1:0] splice_count       [    2];
  logic [GHOST_SEQ_W-1:0] claim_seq_last     [    2];

  // the claim, and per lane its walk and the packet under eviction
  logic                   command_wait_reg;
  logic [            1:0] command_lane_reg;
  logic                   command_pick_reg;
  logic [      CELLS-1:0] command_mask_reg;
  logic [            6:0] command_beyond_reg;
  logic [GHOST_SEQ_W-1:0] command_seq_reg;
  logic [      LANES-1:0] walk_open_reg;
  logic                   walk_queue_reg     [LANES];
  logic [            4:0] named_left_reg     [LANES];
  logic [            6:0] beyond_left_reg    [LANES];
  logic [GHOST_SEQ_W-1:0] walk_seq_reg       [LANES];
  logic [      LANES-1:0] runs_open_reg;
  logic [     CELL_W-1:0] runs_owner_reg     [LANES];
  logic [            6:0] runs_cells_reg     [LANES];
  logic                   read_wait_reg;

  // logical contents of the record ram, as queued for writing
  logic [      REC_W-1:0] shadow_record      [CELLS];
  logic [      CELLS-1:0] shadow_written;
  logic [    READERS-1:0] read_check_reg;
  logic [    READERS-1:0] read_written_reg;
  logic [      REC_W-1:0] read_expected_reg  [READERS];

  logic [            3:0] lm_append_ready;

  // appends: each pipe sends whole packets of the next cells
  logic [      PIPES-1:0] beat_valid;
  logic [      PIPES-1:0] beat_two;
  logic [      PIPES-1:0] beat_last;
  logic [      PIPES-1:0] beat_side;
  logic [     CELL_W-1:0] beat_cell0         [PIPES];
  logic [     CELL_W-1:0] beat_cell1         [PIPES];
  logic [     CELL_W-1:0] beat_first         [PIPES];
  logic [            2:0] beat_size          [PIPES];
  logic [       CELL_W:0] beat_next;

  always @* begin
    beat_next = next_cell;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      logic [2:0] left;
      beat_size[pipe] = pipe_sending[pipe] ? pipe_size[pipe] : append_size[pipe*3+:3];
      beat_side[pipe] = pipe_sending[pipe] ? pipe_queue[pipe] : append_pick[pipe];
      left = beat_size[pipe] - (pipe_sending[pipe] ? pipe_done[pipe] : 3'd0);
      beat_two[pipe] = append_two[pipe] && left >= 3'd2;
      beat_last[pipe] = (left == (beat_two[pipe] ? 3'd2 : 3'd1));
      beat_cell0[pipe] = beat_next[CELL_W-1:0];
      beat_cell1[pipe] = beat_next[CELL_W-1:0] + 1'b1;
      beat_first[pipe] = pipe_sending[pipe] ? pipe_first[pipe] : beat_cell0[pipe];
      beat_valid[pipe] = append_valid[pipe] && !init_reg && lm_append_ready[pipe] &&
          (beat_next + (beat_two[pipe] ? 2 : 1) <= CELLS);
      if (beat_valid[pipe]) beat_next = beat_next + (beat_two[pipe] ? 2 : 1);
      if (append_valid[pipe] && !pipe_sending[pipe]) begin
        assume (append_size[pipe*3+:3] != 3'd0 && append_size[pipe*3+:3] <= 3'(MAX_PACKET_CELLS));
      end
    end
  end

  // unit ports
  logic [         63:0] lm_head_valid;
  logic [     64*7-1:0] lm_head_cells;
  logic [64*CELL_W-1:0] lm_head_first_cell;
  logic [    64*14-1:0] lm_head_length;
  logic [     64*2-1:0] lm_head_first_count;
  logic [64*CELL_W-1:0] lm_head_second_cell;
  logic [64*CELL_W-1:0] lm_head_last_cell;
  logic [     64*2-1:0] lm_head_last_count;
  logic [         63:0] po_queue_busy;
  logic [          7:0] lm_read_ready;
  logic [          7:0] lm_read_valid;
  logic [  8*RUN_W-1:0] lm_read_data;
  logic [          3:0] po_walk_valid;
  logic [          3:0] lm_walk_ready;
  logic [          3:0] lm_walk_done;
  logic [          3:0] lm_evict_run_valid;
  logic [ 4*FREE_W-1:0] lm_evict_run;
  logic [          3:0] lm_evict_packet_valid;
  logic [ 4*CELL_W-1:0] lm_evict_packet_cell;
  logic [         27:0] lm_evict_packet_cells;
  logic [          3:0] tr_append_valid;
  logic [          7:0] tr_append_count;
  logic [ 4*CELL_W-1:0] tr_append_cell0;
  logic [ 4*CELL_W-1:0] tr_append_cell1;
  logic [          3:0] tr_append_last;
  logic [         23:0] tr_append_queue;
  logic [         55:0] tr_append_length;
  wire                  read_valid = read_request || read_wait_reg;

  always @* begin
    tr_append_valid  = '0;
    tr_append_count  = '0;
    tr_append_cell0  = '0;
    tr_append_cell1  = '0;
    tr_append_last   = '0;
    tr_append_queue  = '0;
    tr_append_length = '0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      tr_append_valid[pipe] = beat_valid[pipe];
      tr_append_count[pipe*2+:2] = beat_two[pipe] ? 2'd2 : 2'd1;
      tr_append_cell0[pipe*CELL_W+:CELL_W] = beat_cell0[pipe];
      tr_append_cell1[pipe*CELL_W+:CELL_W] = beat_cell1[pipe];
      tr_append_last[pipe] = beat_last[pipe];
      tr_append_queue[pipe*6+:6] = queue_of(beat_side[pipe]);
      tr_append_length[pipe*LEN_W+:LEN_W] = {beat_size[pipe], 7'd0};
    end
  end

  // One command a cycle, on a free lane and a queue that no lane walks. A
  // queue is busy from the cycle after its command to the unlink, as the
  // push-out engine holds it. The walkers take commands independently, so
  // commands of one cycle on two lanes meet nowhere that staggered ones do not.
  wire  [CELL_W-1:0] command_first;
  logic [       4:0] walk_named;
  logic [       1:0] side_open;
  logic [      63:0] queue_busy;

  always @* begin
    side_open  = '0;
    queue_busy = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (walk_open_reg[lane]) begin
        side_open[walk_queue_reg[lane]] = 1'b1;
        queue_busy[queue_of(walk_queue_reg[lane])] = 1'b1;
      end
    end
  end

  wire command_valid = !init_reg && walk_request && !walk_open_reg[walk_lane] &&
      !side_open[walk_pick];

  assign po_walk_valid = command_valid ? (4'd1 << walk_lane) : 4'd0;
  assign po_queue_busy = queue_busy;

  logic [64*16-1:0] occ_commit_seq;

  always @* begin
    occ_commit_seq = '0;
    occ_commit_seq[QUEUE_A*16+:16] = 16'(commit_seen_reg[0]);
    occ_commit_seq[QUEUE_B*16+:16] = 16'(commit_seen_reg[1]);
  end

  // record write queues of four, the least that holds one splice and one unlink
  sbm_link_mem #(
      .NUM_CELLS  (NUM_CELLS),
      .WRITE_DEPTH(4),
      .SPLICES    (SPLICES)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lm_append_ready      (lm_append_ready),
      .tr_append_valid      (tr_append_valid),
      .tr_append_count      (tr_append_count),
      .tr_append_cell0      (tr_append_cell0),
      .tr_append_cell1      (tr_append_cell1),
      .tr_append_last       (tr_append_last),
      .tr_append_queue      (tr_append_queue),
      .tr_append_length     (tr_append_length),
      .lm_head_valid        (lm_head_valid),
      .lm_head_cells        (lm_head_cells),
      .lm_head_first_cell   (lm_head_first_cell),
      .lm_head_length       (lm_head_length),
      .lm_head_first_count  (lm_head_first_count),
      .lm_head_second_cell  (lm_head_second_cell),
      .lm_head_last_cell    (lm_head_last_cell),
      .lm_head_last_count   (lm_head_last_count),
      .occ_start_valid      ({6'd0, start_request}),
      .occ_start_queue      ({36'd0, QUEUE_B, QUEUE_A}),
      .po_queue_busy        (po_queue_busy),
      .dq_read_valid        ({7'd0, read_valid}),
      .dq_read_addr         ({(8 * CELL_W) {1'b0}}),
      .lm_read_ready        (lm_read_ready),
      .lm_read_valid        (lm_read_valid),
      .lm_read_data         (lm_read_data),
      .po_walk_valid        (po_walk_valid),
      .lm_walk_ready        (lm_walk_ready),
      .po_walk_queue        ({4{queue_of(walk_pick)}}),
      .po_walk_named        ({4{walk_named}}),
      .po_walk_beyond       ({4{walk_beyond}}),
      .po_walk_first        ({4{command_first}}),
      .po_walk_seq          ({4{11'd0, walk_seq}}),
      .occ_commit_seq       (occ_commit_seq),
      .lm_walk_done         (lm_walk_done),
      .lm_evict_run_valid   (lm_evict_run_valid),
      .po_evict_run_ready   (run_ready),
      .lm_evict_run         (lm_evict_run),
      .lm_evict_packet_valid(lm_evict_packet_valid),
      .lm_evict_packet_cell (lm_evict_packet_cell),
      .lm_evict_packet_cells(lm_evict_packet_cells)
  );

  // internal state of the unit
  wire [ SPLICES-1:0] splice = dut.splice;
  wire [SPLICES*6-1:0] splice_queue = dut.splice_queue;
  wire [SPLICES*CELL_W-1:0] splice_cell = dut.splice_first_cell;
  wire [        63:0] present = dut.u_queues.present_reg;
  wire [        63:0] pending = dut.u_queues.pending_reg;
  wire [        63:0] detach_apply = dut.u_queues.detach_apply;
  wire [   LANES-1:0] unlink = dut.u_queues.unlink;
  wire [ LANES*6-1:0] unlink_queue = dut.u_queues.walk_queue;
  wire [  PUSHES-1:0] record_push = dut.u_queues.push;
  wire [PUSHES*CELL_W-1:0] push_cell = dut.u_queues.push_cell;
  wire [ PUSHES*REC_W-1:0] push_record = dut.u_queues.push_record;
  // record reads: the walkers', and the head advances of both queues
  wire [READERS-1:0] record_read = {
    dut.u_queues.detach_grant[QUEUE_B],
    dut.u_queues.detach_grant[QUEUE_A],
    dut.u_queues.walk_read_grant
  };
  wire [  CELL_W-1:0] record_read_addr                                  [READERS];
  wire [   REC_W-1:0] record_read_data                                  [READERS];
  wire [64*CELL_W-1:0] detach_addr = dut.u_queues.detach_addr;
  wire [64*REC_W-1:0] detach_record = dut.u_queues.detach_head_record;
  wire [LANES*CELL_W-1:0] walk_read_addr = dut.u_queues.walk_read_addr;
  wire [LANES*REC_W-1:0] walk_read_data = dut.u_queues.record_read_data;

  // successor reads and the write queues of the record banks
  localparam int RECORD_BANKS = 1 << `SBM_LINK_BANK_W(CELL_W);
  localparam int RECORD_COUNT_W = 3;
  wire [LANES-1:0] succ_granted = dut.walk_record_grant & dut.walk_succ_read;
  wire [RECORD_BANKS*RECORD_COUNT_W-1:0] record_count = dut.u_queues.u_records.bank_count;
  wire [RECORD_BANKS*RECORD_COUNT_W-1:0] record_push_count = dut.u_queues.u_records.bank_push_count;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_walk_read
    assign record_read_addr[lane] = walk_read_addr[lane*CELL_W+:CELL_W];
    assign record_read_data[lane] = walk_read_data[lane*REC_W+:REC_W];
  end
  assign record_read_addr[LANES]   = detach_addr[QUEUE_A*CELL_W+:CELL_W];
  assign record_read_addr[LANES+1] = detach_addr[QUEUE_B*CELL_W+:CELL_W];
  assign record_read_data[LANES]   = detach_record[QUEUE_A*REC_W+:REC_W];
  assign record_read_data[LANES+1] = detach_record[QUEUE_B*REC_W+:REC_W];
  wire [  CELL_W-1:0] head_cell                                         [2];
  wire [   REC_W-1:0] head_record                                       [2];
  wire [  CELL_W-1:0] tail_cell                                         [2];
  wire [   REC_W-1:0] tail_record                                       [2];
  wire [   SEQ_W-1:0] splice_seq                                        [2];

  wire [64*REC_W-1:0] head_records = dut.u_queues.head_record_reg;
  wire [64*REC_W-1:0] tail_records = dut.u_queues.tail_record_reg;

  assign head_cell[0]   = dut.u_queues.head_cell_reg[QUEUE_A];
  assign head_cell[1]   = dut.u_queues.head_cell_reg[QUEUE_B];
  assign head_record[0] = head_records[QUEUE_A*REC_W+:REC_W];
  assign head_record[1] = head_records[QUEUE_B*REC_W+:REC_W];
  assign tail_cell[0]   = dut.u_queues.tail_cell_reg[QUEUE_A];
  assign tail_cell[1]   = dut.u_queues.tail_cell_reg[QUEUE_B];
  assign tail_record[0] = tail_records[QUEUE_A*REC_W+:REC_W];
  assign tail_record[1] = tail_records[QUEUE_B*REC_W+:REC_W];
  assign splice_seq[0]  = dut.u_queues.splice_seq_reg[QUEUE_A];
  assign splice_seq[1]  = dut.u_queues.splice_seq_reg[QUEUE_B];

  // This cycle's chains, by commit number: per slot the packets of its queue
  // spliced before it and its neighbours in the chain. The properties check
  // that the numbers run on from the splice count and follow the tickets.
  wire  [SPLICES*8-1:0] splice_ticket = dut.splice_ticket;
  logic [  SPLICES-1:0] splice_side;
  logic [GHOST_SEQ_W-1:0] splice_rank[SPLICES];
  logic [  SPLICES-1:0] chain_has_prev;
  logic [  SPLICES-1:0] chain_has_next;
  logic [   CELL_W-1:0] chain_prev[SPLICES];
  logic [   CELL_W-1:0] chain_next[SPLICES];

  always @* begin
    for (int slot = 0; slot < SPLICES; slot++) begin
      splice_side[slot] = (splice_queue[slot*6+:6] == QUEUE_B);
    end
    for (int slot = 0; slot < SPLICES; slot++) begin
      logic [GHOST_SEQ_W-1:0] seq;
      seq = packet_seq[splice_cell[slot*CELL_W+:CELL_W]];
      splice_rank[slot] = '0;
      chain_has_prev[slot] = 1'b0;
      chain_has_next[slot] = 1'b0;
      chain_prev[slot] = '0;
      chain_next[slot] = '0;
      for (int other = 0; other < SPLICES; other++) begin
        logic [GHOST_SEQ_W-1:0] other_seq;
        other_seq = packet_seq[splice_cell[other*CELL_W+:CELL_W]];
        if (other != slot && splice[slot] && splice[other] &&
            splice_queue[other*6+:6] == splice_queue[slot*6+:6]) begin
          if (other_seq < seq) splice_rank[slot] = splice_rank[slot] + 1'b1;
          if (other_seq + 1'b1 == seq) begin
            chain_has_prev[slot] = 1'b1;
            chain_prev[slot] = splice_cell[other*CELL_W+:CELL_W];
          end
          if (seq + 1'b1 == other_seq) begin
            chain_has_next[slot] = 1'b1;
            chain_next[slot] = splice_cell[other*CELL_W+:CELL_W];
          end
        end
      end
    end
  end

  // the record queued in this cycle under each slot's packet, the last push
  // winning as in the write queues
  logic [  SPLICES-1:0] chain_pushed;
  logic [    REC_W-1:0] chain_record[SPLICES];

  always @* begin
    for (int slot = 0; slot < SPLICES; slot++) begin
      chain_pushed[slot] = 1'b0;
      chain_record[slot] = '0;
      for (int entry = 0; entry < PUSHES; entry++) begin
        if (record_push[entry] &&
            push_cell[entry*CELL_W+:CELL_W] == splice_cell[slot*CELL_W+:CELL_W]) begin
          chain_pushed[slot] = 1'b1;
          chain_record[slot] = push_record[entry*REC_W+:REC_W];
        end
      end
    end
  end

  // the chains of the cycle before, checked against the registers they left
  logic [  SPLICES-1:0] chain_valid_reg;
  logic [  SPLICES-1:0] chain_side_reg;
  logic [   CELL_W-1:0] chain_cell_reg[SPLICES];
  logic [  SPLICES-1:0] chain_has_prev_reg;
  logic [   CELL_W-1:0] chain_prev_reg[SPLICES];
  logic [  SPLICES-1:0] chain_has_next_reg;
  logic [   CELL_W-1:0] chain_next_reg[SPLICES];
  logic [  SPLICES-1:0] chain_pushed_reg;
  logic [    REC_W-1:0] chain_record_reg[SPLICES];
  logic [    SEQ_W-1:0] chain_seq_reg[2];
  logic [    SEQ_W-1:0] chain_count_reg[2];
  logic [          1:0] chain_listed_reg;

  // commit order: with one pipe, cells are handed out in the order packets
  // commit, so the order of first cells is the commit order
  logic [CELLS-1:0] older[CELLS];

  always @* begin
    for (int slot = 0; slot < CELLS; slot++) begin
      for (int other = 0; other < CELLS; other++) begin
        older[slot][other] = (PIPES == 1) ? (other < slot) : (packet_seq[other] < packet_seq[slot]);
      end
    end
  end

  // ghost queues: listed packets, oldest and newest, and neighbours
  logic [CELLS-1:0] listed[2];
  logic [CELLS-1:0] oldest[2];
  logic [CELLS-1:0] newest[2];
  logic [CELLS-1:0] below[CELLS];
  logic [CELLS-1:0] pred[CELLS];
  logic [CELLS-1:0] succ[CELLS];

  always @* begin
    for (int side = 0; side < 2; side++) begin
      for (int slot = 0; slot < CELLS; slot++) begin
        listed[side][slot] = (packet_state[slot] == PACKET_SPLICED) &&
            (packet_queue[slot] == side[0]);
      end
    end
    for (int slot = 0; slot < CELLS; slot++) begin
      for (int other = 0; other < CELLS; other++) begin
        below[slot][other] = (packet_state[other] == PACKET_SPLICED) &&
            (packet_queue[other] == packet_queue[slot]) && older[slot][other];
      end
    end
    for (int slot = 0; slot < CELLS; slot++) begin
      for (int other = 0; other < CELLS; other++) begin
        pred[slot][other] = below[slot][other] &&
            ((below[slot] & ~below[other]) == (CELLS'(1) << other));
        succ[slot][other] = below[other][slot] &&
            ((below[other] & ~below[slot]) == (CELLS'(1) << slot));
      end
    end
    for (int side = 0; side < 2; side++) begin
      for (int slot = 0; slot < CELLS; slot++) begin
        oldest[side][slot] = listed[side][slot] && (below[slot] == '0);
        newest[side][slot] = listed[side][slot] &&
            ((listed[side] & ~below[slot]) == (CELLS'(1) << slot));
      end
    end
  end

  // legal command: the k newest unstarted packets below S, as a mask, then
  // x cells of whole packets below them; a start of the same cycle goes first
  logic [CELLS-1:0] claimable;
  logic [CELLS-1:0] claim_newest;
  logic [CELLS-1:0] mask_closed;
  logic [      7:0] cells_below_named;

  always @* begin
    walk_named = '0;
    cells_below_named = '0;
    for (int slot = 0; slot < CELLS; slot++) begin
      claimable[slot] = (packet_state[slot] == PACKET_SENT ||
                         packet_state[slot] == PACKET_SPLICED) &&
          (packet_queue[slot] == walk_pick) && (packet_seq[slot] < walk_seq) &&
          !(start_request[walk_pick] &&
            lm_head_first_cell[queue_of(walk_pick)*CELL_W+:CELL_W] == CELL_W'(slot));
    end
    for (int slot = 0; slot < CELLS; slot++) begin
      logic [CELLS-1:0] newer;
      for (int other = 0; other < CELLS; other++) begin
        newer[other] = claimable[other] && older[other][slot];
      end
      claim_newest[slot] = claimable[slot] && (newer == '0);
      mask_closed[slot] = !walk_mask[slot] || ((newer & ~walk_mask) == '0);
      walk_named = walk_named + 5'(walk_mask[slot]);
      if (claimable[slot] && !walk_mask[slot])
        cells_below_named = cells_below_named + 8'(packet_cells[slot]);
    end
  end

  assign command_first = lowest(claim_newest);

  always @* begin
    if (init_reg) assume (!walk_request && start_request == '0);
`ifdef NO_WALKS
    assume (!walk_request);
`endif
    if (command_wait_reg) begin
      assume (walk_request && walk_lane == command_lane_reg && walk_pick == command_pick_reg);
      assume (walk_mask == command_mask_reg);
      assume (walk_beyond == command_beyond_reg && walk_seq == command_seq_reg);
    end
    if (command_valid) begin
      assume (walk_seq <= commit_count[walk_pick]);
      // the commit count that S samples never falls
      assume (walk_seq >= claim_seq_last[walk_pick]);
      assume (walk_mask != '0 || walk_beyond != '0);
      assume ((walk_mask & ~claimable) == '0);
      assume (mask_closed == '1);
      assume (8'(walk_beyond) <= cells_below_named);
    end
    for (int side = 0; side < 2; side++) begin
      if (start_request[side]) assume (lm_head_valid[queue_of(side[0])]);
    end
  end

  // the next packet of a queue's walk: the newest listed packet committed
  // before S of the lane that walks the queue
  logic [GHOST_SEQ_W-1:0] side_seq[2];
  logic [      CELLS-1:0] walk_candidate[2];
  logic [      CELLS-1:0] walk_expected[2];

  always @* begin
    side_seq[0] = '0;
    side_seq[1] = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (walk_open_reg[lane]) side_seq[walk_queue_reg[lane]] = walk_seq_reg[lane];
    end
    for (int side = 0; side < 2; side++) begin
      for (int slot = 0; slot < CELLS; slot++) begin
        walk_candidate[side][slot] = listed[side][slot] && (packet_seq[slot] < side_seq[side]);
      end
      for (int slot = 0; slot < CELLS; slot++) begin
        walk_expected[side][slot] = walk_candidate[side][slot] &&
            ((walk_candidate[side] & ~below[slot]) == (CELLS'(1) << slot));
      end
    end
  end

  // evicted runs and packets, per lane
  logic [ LANES-1:0] run_take;
  logic [CELL_W-1:0] run_first[LANES];
  logic [       1:0] run_extra[LANES];
  logic [CELL_W-1:0] run_owner[LANES];
  logic [ CELLS-1:0] run_cells[LANES];
  logic [ CELLS-1:0] returned_now;
  logic [CELL_W-1:0] evict_cell[LANES];
  logic [       6:0] evict_cells[LANES];
  logic [ LANES-1:0] evict_named;
  logic [       6:0] evict_cover[LANES];

  always @* begin
    returned_now = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      run_first[lane] = lm_evict_run[lane*FREE_W+:CELL_W];
      run_extra[lane] = lm_evict_run[lane*FREE_W+CELL_W+:2];
      run_take[lane] = lm_evict_run_valid[lane] && run_ready[lane];
      run_owner[lane] = runs_open_reg[lane] ? runs_owner_reg[lane] : cell_owner[run_first[lane]];
      run_cells[lane] = '0;
      for (int step = 0; step < 4; step++) begin
        if (step <= run_extra[lane])
          run_cells[lane] = run_cells[lane] | (CELLS'(1) << (run_first[lane] + CELL_W'(step)));
      end
      if (run_take[lane]) returned_now = returned_now | run_cells[lane];
      evict_cell[lane] = lm_evict_packet_cell[lane*CELL_W+:CELL_W];
      evict_cells[lane] = 7'(packet_cells[evict_cell[lane]]);
      evict_named[lane] = (named_left_reg[lane] != '0);
      evict_cover[lane] = (evict_cells[lane] < beyond_left_reg[lane]) ? evict_cells[lane] :
          beyond_left_reg[lane];
    end
  end

  // ghost updates
  always @(posedge clk) begin
    logic [GHOST_SEQ_W-1:0] commits[2];
    logic [GHOST_SEQ_W-1:0] spliced[2];
    if (!rst_n) begin
      for (int slot = 0; slot < CELLS; slot++) begin
        packet_state[slot] <= PACKET_NONE;
      end
      next_cell <= '0;
      cell_used <= '0;
      cell_returned <= '0;
      shadow_written <= '0;
      pipe_sending <= '0;
      for (int side = 0; side < 2; side++) begin
        commit_count[side] <= '0;
        commit_seen_reg[side] <= '0;
        splice_count[side] <= '0;
        claim_seq_last[side] <= '0;
      end
      command_wait_reg <= 1'b0;
      walk_open_reg <= '0;
      runs_open_reg <= '0;
      read_wait_reg <= 1'b0;
      read_check_reg <= '0;
      chain_valid_reg <= '0;
      chain_seq_reg[0] <= '0;
      chain_seq_reg[1] <= '0;
      chain_count_reg[0] <= '0;
      chain_count_reg[1] <= '0;
    end else begin
      next_cell <= beat_next;

      // appends, and commits in pipe order
      commits[0] = commit_count[0];
      commits[1] = commit_count[1];
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        if (beat_valid[pipe]) begin
          cell_used[beat_cell0[pipe]]  <= 1'b1;
          cell_owner[beat_cell0[pipe]] <= beat_first[pipe];
          if (beat_two[pipe]) begin
            cell_used[beat_cell1[pipe]]  <= 1'b1;
            cell_owner[beat_cell1[pipe]] <= beat_first[pipe];
          end
          pipe_sending[pipe] <= !beat_last[pipe];
          pipe_first[pipe] <= beat_first[pipe];
          pipe_size[pipe] <= beat_size[pipe];
          pipe_queue[pipe] <= beat_side[pipe];
          pipe_done[pipe] <= (pipe_sending[pipe] ? pipe_done[pipe] : 3'd0) +
              (beat_two[pipe] ? 3'd2 : 3'd1);
          if (beat_last[pipe]) begin
            packet_state[beat_first[pipe]] <= PACKET_SENT;
            packet_queue[beat_first[pipe]] <= beat_side[pipe];
            packet_seq[beat_first[pipe]] <= commits[beat_side[pipe]];
            packet_cells[beat_first[pipe]] <= beat_size[pipe];
            shadow_written[beat_first[pipe]] <= 1'b0;
            commits[beat_side[pipe]] = commits[beat_side[pipe]] + 1'b1;
          end
        end
      end
      commit_count[0] <= commits[0];
      commit_count[1] <= commits[1];
      commit_seen_reg[0] <= commit_count[0];
      commit_seen_reg[1] <= commit_count[1];
      if (command_valid) claim_seq_last[walk_pick] <= walk_seq;

      // splices: the slots of one queue go in as a chain
      spliced[0] = splice_count[0];
      spliced[1] = splice_count[1];
      for (int slot = 0; slot < SPLICES; slot++) begin
        if (splice[slot]) begin
          packet_state[splice_cell[slot*CELL_W+:CELL_W]] <= PACKET_SPLICED;
          spliced[splice_side[slot]] = spliced[splice_side[slot]] + 1'b1;
        end
      end
      splice_count[0] <= spliced[0];
      splice_count[1] <= spliced[1];

      // what the chains leave in the queue registers and the record ram
      for (int side = 0; side < 2; side++) begin
        chain_seq_reg[side] <= splice_seq[side];
        chain_count_reg[side] <= SEQ_W'(spliced[side] - splice_count[side]);
        chain_listed_reg[side] <= (listed[side] != '0);
      end
      for (int slot = 0; slot < SPLICES; slot++) begin
        chain_valid_reg[slot] <= splice[slot];
        chain_side_reg[slot] <= splice_side[slot];
        chain_cell_reg[slot] <= splice_cell[slot*CELL_W+:CELL_W];
        chain_has_prev_reg[slot] <= chain_has_prev[slot];
        chain_prev_reg[slot] <= chain_prev[slot];
        chain_has_next_reg[slot] <= chain_has_next[slot];
        chain_next_reg[slot] <= chain_next[slot];
        chain_pushed_reg[slot] <= chain_pushed[slot];
        chain_record_reg[slot] <= chain_record[slot];
      end

      // starts
      for (int side = 0; side < 2; side++) begin
        if (start_request[side]) begin
          logic [CELL_W-1:0] head;
          head = lm_head_first_cell[queue_of(side[0])*CELL_W+:CELL_W];
          packet_state[head] <= PACKET_STARTED;
          for (int slot = 0; slot < CELLS; slot++) begin
            if (cell_used[slot] && cell_owner[slot] == head) begin
              cell_used[slot] <= 1'b0;
            end
          end
        end
      end

      // claims and walks
      command_wait_reg <= command_valid && !lm_walk_ready[walk_lane];
      command_lane_reg <= walk_lane;
      command_pick_reg <= walk_pick;
      command_mask_reg <= walk_mask;
      command_beyond_reg <= walk_beyond;
      command_seq_reg <= walk_seq;
      cell_returned <= cell_returned | returned_now;
      for (int lane = 0; lane < LANES; lane++) begin
        if (po_walk_valid[lane] && lm_walk_ready[lane]) begin
          walk_open_reg[lane] <= 1'b1;
          walk_queue_reg[lane] <= walk_pick;
          named_left_reg[lane] <= walk_named;
          beyond_left_reg[lane] <= walk_beyond;
          walk_seq_reg[lane] <= walk_seq;
        end

        if (run_take[lane]) begin
          runs_open_reg[lane]  <= 1'b1;
          runs_owner_reg[lane] <= run_owner[lane];
          runs_cells_reg[lane] <= (runs_open_reg[lane] ? runs_cells_reg[lane] : 7'd0) +
              7'(run_extra[lane]) + 7'd1;
        end

        if (lm_evict_packet_valid[lane]) begin
          runs_open_reg[lane] <= 1'b0;
          packet_state[evict_cell[lane]] <= PACKET_EVICTED;
          if (evict_named[lane]) named_left_reg[lane] <= named_left_reg[lane] - 1'b1;
          else beyond_left_reg[lane] <= beyond_left_reg[lane] - evict_cover[lane];
          for (int slot = 0; slot < CELLS; slot++) begin
            if (cell_used[slot] && cell_owner[slot] == evict_cell[lane]) begin
              cell_used[slot] <= 1'b0;
            end
          end
        end

        if (lm_walk_done[lane]) walk_open_reg[lane] <= 1'b0;
      end

      // a dequeue port's run read, held until taken
      read_wait_reg <= read_valid && !lm_read_ready[0];

      // record writes as queued, in queue order
      for (int slot = 0; slot < PUSHES; slot++) begin
        if (record_push[slot]) begin
          shadow_record[push_cell[slot*CELL_W+:CELL_W]]  <= push_record[slot*REC_W+:REC_W];
          shadow_written[push_cell[slot*CELL_W+:CELL_W]] <= 1'b1;
        end
      end
      for (int reader = 0; reader < READERS; reader++) begin
        read_check_reg[reader] <= record_read[reader];
        read_written_reg[reader] <= shadow_written[record_read_addr[reader]];
        read_expected_reg[reader] <= shadow_record[record_read_addr[reader]];
      end
    end
  end

  // the record of a listed packet: head and tail from registers, the rest
  // as written to the ram
  function automatic logic [REC_W-1:0] record_of(input logic side, input logic [CELL_W-1:0] slot);
    if (slot == head_cell[side]) record_of = head_record[side];
    else if (slot == tail_cell[side]) record_of = tail_record[side];
    else record_of = shadow_record[slot];
  endfunction

  // properties, checked in the cycle they are about
  always @* begin
    if (!init_reg && rst_n) begin
`ifdef CHECK_ORDER
      // splices in commit order, each packet once
      for (int slot = 0; slot < SPLICES; slot++) begin
        if (splice[slot]) begin
          assert (splice_queue[slot*6+:6] == QUEUE_A || splice_queue[slot*6+:6] == QUEUE_B);
          assert (packet_state[splice_cell[slot*CELL_W+:CELL_W]] == PACKET_SENT);
          assert (queue_of(packet_queue[splice_cell[slot*CELL_W+:CELL_W]]) ==
                  splice_queue[slot*6+:6]);
          // the packets of a queue spliced together are its next ones in
          // commit order, and the older ticket holds the older packet
          assert (packet_seq[splice_cell[slot*CELL_W+:CELL_W]] ==
                  splice_count[splice_side[slot]] + splice_rank[slot]);
          for (int other = 0; other < SPLICES; other++) begin
            logic [7:0] age;
            age = splice_ticket[other*8+:8] - splice_ticket[slot*8+:8];
            if (other != slot && splice[other] && splice_side[other] == splice_side[slot]) begin
              assert (age[7] == (packet_seq[splice_cell[other*CELL_W+:CELL_W]] <
                                 packet_seq[splice_cell[slot*CELL_W+:CELL_W]]));
            end
          end
        end
      end

      // a start takes the oldest listed packet
      for (int side = 0; side < 2; side++) begin
        if (start_request[side]) begin
          assert (oldest[side][lm_head_first_cell[queue_of(side[0])*CELL_W+:CELL_W]]);
          assert (lm_head_cells[queue_of(
              side[0]
          )*7+:7] == 7'(packet_cells[lm_head_first_cell[queue_of(
              side[0]
          )*CELL_W+:CELL_W]]));
        end
      end
`endif

`ifdef CHECK_WALK
      // runs, events and the unlink belong to the open walk of their lane
      for (int lane = 0; lane < LANES; lane++) begin
        if (lm_evict_run_valid[lane]) assert (walk_open_reg[lane]);
        if (run_take[lane]) begin
          assert ((run_cells[lane] & ~cell_used) == '0);
          assert ((run_cells[lane] & cell_returned) == '0);
          for (int slot = 0; slot < CELLS; slot++) begin
            if (run_cells[lane][slot]) assert (cell_owner[slot] == run_owner[lane]);
          end
          assert (packet_state[run_owner[lane]] == PACKET_SPLICED);
          assert (packet_queue[run_owner[lane]] == walk_queue_reg[lane]);
          assert (packet_seq[run_owner[lane]] < walk_seq_reg[lane]);
        end

        if (lm_evict_packet_valid[lane]) begin
          assert (walk_open_reg[lane]);
          // a started packet is never walked
          assert (packet_state[evict_cell[lane]] != PACKET_STARTED);
          // nor one committed at or after S
          assert (packet_seq[evict_cell[lane]] < walk_seq_reg[lane]);
          // the newest listed packet below S, whole
          assert (walk_expected[walk_queue_reg[lane]][evict_cell[lane]]);
          assert (lm_evict_packet_cells[lane*7+:7] == evict_cells[lane]);
          assert (runs_open_reg[lane] && runs_owner_reg[lane] == evict_cell[lane] &&
                  runs_cells_reg[lane] == evict_cells[lane]);
          // named packets first, then beyond packets while cells are uncovered
          if (!evict_named[lane]) assert (beyond_left_reg[lane] != '0);
        end

        if (lm_walk_done[lane]) begin
          assert (walk_open_reg[lane]);
          assert (named_left_reg[lane] == '0 && beyond_left_reg[lane] == '0);
          assert (unlink[lane] && unlink_queue[lane*6+:6] == queue_of(walk_queue_reg[lane]));
        end
      end

      // runs of two lanes never share a cell
      for (int lane = 0; lane < LANES; lane++) begin
        for (int other = lane + 1; other < LANES; other++) begin
          if (run_take[lane] && run_take[other]) assert ((run_cells[lane] & run_cells[other]) == '0);
        end
      end

      // unlinks on distinct queues, apart from the head advance of their queues
      assert (unlink == lm_walk_done);
      for (int lane = 0; lane < LANES; lane++) begin
        for (int other = lane + 1; other < LANES; other++) begin
          if (unlink[lane] && unlink[other])
            assert (unlink_queue[lane*6+:6] != unlink_queue[other*6+:6]);
        end
        if (unlink[lane]) begin
          assert (!pending[unlink_queue[lane*6+:6]]);
          assert (!(start_request[0] && unlink_queue[lane*6+:6] == QUEUE_A));
          assert (!(start_request[1] && unlink_queue[lane*6+:6] == QUEUE_B));
          assert (!detach_apply[unlink_queue[lane*6+:6]]);
        end
      end
`endif

`ifdef CHECK_ENDS
      // settled queues: head and tail name the oldest and newest listed packets
      for (int side = 0; side < 2; side++) begin
        if (!pending[queue_of(side[0])] && !side_open[side]) begin
          assert (present[queue_of(side[0])] == (listed[side] != '0));
          for (int slot = 0; slot < CELLS; slot++) begin
            if (oldest[side][slot]) assert (head_cell[side] == CELL_W'(slot));
            if (newest[side][slot]) assert (tail_cell[side] == CELL_W'(slot));
          end
          assert (splice_seq[side] == SEQ_W'(splice_count[side]));
        end
      end
`endif

`ifdef CHECK_LINKS
      // one successor read a cycle, never beside an unlink, and room for every write
      assert ((succ_granted & (succ_granted - 1'b1)) == '0);
      if (succ_granted != '0) assert (lm_walk_done == '0);
      for (int bank = 0; bank < RECORD_BANKS; bank++) begin
        assert (record_count[bank*RECORD_COUNT_W+:RECORD_COUNT_W] +
            record_push_count[bank*RECORD_COUNT_W+:RECORD_COUNT_W] <= 4);
      end

      // record reads return what was written
      for (int reader = 0; reader < READERS; reader++) begin
        if (read_check_reg[reader]) begin
          assert (read_written_reg[reader]);
          assert (record_read_data[reader] == read_expected_reg[reader]);
        end
      end

      // settled queues: every record links its neighbours
      for (int side = 0; side < 2; side++) begin
        if (!pending[queue_of(side[0])] && !side_open[side]) begin
          for (int slot = 0; slot < CELLS; slot++) begin
            if (listed[side][slot]) begin
              logic [REC_W-1:0] record;
              record = record_of(side[0], CELL_W'(slot));
              assert (record[SEQ_LSB+:SEQ_W] == SEQ_W'(packet_seq[slot]));
              assert (length_cells(record[LENGTH_LSB+:LEN_W]) == 7'(packet_cells[slot]));
              if (!oldest[side][slot]) assert (pred[slot][record[PREV_LSB+:CELL_W]]);
              if (!newest[side][slot]) assert (succ[slot][record[NEXT_LSB+:CELL_W]]);
            end
          end
        end
      end
`endif

`ifdef CHECK_CHAIN
      // the splice count rises by the packets spliced
      for (int side = 0; side < 2; side++) begin
        assert (splice_seq[side] == chain_seq_reg[side] + chain_count_reg[side]);
      end

      // The youngest packet of a chain is the tail. Every other one has its
      // record queued with the next packet, or is the lead on an empty queue
      // and has it in the head registers.
      for (int slot = 0; slot < SPLICES; slot++) begin
        if (chain_valid_reg[slot]) begin
          logic [CELL_W-1:0] first;
          logic [REC_W-1:0] record;
          logic side;
          side = chain_side_reg[slot];
          first = chain_cell_reg[slot];
          if (!chain_has_next_reg[slot]) begin
            assert (tail_cell[side] == first);
            assert (tail_record[side][SEQ_LSB+:SEQ_W] == SEQ_W'(packet_seq[first]));
            if (chain_has_prev_reg[slot])
              assert (tail_record[side][PREV_LSB+:CELL_W] == chain_prev_reg[slot]);
          end else begin
            if (head_cell[side] == first) begin
              record = head_record[side];
              assert (!chain_has_prev_reg[slot] && !chain_listed_reg[side]);
            end else begin
              record = chain_record_reg[slot];
              assert (chain_pushed_reg[slot]);
            end
            assert (record[NEXT_LSB+:CELL_W] == chain_next_reg[slot]);
            assert (record[SEQ_LSB+:SEQ_W] == SEQ_W'(packet_seq[first]));
            if (chain_has_prev_reg[slot])
              assert (record[PREV_LSB+:CELL_W] == chain_prev_reg[slot]);
          end
        end
      end
`endif

      // the ghost sequence numbers never wrap within the bound
      assert (commit_count[0] != '1 && commit_count[1] != '1);
    end
  end

`ifdef CHECK_COVER
  // meetings the bound must reach
  wire [LANES-1:0] newest_spliced = {
    dut.g_walk[3].u_walk.newest_spliced,
    dut.g_walk[2].u_walk.newest_spliced,
    dut.g_walk[1].u_walk.newest_spliced,
    dut.g_walk[0].u_walk.newest_spliced
  };
  wire [LANES-1:0] walk_waiting = {
    dut.g_walk[3].u_walk.state_reg == 4'd1 && dut.g_walk[3].u_walk.detach_busy,
    dut.g_walk[2].u_walk.state_reg == 4'd1 && dut.g_walk[2].u_walk.detach_busy,
    dut.g_walk[1].u_walk.state_reg == 4'd1 && dut.g_walk[1].u_walk.detach_busy,
    dut.g_walk[0].u_walk.state_reg == 4'd1 && dut.g_walk[0].u_walk.detach_busy
  };

  // two packets of one queue spliced in one cycle, after a listed tail or on an empty queue
  logic chain_after_tail;
  logic chain_on_empty;

  always @* begin
    chain_after_tail = 1'b0;
    chain_on_empty   = 1'b0;
    for (int slot = 0; slot < SPLICES; slot++) begin
      if (splice[slot] && chain_has_next[slot] && !chain_has_prev[slot]) begin
        if (listed[splice_side[slot]] != '0) chain_after_tail = 1'b1;
        else chain_on_empty = 1'b1;
      end
    end
  end

  wire [LANES-1:0] unlink_spliced = dut.u_queues.unlink_spliced;
  wire [LANES-1:0] succ_is_tail = {
    dut.u_queues.g_unlink[3].succ_is_tail,
    dut.u_queues.g_unlink[2].succ_is_tail,
    dut.u_queues.g_unlink[1].succ_is_tail,
    dut.u_queues.g_unlink[0].succ_is_tail
  };

  always @* begin
    if (!init_reg && rst_n) begin
      cover ((|splice) && (|unlink_spliced));
      cover (splice[0] && detach_apply[splice_queue[5:0]]);
      cover ((|splice) && (|detach_apply) && (|unlink));
      cover (|(unlink_spliced & succ_is_tail));
      cover ((unlink & (unlink - 1'b1)) != '0);
      for (int lane = 0; lane < LANES; lane++) begin
        cover (lm_evict_packet_valid[lane] && !evict_named[lane] &&
               evict_cells[lane] > beyond_left_reg[lane]);
      end
      cover (|newest_spliced);
      cover (command_valid && start_request[walk_pick]);
      cover (|walk_waiting);
      cover (command_valid && walk_mask == '0);
      // two walks at once, evicting in one cycle; unlinks that wait for one
      // another come later than the bound and are counted in simulation
      cover (lm_evict_packet_valid[0] && lm_evict_packet_valid[3]);
      cover (chain_after_tail);
      cover (chain_on_empty);
    end
  end
`endif

endmodule
