`include "sbm_defs.vh"

module sbm_link_queues #(
    parameter CELL_W = 16,
    parameter REC_W = 34 + 4 * CELL_W,
    parameter BANK_W = `SBM_LINK_BANK_W(CELL_W),
    parameter WRITE_DEPTH = 8,
    parameter SPLICES = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [`SBM_PORTS-1:0] occ_start_valid,
    input wire [`SBM_PORTS*`SBM_QUEUE_W-1:0] occ_start_queue,
    input wire [`SBM_QUEUES-1:0] po_queue_busy,

    input  wire [                 SPLICES-1:0] splice_valid,
    input  wire [         SPLICES*SPLICES-1:0] splice_older,
    output wire [                 SPLICES-1:0] splice,
    input  wire [    SPLICES*`SBM_QUEUE_W-1:0] splice_queue,
    input  wire [          SPLICES*CELL_W-1:0] splice_first_cell,
    input  wire [          SPLICES*CELL_W-1:0] splice_second_cell,
    input  wire [          SPLICES*CELL_W-1:0] splice_last_cell,
    input  wire [SPLICES*`SBM_RUN_COUNT_W-1:0] splice_first_count,
    input  wire [SPLICES*`SBM_RUN_COUNT_W-1:0] splice_last_count,
    input  wire [      SPLICES*`SBM_LEN_W-1:0] splice_length,

    input wire [       `SBM_PIPES-1:0] unlink,
    input wire [       `SBM_PIPES-1:0] unlink_pred_valid,
    input wire [`SBM_PIPES*CELL_W-1:0] unlink_pred_cell,
    input wire [ `SBM_PIPES*REC_W-1:0] unlink_pred_record,
    input wire [       `SBM_PIPES-1:0] unlink_succ_valid,
    input wire [`SBM_PIPES*CELL_W-1:0] unlink_succ_cell,
    input wire [ `SBM_PIPES*REC_W-1:0] unlink_succ_record,

    input  wire [`SBM_PIPES*`SBM_QUEUE_W-1:0] walk_queue,
    input  wire [`SBM_PIPES*`SBM_QUEUE_W-1:0] walk_queue_next,
    output wire [             `SBM_PIPES-1:0] walk_present,
    output wire [      `SBM_PIPES*CELL_W-1:0] walk_head_cell,
    output wire [       `SBM_PIPES*REC_W-1:0] walk_head_record,
    output wire [      `SBM_PIPES*CELL_W-1:0] walk_tail_cell,
    output wire [       `SBM_PIPES*REC_W-1:0] walk_tail_record,
    output wire [  `SBM_PIPES*`SBM_SEQ_W-1:0] walk_splice_seq,
    output wire [             `SBM_PIPES-1:0] walk_detach_busy,
    input  wire [             `SBM_PIPES-1:0] walk_tail_evicted,

    output wire [             SPLICES-1:0] snoop_valid,
    output wire [SPLICES*`SBM_QUEUE_W-1:0] snoop_queue,
    output wire [      SPLICES*CELL_W-1:0] snoop_old_tail,
    output wire [      SPLICES*CELL_W-1:0] snoop_cell,

    input  wire [       `SBM_PIPES-1:0] walk_read_request,
    input  wire [`SBM_PIPES*CELL_W-1:0] walk_read_addr,
    output wire [       `SBM_PIPES-1:0] walk_read_grant,
    output wire [ `SBM_PIPES*REC_W-1:0] record_read_data,
    output wire                         record_room,

    output wire [                 `SBM_QUEUES-1:0] lm_head_valid,
    output wire [`SBM_QUEUES*`SBM_PKT_CELLS_W-1:0] lm_head_cells,
    output wire [          `SBM_QUEUES*CELL_W-1:0] lm_head_first_cell,
    output wire [      `SBM_QUEUES*`SBM_LEN_W-1:0] lm_head_length,
    output wire [`SBM_QUEUES*`SBM_RUN_COUNT_W-1:0] lm_head_first_count,
    output wire [          `SBM_QUEUES*CELL_W-1:0] lm_head_second_cell,
    output wire [          `SBM_QUEUES*CELL_W-1:0] lm_head_last_cell,
    output wire [`SBM_QUEUES*`SBM_RUN_COUNT_W-1:0] lm_head_last_count
);

  localparam PORTS = `SBM_PORTS;
  localparam LANES = `SBM_PIPES;
  localparam QUEUES = `SBM_QUEUES;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam LEN_W = `SBM_LEN_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam COUNT_W = `SBM_RUN_COUNT_W;
  localparam SEQ_W = `SBM_SEQ_W;

  // packet record fields
  localparam LENGTH_LSB = 0;
  localparam LAST_COUNT_LSB = LENGTH_LSB + LEN_W;
  localparam FIRST_COUNT_LSB = LAST_COUNT_LSB + COUNT_W;
  localparam LAST_LSB = FIRST_COUNT_LSB + COUNT_W;
  localparam SECOND_LSB = LAST_LSB + CELL_W;
  localparam NEXT_LSB = SECOND_LSB + CELL_W;
  localparam PREV_LSB = NEXT_LSB + CELL_W;
  localparam SEQ_LSB = PREV_LSB + CELL_W;

  localparam BANKS = 1 << BANK_W;

  integer i;

  function [REC_W-1:0] set_next;
    input [REC_W-1:0] record;
    input [CELL_W-1:0] address;
    begin
      set_next = record;
      set_next[NEXT_LSB+:CELL_W] = address;
    end
  endfunction

  function [REC_W-1:0] set_prev;
    input [REC_W-1:0] record;
    input [CELL_W-1:0] address;
    begin
      set_prev = record;
      set_prev[PREV_LSB+:CELL_W] = address;
    end
  endfunction

  // A started head's cells can be freed and reused by a new tail of the same
  // queue before the head advances, so the commit numbers must match. A head
  // that is never started shares its commit number with every 65,536th packet
  // behind it, so the cells must match as well.
  function one_packet;
    input [CELL_W-1:0] head_cell;
    input [SEQ_W-1:0] head_seq;
    input [CELL_W-1:0] tail_cell;
    input [SEQ_W-1:0] tail_seq;
    begin
      one_packet = (head_seq == tail_seq) && (head_cell == tail_cell);
    end
  endfunction

  function [CELLS_W-1:0] length_cells;
    input [LEN_W-1:0] length;
    begin
      length_cells = length[LEN_W-1:`SBM_CELL_SHIFT] +
          {{(CELLS_W - 1) {1'b0}}, |length[`SBM_CELL_SHIFT-1:0]};
    end
  endfunction

  // per-queue state
  reg [QUEUES-1:0] present_reg;
  reg [QUEUES-1:0] pending_reg;
  reg [CELL_W-1:0] head_cell_reg[0:QUEUES-1];
  reg [QUEUES*REC_W-1:0] head_record_reg;
  reg [CELL_W-1:0] tail_cell_reg[0:QUEUES-1];
  reg [QUEUES*REC_W-1:0] tail_record_reg;
  reg [SEQ_W-1:0] splice_seq_reg[0:QUEUES-1];

  // record of the packet after the head, read ahead of the start
  reg [QUEUES-1:0] detach_wait_reg;
  reg [CELL_W-1:0] detach_next_reg[0:QUEUES-1];
  reg [BANK_W-1:0] detach_bank_reg[0:QUEUES-1];
  reg [QUEUES-1:0] ahead_valid_reg;
  reg [QUEUES*REC_W-1:0] ahead_record_reg;

  wire [QUEUES-1:0] detach_request;
  wire [QUEUES*CELL_W-1:0] detach_addr;
  wire [QUEUES-1:0] detach_grant;
  wire [BANKS*REC_W-1:0] bank_read_data;

  // head advance, on every queue with a start applied
  wire [QUEUES-1:0] detach_apply;
  wire [QUEUES-1:0] detach_present;
  wire [QUEUES*CELL_W-1:0] detach_head_cell;
  wire [QUEUES*REC_W-1:0] detach_head_record;
  wire [QUEUES*REC_W-1:0] detach_read_record;
  wire [QUEUES-1:0] keep_read = pending_reg | ~po_queue_busy;

  genvar q;
  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_detach
      // only the link and commit number of the head are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [REC_W-1:0] head_record = head_record_reg[q*REC_W+:REC_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [REC_W-1:0] tail_record = tail_record_reg[q*REC_W+:REC_W];
      wire [CELL_W-1:0] next = head_record[NEXT_LSB+:CELL_W];
      wire [REC_W-1:0] read_record = bank_read_data[detach_bank_reg[q]*REC_W+:REC_W];

      wire single = one_packet(
          head_cell_reg[q],
          head_record[SEQ_LSB+:SEQ_W],
          tail_cell_reg[q],
          tail_record[SEQ_LSB+:SEQ_W]
      );
      wire to_tail = !single && (next == tail_cell_reg[q]);
      wire fetched = ahead_valid_reg[q] || detach_wait_reg[q];

      // The next record is read as soon as the head settles, so a start on
      // a long queue finds it at hand. A walk may rewrite it, so none is read
      // ahead while the queue is walked. A walk waits for a pending start,
      // so the read for that start goes ahead under it.
      assign detach_request[q] = present_reg[q] && !single && !to_tail && !fetched && keep_read[q];
      assign detach_addr[q*CELL_W+:CELL_W] = next;
      assign detach_apply[q] = pending_reg[q] && (single || to_tail || fetched);
      assign detach_present[q] = fetched || !single;
      assign detach_head_cell[q*CELL_W+:CELL_W] = fetched ? detach_next_reg[q] : tail_cell_reg[q];
      assign detach_head_record[q*REC_W+:REC_W] = ahead_valid_reg[q] ?
          ahead_record_reg[q*REC_W+:REC_W] : detach_wait_reg[q] ? read_record : tail_record;
      assign detach_read_record[q*REC_W+:REC_W] = read_record;
    end
  endgenerate

  // unlinks of evicted spans, each on the queue of its walker, where head
  // advance never runs
  wire [       LANES-1:0] unlink_present;
  wire [LANES*CELL_W-1:0] unlink_new_head;
  wire [ LANES*REC_W-1:0] unlink_new_head_record;
  wire [LANES*CELL_W-1:0] unlink_new_tail;
  wire [ LANES*REC_W-1:0] unlink_new_tail_record;
  wire [       LANES-1:0] write_pred;
  wire [       LANES-1:0] write_succ;
  wire [ LANES*REC_W-1:0] pred_record;
  wire [ LANES*REC_W-1:0] succ_record;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_unlink
      wire [CELL_W-1:0] head = walk_head_cell[lane*CELL_W+:CELL_W];
      wire [REC_W-1:0] head_record = walk_head_record[lane*REC_W+:REC_W];
      wire [CELL_W-1:0] tail = walk_tail_cell[lane*CELL_W+:CELL_W];
      wire [REC_W-1:0] tail_record = walk_tail_record[lane*REC_W+:REC_W];
      wire pred_valid = unlink_pred_valid[lane];
      wire [CELL_W-1:0] pred_cell = unlink_pred_cell[lane*CELL_W+:CELL_W];
      wire succ_valid = unlink_succ_valid[lane];
      wire [CELL_W-1:0] succ_cell = unlink_succ_cell[lane*CELL_W+:CELL_W];

      // no start is pending on a walked queue, so its head and tail are live packets
      wire pred_is_head = pred_valid && (pred_cell == head);
      wire succ_is_tail = succ_valid && (succ_cell == tail);
      wire [REC_W-1:0] pred_linked = set_next(
          pred_is_head ? head_record : unlink_pred_record[lane*REC_W+:REC_W], succ_cell
      );
      wire [REC_W-1:0] succ_linked = set_prev(
          succ_is_tail ? tail_record : unlink_succ_record[lane*REC_W+:REC_W], pred_cell
      );

      reg [CELL_W-1:0] new_head;
      reg [REC_W-1:0] new_head_record;
      reg [CELL_W-1:0] new_tail;
      reg [REC_W-1:0] new_tail_record;

      always @* begin
        new_head        = head;
        new_head_record = head_record;
        new_tail        = tail;
        new_tail_record = tail_record;
        if (!pred_valid) begin
          new_head        = succ_cell;
          new_head_record = succ_linked;
        end else if (pred_is_head) begin
          new_head_record = pred_linked;
        end
        if (!succ_valid) begin
          new_tail        = pred_cell;
          new_tail_record = pred_linked;
        end else if (succ_is_tail) begin
          new_tail_record = succ_linked;
        end
      end

      assign unlink_present[lane] = pred_valid || succ_valid;
      assign unlink_new_head[lane*CELL_W+:CELL_W] = new_head;
      assign unlink_new_head_record[lane*REC_W+:REC_W] = new_head_record;
      assign unlink_new_tail[lane*CELL_W+:CELL_W] = new_tail;
      assign unlink_new_tail_record[lane*REC_W+:REC_W] = new_tail_record;
      assign write_pred[lane] = unlink[lane] && pred_valid && !pred_is_head && succ_valid;
      assign write_succ[lane] = unlink[lane] && succ_valid && !succ_is_tail && pred_valid;
      assign pred_record[lane*REC_W+:REC_W] = pred_linked;
      assign succ_record[lane*REC_W+:REC_W] = succ_linked;
    end
  endgenerate

  // queue registers left by the unlinks, at most one lane a queue
  reg [QUEUES-1:0] unlink_hit;
  reg [QUEUES-1:0] unlink_hit_present;
  reg [CELL_W-1:0] unlink_hit_head[0:QUEUES-1];
  reg [QUEUES*REC_W-1:0] unlink_hit_head_record;
  reg [CELL_W-1:0] unlink_hit_tail[0:QUEUES-1];
  reg [QUEUES*REC_W-1:0] unlink_hit_tail_record;

  always @* begin : unlink_by_queue
    integer queue;
    integer index;
    reg select;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      unlink_hit[queue] = 1'b0;
      unlink_hit_present[queue] = 1'b0;
      unlink_hit_head[queue] = {CELL_W{1'b0}};
      unlink_hit_head_record[queue*REC_W+:REC_W] = {REC_W{1'b0}};
      unlink_hit_tail[queue] = {CELL_W{1'b0}};
      unlink_hit_tail_record[queue*REC_W+:REC_W] = {REC_W{1'b0}};
      for (index = 0; index < LANES; index = index + 1) begin
        select = unlink[index] && (walk_queue[index*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0]);
        unlink_hit[queue] = unlink_hit[queue] | select;
        unlink_hit_present[queue] = unlink_hit_present[queue] | (unlink_present[index] & select);
        unlink_hit_head[queue] = unlink_hit_head[queue] |
            (unlink_new_head[index*CELL_W+:CELL_W] & {CELL_W{select}});
        unlink_hit_head_record[queue*REC_W+:REC_W] = unlink_hit_head_record[queue*REC_W+:REC_W] |
            (unlink_new_head_record[index*REC_W+:REC_W] & {REC_W{select}});
        unlink_hit_tail[queue] = unlink_hit_tail[queue] |
            (unlink_new_tail[index*CELL_W+:CELL_W] & {CELL_W{select}});
        unlink_hit_tail_record[queue*REC_W+:REC_W] = unlink_hit_tail_record[queue*REC_W+:REC_W] |
            (unlink_new_tail_record[index*REC_W+:REC_W] & {REC_W{select}});
      end
    end
  end

  // Splices of one cycle follow this cycle's head advance and unlink on their
  // queues. The slots of one queue form a chain in ticket order: the oldest,
  // the lead, follows the queue's tail, and each later slot follows the slot
  // before it. A slot queues at most one record, that of the packet it
  // follows, and a bank takes one of them a cycle. Where they share a bank the
  // oldest ticket goes first, and a slot also waits while any older slot of
  // its queue waits. A refilled slot is younger than every waiting one, so no
  // slot waits more than three cycles with room.
  localparam RANK_W = (SPLICES > 1) ? $clog2(SPLICES) : 1;

  wire [        SPLICES-1:0] splice_present;
  wire [        SPLICES-1:0] splice_lead;
  wire [ SPLICES*RANK_W-1:0] splice_rank;
  wire [        SPLICES-1:0] splice_follows_head;
  wire [ SPLICES*CELL_W-1:0] splice_head;
  wire [  SPLICES*REC_W-1:0] splice_head_record;
  wire [ SPLICES*CELL_W-1:0] splice_old_tail;
  wire [  SPLICES*REC_W-1:0] splice_old_record;
  wire [  SPLICES*REC_W-1:0] splice_record;
  wire [  SPLICES*SEQ_W-1:0] splice_seq;
  wire [        SPLICES-1:0] old_tail_push;
  wire [ SPLICES*BANK_W-1:0] old_tail_bank;
  wire [        SPLICES-1:0] bank_wait;
  wire [        SPLICES-1:0] splice_defer;
  wire [        SPLICES-1:0] write_old_tail;
  wire [  SPLICES*LANES-1:0] slot_unlinked;

  // the ticket order of the slots comes registered from their fills
  reg  [SPLICES*SPLICES-1:0] older;
  reg  [SPLICES*SPLICES-1:0] earlier;
  reg  [SPLICES*SPLICES-1:0] previous;

  always @* begin : chains
    integer slot_index;
    integer other;
    integer between;
    for (slot_index = 0; slot_index < SPLICES; slot_index = slot_index + 1) begin
      for (other = 0; other < SPLICES; other = other + 1) begin
        older[slot_index*SPLICES+other] = (other != slot_index) && splice_valid[other] &&
            splice_older[slot_index*SPLICES+other];
        earlier[slot_index*SPLICES+other] = older[slot_index*SPLICES+other] &&
            (splice_queue[other*QUEUE_W+:QUEUE_W] == splice_queue[slot_index*QUEUE_W+:QUEUE_W]);
      end
    end
    for (slot_index = 0; slot_index < SPLICES; slot_index = slot_index + 1) begin
      for (other = 0; other < SPLICES; other = other + 1) begin
        previous[slot_index*SPLICES+other] = earlier[slot_index*SPLICES+other];
        for (between = 0; between < SPLICES; between = between + 1) begin
          if (earlier[slot_index*SPLICES+between] && earlier[between*SPLICES+other]) begin
            previous[slot_index*SPLICES+other] = 1'b0;
          end
        end
      end
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < SPLICES; slot = slot + 1) begin : g_splice
      wire [QUEUE_W-1:0] queue = splice_queue[slot*QUEUE_W+:QUEUE_W];
      wire [ CELL_W-1:0] first_cell = splice_first_cell[slot*CELL_W+:CELL_W];
      wire [SPLICES-1:0] same_older = earlier[slot*SPLICES+:SPLICES];
      wire [SPLICES-1:0] previous_slot = previous[slot*SPLICES+:SPLICES];
      wire               chained = |same_older;
      reg  [  LANES-1:0] unlinked;
      reg  [  LANES-1:0] walked;

      always @* begin : lanes
        integer index;
        for (index = 0; index < LANES; index = index + 1) begin
          walked[index]   = (walk_queue[index*QUEUE_W+:QUEUE_W] == queue);
          unlinked[index] = unlink[index] && walked[index];
        end
      end

      wire from_unlink = |unlinked;
      wire from_detach = detach_apply[queue];

      // state left by the unlink on the spliced queue, from the one lane there
      reg spliced_present;
      reg [CELL_W-1:0] spliced_head;
      reg [REC_W-1:0] spliced_head_record;
      reg [CELL_W-1:0] spliced_tail;
      reg [REC_W-1:0] spliced_tail_record;

      always @* begin : unlinked_state
        integer index;
        spliced_present     = 1'b0;
        spliced_head        = {CELL_W{1'b0}};
        spliced_head_record = {REC_W{1'b0}};
        spliced_tail        = {CELL_W{1'b0}};
        spliced_tail_record = {REC_W{1'b0}};
        for (index = 0; index < LANES; index = index + 1) begin
          spliced_present = spliced_present | (unlink_present[index] & unlinked[index]);
          spliced_head = spliced_head |
              (unlink_new_head[index*CELL_W+:CELL_W] & {CELL_W{unlinked[index]}});
          spliced_head_record = spliced_head_record |
              (unlink_new_head_record[index*REC_W+:REC_W] & {REC_W{unlinked[index]}});
          spliced_tail = spliced_tail |
              (unlink_new_tail[index*CELL_W+:CELL_W] & {CELL_W{unlinked[index]}});
          spliced_tail_record = spliced_tail_record |
              (unlink_new_tail_record[index*REC_W+:REC_W] & {REC_W{unlinked[index]}});
        end
      end

      reg before_present;
      reg [CELL_W-1:0] before_head;
      reg [REC_W-1:0] before_head_record;
      reg [CELL_W-1:0] before_tail;
      reg [REC_W-1:0] before_tail_record;

      always @* begin
        if (from_unlink) begin
          before_present     = spliced_present;
          before_head        = spliced_head;
          before_head_record = spliced_head_record;
          before_tail        = spliced_tail;
          before_tail_record = spliced_tail_record;
        end else if (from_detach) begin
          before_present     = detach_present[queue];
          before_head        = detach_head_cell[queue*CELL_W+:CELL_W];
          before_head_record = detach_head_record[queue*REC_W+:REC_W];
          before_tail        = tail_cell_reg[queue];
          before_tail_record = tail_record_reg[queue*REC_W+:REC_W];
        end else begin
          before_present     = present_reg[queue];
          before_head        = head_cell_reg[queue];
          before_head_record = head_record_reg[queue*REC_W+:REC_W];
          before_tail        = tail_cell_reg[queue];
          before_tail_record = tail_record_reg[queue*REC_W+:REC_W];
        end
      end

      wire single = one_packet(
          before_head,
          before_head_record[SEQ_LSB+:SEQ_W],
          before_tail,
          before_tail_record[SEQ_LSB+:SEQ_W]
      );

      // the unlink of the same cycle leaves a live tail
      wire evicted = (|(walk_tail_evicted & walked)) && !from_unlink;

      // the packet this slot follows: the queue's tail, or the slot before it
      reg [RANK_W-1:0] rank;
      reg [CELL_W-1:0] previous_cell;
      reg [REC_W-1:0] previous_record;

      always @* begin : neighbours
        integer index;
        rank            = {RANK_W{1'b0}};
        previous_cell   = {CELL_W{1'b0}};
        previous_record = {REC_W{1'b0}};
        for (index = 0; index < SPLICES; index = index + 1) begin
          rank = rank + {{(RANK_W - 1) {1'b0}}, same_older[index]};
          previous_cell = previous_cell |
              (splice_first_cell[index*CELL_W+:CELL_W] & {CELL_W{previous_slot[index]}});
          previous_record = previous_record |
              (splice_record[index*REC_W+:REC_W] & {REC_W{previous_slot[index]}});
        end
      end

      // a lead on an empty queue is the head, whose record stays in the registers
      wire follows_head = chained && (rank == {{(RANK_W - 1) {1'b0}}, 1'b1}) && !before_present;
      wire [CELL_W-1:0] old_tail = chained ? previous_cell : before_tail;
      wire [REC_W-1:0] old_record = chained ? previous_record : before_tail_record;
      wire [REC_W-1:0] old_linked = set_next(old_record, first_cell);
      wire [SEQ_W-1:0] seq = splice_seq_reg[queue] + {{(SEQ_W - RANK_W) {1'b0}}, rank};

      assign splice_present[slot] = before_present;
      assign splice_lead[slot] = !chained;
      assign splice_rank[slot*RANK_W+:RANK_W] = rank;
      assign splice_follows_head[slot] = follows_head;
      assign splice_head[slot*CELL_W+:CELL_W] = before_present ? before_head : first_cell;
      // only a lead writes the head, and its old record is the tail's
      assign splice_head_record[slot*REC_W+:REC_W] =
          !before_present ? splice_record[slot*REC_W+:REC_W] :
          single ? old_linked : before_head_record;
      assign splice_old_tail[slot*CELL_W+:CELL_W] = old_tail;
      assign splice_old_record[slot*REC_W+:REC_W] = old_linked;
      assign splice_seq[slot*SEQ_W+:SEQ_W] = seq;
      assign splice_record[slot*REC_W+:REC_W] = {
        seq,
        (chained || before_present) ? old_tail : {CELL_W{1'b0}},
        {CELL_W{1'b0}},
        splice_second_cell[slot*CELL_W+:CELL_W],
        splice_last_cell[slot*CELL_W+:CELL_W],
        splice_first_count[slot*COUNT_W+:COUNT_W],
        splice_last_count[slot*COUNT_W+:COUNT_W],
        splice_length[slot*LEN_W+:LEN_W]
      };
      assign old_tail_push[slot] = splice_valid[slot] &&
          (chained ? !follows_head : (before_present && !single && !evicted));
      assign old_tail_bank[slot*BANK_W+:BANK_W] = old_tail[`SBM_RECORD_BANK_LSB+:BANK_W];
      assign slot_unlinked[slot*LANES+:LANES] = unlinked;

      reg meets;

      always @* begin : shared_bank
        integer index;
        meets = 1'b0;
        for (index = 0; index < SPLICES; index = index + 1) begin
          if (older[slot*SPLICES+index] && old_tail_push[index] &&
              (old_tail_bank[index*BANK_W+:BANK_W] == old_tail_bank[slot*BANK_W+:BANK_W])) begin
            meets = 1'b1;
          end
        end
      end

      assign bank_wait[slot] = old_tail_push[slot] && meets;
      assign splice_defer[slot] = bank_wait[slot] || (|(same_older & bank_wait));

      assign splice[slot] = splice_valid[slot] && record_room && !splice_defer[slot];
      assign write_old_tail[slot] = splice[slot] && old_tail_push[slot];
    end
  endgenerate

  // lanes whose unlink meets a splice, watched by the proofs
  reg [LANES-1:0] unlink_spliced;

  always @* begin
    unlink_spliced = {LANES{1'b0}};
    for (i = 0; i < SPLICES; i = i + 1) begin
      unlink_spliced = unlink_spliced | (slot_unlinked[i*LANES+:LANES] & {LANES{splice[i]}});
    end
  end

  // pending starts
  reg [QUEUES-1:0] granted;

  always @* begin
    granted = {QUEUES{1'b0}};
    for (i = 0; i < PORTS; i = i + 1) begin
      if (occ_start_valid[i]) granted[occ_start_queue[i*QUEUE_W+:QUEUE_W]] = 1'b1;
    end
  end

  // state of every queue after the head advance and the unlink of the cycle
  reg [QUEUES-1:0] present_settled;
  reg [QUEUES*CELL_W-1:0] head_cell_settled;
  reg [QUEUES*REC_W-1:0] head_record_settled;
  reg [QUEUES*CELL_W-1:0] tail_cell_settled;
  reg [QUEUES*REC_W-1:0] tail_record_settled;

  always @* begin : settled_state
    integer queue;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      present_settled[queue] = present_reg[queue];
      head_cell_settled[queue*CELL_W+:CELL_W] = head_cell_reg[queue];
      head_record_settled[queue*REC_W+:REC_W] = head_record_reg[queue*REC_W+:REC_W];
      tail_cell_settled[queue*CELL_W+:CELL_W] = tail_cell_reg[queue];
      tail_record_settled[queue*REC_W+:REC_W] = tail_record_reg[queue*REC_W+:REC_W];
      if (detach_apply[queue]) begin
        present_settled[queue] = detach_present[queue];
        head_cell_settled[queue*CELL_W+:CELL_W] = detach_head_cell[queue*CELL_W+:CELL_W];
        head_record_settled[queue*REC_W+:REC_W] = detach_head_record[queue*REC_W+:REC_W];
      end
      if (unlink_hit[queue]) begin
        present_settled[queue] = unlink_hit_present[queue];
        head_cell_settled[queue*CELL_W+:CELL_W] = unlink_hit_head[queue];
        head_record_settled[queue*REC_W+:REC_W] = unlink_hit_head_record[queue*REC_W+:REC_W];
        tail_cell_settled[queue*CELL_W+:CELL_W] = unlink_hit_tail[queue];
        tail_record_settled[queue*REC_W+:REC_W] = unlink_hit_tail_record[queue*REC_W+:REC_W];
      end
    end
  end

  // next state: the splice chain of each queue in rank order, so the newest
  // spliced packet is the tail
  reg [QUEUES-1:0] present_next;
  reg [QUEUES*CELL_W-1:0] head_cell_next;
  reg [QUEUES*REC_W-1:0] head_record_next;
  reg [QUEUES*CELL_W-1:0] tail_cell_next;
  reg [QUEUES*REC_W-1:0] tail_record_next;
  reg [QUEUES*SEQ_W-1:0] splice_seq_next;

  always @* begin : next_state
    integer queue;
    integer index;
    integer rank_order;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      present_next[queue] = present_settled[queue];
      head_cell_next[queue*CELL_W+:CELL_W] = head_cell_settled[queue*CELL_W+:CELL_W];
      head_record_next[queue*REC_W+:REC_W] = head_record_settled[queue*REC_W+:REC_W];
      tail_cell_next[queue*CELL_W+:CELL_W] = tail_cell_settled[queue*CELL_W+:CELL_W];
      tail_record_next[queue*REC_W+:REC_W] = tail_record_settled[queue*REC_W+:REC_W];
      splice_seq_next[queue*SEQ_W+:SEQ_W] = splice_seq_reg[queue];
      // A lead on an empty queue is the head, and the next slot of its chain,
      // when spliced, sets its next.
      for (rank_order = 0; rank_order < SPLICES; rank_order = rank_order + 1) begin
        for (index = 0; index < SPLICES; index = index + 1) begin
          if (splice[index] && (splice_queue[index*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0]) &&
              (splice_rank[index*RANK_W+:RANK_W] == rank_order[RANK_W-1:0])) begin
            present_next[queue] = 1'b1;
            tail_cell_next[queue*CELL_W+:CELL_W] = splice_first_cell[index*CELL_W+:CELL_W];
            tail_record_next[queue*REC_W+:REC_W] = splice_record[index*REC_W+:REC_W];
            splice_seq_next[queue*SEQ_W+:SEQ_W] = splice_seq[index*SEQ_W+:SEQ_W] + 1'b1;
            if (splice_lead[index]) begin
              head_cell_next[queue*CELL_W+:CELL_W] = splice_head[index*CELL_W+:CELL_W];
              head_record_next[queue*REC_W+:REC_W] = splice_head_record[index*REC_W+:REC_W];
            end
            if (splice_follows_head[index]) begin
              head_record_next[queue*REC_W+:REC_W] = splice_old_record[index*REC_W+:REC_W];
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      present_reg     <= {QUEUES{1'b0}};
      pending_reg     <= {QUEUES{1'b0}};
      detach_wait_reg <= {QUEUES{1'b0}};
      ahead_valid_reg <= {QUEUES{1'b0}};
      for (i = 0; i < QUEUES; i = i + 1) splice_seq_reg[i] <= {SEQ_W{1'b0}};
    end else begin
      present_reg <= present_next;
      pending_reg <= (pending_reg & ~detach_apply) | granted;
      // a read that meets an unlink or a walk is dropped and made again
      detach_wait_reg <= detach_grant & ~unlink_hit & keep_read;
      ahead_valid_reg <= (ahead_valid_reg | detach_wait_reg) & ~detach_apply & ~unlink_hit &
          keep_read;
      for (i = 0; i < QUEUES; i = i + 1) splice_seq_reg[i] <= splice_seq_next[i*SEQ_W+:SEQ_W];
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < QUEUES; i = i + 1) begin
      head_cell_reg[i] <= head_cell_next[i*CELL_W+:CELL_W];
      tail_cell_reg[i] <= tail_cell_next[i*CELL_W+:CELL_W];
      if (detach_grant[i]) begin
        detach_next_reg[i] <= detach_addr[i*CELL_W+:CELL_W];
        detach_bank_reg[i] <= detach_addr[i*CELL_W+`SBM_RECORD_BANK_LSB+:BANK_W];
      end
      if (detach_wait_reg[i] && !ahead_valid_reg[i]) begin
        ahead_record_reg[i*REC_W+:REC_W] <= detach_read_record[i*REC_W+:REC_W];
      end
    end
    head_record_reg <= head_record_next;
    tail_record_reg <= tail_record_next;
  end

  // Each walker reads its queue's registers from copies of its own, loaded
  // with the next state of the queue that it holds in the next cycle, so the
  // walk and its unlink start from registers rather than a choice of 64. The
  // choice is made on the state after the head advance and the unlink, and
  // the splices are applied to each copy as to the queue itself.
  reg [       LANES-1:0] view_present_next;
  reg [LANES*CELL_W-1:0] view_head_cell_next;
  reg [ LANES*REC_W-1:0] view_head_record_next;
  reg [LANES*CELL_W-1:0] view_tail_cell_next;
  reg [ LANES*REC_W-1:0] view_tail_record_next;
  reg [ LANES*SEQ_W-1:0] view_splice_seq_next;

  always @* begin : views
    integer lane_index;
    integer queue;
    integer index;
    integer rank_order;
    reg [QUEUE_W-1:0] target;
    reg select;
    reg present;
    reg [CELL_W-1:0] head_cell;
    reg [REC_W-1:0] head_record;
    reg [CELL_W-1:0] tail_cell;
    reg [REC_W-1:0] tail_record;
    reg [SEQ_W-1:0] seq;
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      target      = walk_queue_next[lane_index*QUEUE_W+:QUEUE_W];
      present     = 1'b0;
      head_cell   = {CELL_W{1'b0}};
      head_record = {REC_W{1'b0}};
      tail_cell   = {CELL_W{1'b0}};
      tail_record = {REC_W{1'b0}};
      seq         = {SEQ_W{1'b0}};
      for (queue = 0; queue < QUEUES; queue = queue + 1) begin
        select = (target == queue[QUEUE_W-1:0]);
        present = present | (present_settled[queue] & select);
        head_cell = head_cell | (head_cell_settled[queue*CELL_W+:CELL_W] & {CELL_W{select}});
        head_record = head_record | (head_record_settled[queue*REC_W+:REC_W] & {REC_W{select}});
        tail_cell = tail_cell | (tail_cell_settled[queue*CELL_W+:CELL_W] & {CELL_W{select}});
        tail_record = tail_record | (tail_record_settled[queue*REC_W+:REC_W] & {REC_W{select}});
        seq = seq | (splice_seq_reg[queue] & {SEQ_W{select}});
      end
      for (rank_order = 0; rank_order < SPLICES; rank_order = rank_order + 1) begin
        for (index = 0; index < SPLICES; index = index + 1) begin
          if (splice[index] && (splice_queue[index*QUEUE_W+:QUEUE_W] == target) &&
              (splice_rank[index*RANK_W+:RANK_W] == rank_order[RANK_W-1:0])) begin
            present     = 1'b1;
            tail_cell   = splice_first_cell[index*CELL_W+:CELL_W];
            tail_record = splice_record[index*REC_W+:REC_W];
            seq         = splice_seq[index*SEQ_W+:SEQ_W] + 1'b1;
            if (splice_lead[index]) begin
              head_cell   = splice_head[index*CELL_W+:CELL_W];
              head_record = splice_head_record[index*REC_W+:REC_W];
            end
            if (splice_follows_head[index]) head_record = splice_old_record[index*REC_W+:REC_W];
          end
        end
      end
      view_present_next[lane_index] = present;
      view_head_cell_next[lane_index*CELL_W+:CELL_W] = head_cell;
      view_head_record_next[lane_index*REC_W+:REC_W] = head_record;
      view_tail_cell_next[lane_index*CELL_W+:CELL_W] = tail_cell;
      view_tail_record_next[lane_index*REC_W+:REC_W] = tail_record;
      view_splice_seq_next[lane_index*SEQ_W+:SEQ_W] = seq;
    end
  end

  reg [       LANES-1:0] view_present_reg;
  reg [LANES*CELL_W-1:0] view_head_cell_reg;
  reg [ LANES*REC_W-1:0] view_head_record_reg;
  reg [LANES*CELL_W-1:0] view_tail_cell_reg;
  reg [ LANES*REC_W-1:0] view_tail_record_reg;
  reg [ LANES*SEQ_W-1:0] view_splice_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      view_present_reg    <= {LANES{1'b0}};
      view_splice_seq_reg <= {(LANES * SEQ_W) {1'b0}};
    end else begin
      view_present_reg    <= view_present_next;
      view_splice_seq_reg <= view_splice_seq_next;
    end
  end

  always @(posedge clk) begin
    view_head_cell_reg   <= view_head_cell_next;
    view_head_record_reg <= view_head_record_next;
    view_tail_cell_reg   <= view_tail_cell_next;
    view_tail_record_reg <= view_tail_record_next;
  end

  // record banks, writes in order: pred and succ of every lane, old tails
  localparam PUSHES = 2 * LANES + SPLICES;

  wire [PUSHES-1:0] push;
  wire [PUSHES*CELL_W-1:0] push_cell;
  wire [PUSHES*REC_W-1:0] push_record;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_push
      assign push[2*lane] = write_pred[lane];
      assign push[2*lane+1] = write_succ[lane];
      assign push_cell[2*lane*CELL_W+:CELL_W] = unlink_pred_cell[lane*CELL_W+:CELL_W];
      assign push_cell[(2*lane+1)*CELL_W+:CELL_W] = unlink_succ_cell[lane*CELL_W+:CELL_W];
      assign push_record[2*lane*REC_W+:REC_W] = pred_record[lane*REC_W+:REC_W];
      assign push_record[(2*lane+1)*REC_W+:REC_W] = succ_record[lane*REC_W+:REC_W];
    end
  endgenerate

  assign push[PUSHES-1:2*LANES] = write_old_tail;
  assign push_cell[PUSHES*CELL_W-1:2*LANES*CELL_W] = splice_old_tail;
  assign push_record[PUSHES*REC_W-1:2*LANES*REC_W] = splice_old_record;

  // walk reads wait for room, because an unlink may follow in the next cycle
  wire [LANES-1:0] walk_read_request_room = walk_read_request & {LANES{record_room}};

  sbm_link_records #(
      .CELL_W     (CELL_W),
      .REC_W      (REC_W),
      .BANK_W     (BANK_W),
      .WRITE_DEPTH(WRITE_DEPTH),
      .PUSHES     (PUSHES)
  ) u_records (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (push),
      .push_cell     (push_cell),
      .push_record   (push_record),
      .write_room    (record_room),
      .detach_request(detach_request),
      .detach_addr   (detach_addr),
      .detach_grant  (detach_grant),
      .walk_request  (walk_read_request_room),
      .walk_addr     (walk_read_addr),
      .walk_grant    (walk_read_grant),
      .read_data     (bank_read_data),
      .walk_data     (record_read_data)
  );

  // views for the walkers, each of its own queue
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_view
      wire [QUEUE_W-1:0] queue = walk_queue[lane*QUEUE_W+:QUEUE_W];

      assign walk_present[lane] = view_present_reg[lane];
      assign walk_head_cell[lane*CELL_W+:CELL_W] = view_head_cell_reg[lane*CELL_W+:CELL_W];
      assign walk_head_record[lane*REC_W+:REC_W] = view_head_record_reg[lane*REC_W+:REC_W];
      assign walk_tail_cell[lane*CELL_W+:CELL_W] = view_tail_cell_reg[lane*CELL_W+:CELL_W];
      assign walk_tail_record[lane*REC_W+:REC_W] = view_tail_record_reg[lane*REC_W+:REC_W];
      assign walk_splice_seq[lane*SEQ_W+:SEQ_W] = view_splice_seq_reg[lane*SEQ_W+:SEQ_W];
      assign walk_detach_busy[lane] = pending_reg[queue] || granted[queue];
    end
  endgenerate

  assign snoop_valid = splice & splice_present & splice_lead;
  assign snoop_queue = splice_queue;
  assign snoop_old_tail = splice_old_tail;
  assign snoop_cell = splice_first_cell;

  // head registers for occupancy and the dequeue ports
  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_head
      // links and sequence stay inside the link memory
      /* verilator lint_off UNUSEDSIGNAL */
      wire [REC_W-1:0] record = head_record_reg[q*REC_W+:REC_W];
      /* verilator lint_on UNUSEDSIGNAL */
      // A walk reads the head and may unlink it, so the head is hidden while
      // the queue is walked. Named heads between walks are held back by occupancy.
      assign lm_head_valid[q] = present_reg[q] && !pending_reg[q] && !po_queue_busy[q];
      assign lm_head_cells[q*CELLS_W+:CELLS_W] = length_cells(record[LENGTH_LSB+:LEN_W]);
      assign lm_head_first_cell[q*CELL_W+:CELL_W] = head_cell_reg[q];
      assign lm_head_length[q*LEN_W+:LEN_W] = record[LENGTH_LSB+:LEN_W];
      assign lm_head_first_count[q*COUNT_W+:COUNT_W] = record[FIRST_COUNT_LSB+:COUNT_W];
      assign lm_head_second_cell[q*CELL_W+:CELL_W] = record[SECOND_LSB+:CELL_W];
      assign lm_head_last_cell[q*CELL_W+:CELL_W] = record[LAST_LSB+:CELL_W];
      assign lm_head_last_count[q*COUNT_W+:COUNT_W] = record[LAST_COUNT_LSB+:COUNT_W];
    end
  endgenerate

endmodule
