`include "sbm_defs.vh"

module sbm_link_queues #(
    parameter CELL_W = 16,
    parameter REC_W  = 34 + 4 * CELL_W
) (
    input wire clk,
    input wire rst_n,

    input wire [`SBM_PORTS-1:0] occ_start_valid,
    input wire [`SBM_PORTS*`SBM_QUEUE_W-1:0] occ_start_queue,
    input wire [`SBM_QUEUES-1:0] po_queue_busy,

    input wire                        splice,
    input wire [    `SBM_QUEUE_W-1:0] splice_queue,
    input wire [          CELL_W-1:0] splice_first_cell,
    input wire [          CELL_W-1:0] splice_second_cell,
    input wire [          CELL_W-1:0] splice_last_cell,
    input wire [`SBM_RUN_COUNT_W-1:0] splice_first_count,
    input wire [`SBM_RUN_COUNT_W-1:0] splice_last_count,
    input wire [      `SBM_LEN_W-1:0] splice_length,

    input wire                    unlink,
    input wire [`SBM_QUEUE_W-1:0] unlink_queue,
    input wire                    unlink_pred_valid,
    input wire [      CELL_W-1:0] unlink_pred_cell,
    input wire [       REC_W-1:0] unlink_pred_record,
    input wire                    unlink_succ_valid,
    input wire [      CELL_W-1:0] unlink_succ_cell,
    input wire [       REC_W-1:0] unlink_succ_record,

    input  wire [`SBM_QUEUE_W-1:0] walk_queue,
    output wire                    walk_present,
    output wire [      CELL_W-1:0] walk_head_cell,
    output wire [       REC_W-1:0] walk_head_record,
    output wire [      CELL_W-1:0] walk_tail_cell,
    output wire [       REC_W-1:0] walk_tail_record,
    output wire [  `SBM_SEQ_W-1:0] walk_splice_seq,
    output wire                    walk_detach_busy,

    output wire                    snoop_valid,
    output wire [`SBM_QUEUE_W-1:0] snoop_queue,
    output wire [      CELL_W-1:0] snoop_old_tail,
    output wire [      CELL_W-1:0] snoop_cell,

    input  wire              walk_read_request,
    input  wire [CELL_W-1:0] walk_read_addr,
    output wire              walk_read_grant,
    output wire [ REC_W-1:0] record_read_data,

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

  // record writes waiting for the ram write port
  localparam WRITE_DEPTH = 8;
  localparam WRITE_PTR_W = 3;
  localparam WRITE_COUNT_W = 4;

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

  // record ram and its write queue
  reg [CELL_W-1:0] write_addr_reg[0:WRITE_DEPTH-1];
  reg [REC_W-1:0] write_data_reg[0:WRITE_DEPTH-1];
  reg [WRITE_PTR_W-1:0] write_head_reg;
  reg [WRITE_PTR_W-1:0] write_tail_reg;
  reg [WRITE_COUNT_W-1:0] write_count_reg;
  wire write_idle = (write_count_reg == {WRITE_COUNT_W{1'b0}});

  // head advance
  reg detach_read_reg;
  reg [QUEUE_W-1:0] detach_queue_reg;
  reg [CELL_W-1:0] detach_next_reg;
  wire [QUEUES-1:0] detach_grant;
  reg [QUEUE_W-1:0] detach_pick;

  sbm_link_arbiter #(
      .CLIENTS(QUEUES)
  ) u_detach_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(detach_read_reg ? {QUEUES{1'b0}} : pending_reg),
      .grant  (detach_grant)
  );

  always @* begin
    detach_pick = {QUEUE_W{1'b0}};
    for (i = 0; i < QUEUES; i = i + 1) begin
      if (detach_grant[i]) detach_pick = i[QUEUE_W-1:0];
    end
  end

  wire               pick_valid = |detach_grant;
  wire [ CELL_W-1:0] pick_head = head_cell_reg[detach_pick];
  wire [ CELL_W-1:0] pick_tail = tail_cell_reg[detach_pick];
  wire [ CELL_W-1:0] pick_next = head_record_reg[detach_pick*REC_W+NEXT_LSB+:CELL_W];
  wire               pick_single = (pick_head == pick_tail);
  wire               pick_to_tail = !pick_single && (pick_next == pick_tail);
  wire               pick_read = pick_valid && !pick_single && !pick_to_tail;
  wire               detach_issue = pick_read && write_idle;

  // a queue whose next head is interior needs its record from the ram
  wire               detach_apply = detach_read_reg || (pick_valid && !pick_read);
  wire [QUEUE_W-1:0] detach_queue = detach_read_reg ? detach_queue_reg : detach_pick;

  reg                detach_present;
  reg  [ CELL_W-1:0] detach_head_cell;
  reg  [  REC_W-1:0] detach_head_record;

  wire [  REC_W-1:0] ram_read_data;

  always @* begin
    detach_present     = 1'b1;
    detach_head_cell   = pick_tail;
    detach_head_record = tail_record_reg[detach_pick*REC_W+:REC_W];
    if (detach_read_reg) begin
      detach_head_cell   = detach_next_reg;
      detach_head_record = ram_read_data;
    end else if (pick_single) begin
      detach_present = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      detach_read_reg  <= 1'b0;
      detach_queue_reg <= {QUEUE_W{1'b0}};
      detach_next_reg  <= {CELL_W{1'b0}};
    end else begin
      detach_read_reg <= detach_issue;
      if (detach_issue) begin
        detach_queue_reg <= detach_pick;
        detach_next_reg  <= pick_next;
      end
    end
  end

  // unlink of an evicted span: head advance is never on the same queue
  wire [CELL_W-1:0] unlink_head = head_cell_reg[unlink_queue];
  wire [REC_W-1:0] unlink_head_record = head_record_reg[unlink_queue*REC_W+:REC_W];
  wire [CELL_W-1:0] unlink_tail = tail_cell_reg[unlink_queue];
  wire [REC_W-1:0] unlink_tail_record = tail_record_reg[unlink_queue*REC_W+:REC_W];
  wire pred_is_head = unlink_pred_valid && (unlink_pred_cell == unlink_head);
  wire succ_is_tail = unlink_succ_valid && (unlink_succ_cell == unlink_tail);
  wire [REC_W-1:0] pred_record = set_next(
      pred_is_head ? unlink_head_record : unlink_pred_record, unlink_succ_cell
  );
  wire [REC_W-1:0] succ_record = set_prev(
      succ_is_tail ? unlink_tail_record : unlink_succ_record, unlink_pred_cell
  );
  wire write_pred = unlink && unlink_pred_valid && !pred_is_head && unlink_succ_valid;
  wire write_succ = unlink && unlink_succ_valid && !succ_is_tail && unlink_pred_valid;

  reg unlink_present;
  reg [CELL_W-1:0] unlink_new_head;
  reg [REC_W-1:0] unlink_new_head_record;
  reg [CELL_W-1:0] unlink_new_tail;
  reg [REC_W-1:0] unlink_new_tail_record;

  always @* begin
    unlink_present         = unlink_pred_valid || unlink_succ_valid;
    unlink_new_head        = unlink_head;
    unlink_new_head_record = unlink_head_record;
    unlink_new_tail        = unlink_tail;
    unlink_new_tail_record = unlink_tail_record;
    if (!unlink_pred_valid) begin
      unlink_new_head        = unlink_succ_cell;
      unlink_new_head_record = succ_record;
    end else if (pred_is_head) begin
      unlink_new_head_record = pred_record;
    end
    if (!unlink_succ_valid) begin
      unlink_new_tail        = unlink_pred_cell;
      unlink_new_tail_record = pred_record;
    end else if (succ_is_tail) begin
      unlink_new_tail_record = succ_record;
    end
  end

  // splice after the tail left by this cycle's head advance and unlink
  wire from_unlink = unlink && (unlink_queue == splice_queue);
  wire from_detach = detach_apply && (detach_queue == splice_queue);

  reg before_present;
  reg [CELL_W-1:0] before_head;
  reg [REC_W-1:0] before_head_record;
  reg [CELL_W-1:0] before_tail;
  reg [REC_W-1:0] before_tail_record;

  always @* begin
    if (from_unlink) begin
      before_present     = unlink_present;
      before_head        = unlink_new_head;
      before_head_record = unlink_new_head_record;
      before_tail        = unlink_new_tail;
      before_tail_record = unlink_new_tail_record;
    end else if (from_detach) begin
      before_present     = detach_present;
      before_head        = detach_head_cell;
      before_head_record = detach_head_record;
      before_tail        = tail_cell_reg[splice_queue];
      before_tail_record = tail_record_reg[splice_queue*REC_W+:REC_W];
    end else begin
      before_present     = present_reg[splice_queue];
      before_head        = head_cell_reg[splice_queue];
      before_head_record = head_record_reg[splice_queue*REC_W+:REC_W];
      before_tail        = tail_cell_reg[splice_queue];
      before_tail_record = tail_record_reg[splice_queue*REC_W+:REC_W];
    end
  end

  wire [SEQ_W-1:0] splice_seq = splice_seq_reg[splice_queue];
  wire [REC_W-1:0] splice_record = {
    splice_seq,
    before_present ? before_tail : {CELL_W{1'b0}},
    {CELL_W{1'b0}},
    splice_second_cell,
    splice_last_cell,
    splice_first_count,
    splice_last_count,
    splice_length
  };
  wire [REC_W-1:0] old_tail_record = set_next(before_tail_record, splice_first_cell);
  wire old_tail_single = (before_tail == before_head);
  wire write_old_tail = splice && before_present && !old_tail_single;

  // queue registers: head advance, then unlink, then splice
  always @(posedge clk) begin
    if (!rst_n) begin
      present_reg <= {QUEUES{1'b0}};
      for (i = 0; i < QUEUES; i = i + 1) splice_seq_reg[i] <= {SEQ_W{1'b0}};
    end else begin
      if (detach_apply) present_reg[detach_queue] <= detach_present;
      if (unlink) present_reg[unlink_queue] <= unlink_present;
      if (splice) begin
        present_reg[splice_queue]    <= 1'b1;
        splice_seq_reg[splice_queue] <= splice_seq + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (detach_apply) begin
      head_cell_reg[detach_queue] <= detach_head_cell;
      head_record_reg[detach_queue*REC_W+:REC_W] <= detach_head_record;
    end
    if (unlink) begin
      head_cell_reg[unlink_queue] <= unlink_new_head;
      head_record_reg[unlink_queue*REC_W+:REC_W] <= unlink_new_head_record;
      tail_cell_reg[unlink_queue] <= unlink_new_tail;
      tail_record_reg[unlink_queue*REC_W+:REC_W] <= unlink_new_tail_record;
    end
    if (splice) begin
      tail_cell_reg[splice_queue] <= splice_first_cell;
      tail_record_reg[splice_queue*REC_W+:REC_W] <= splice_record;
      if (!before_present) begin
        head_cell_reg[splice_queue] <= splice_first_cell;
        head_record_reg[splice_queue*REC_W+:REC_W] <= splice_record;
      end else begin
        head_cell_reg[splice_queue] <= before_head;
        head_record_reg[splice_queue*REC_W+:REC_W] <= old_tail_single ? old_tail_record : before_head_record;
      end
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

  wire [QUEUES-1:0] one_queue = {{(QUEUES - 1) {1'b0}}, 1'b1};
  wire [QUEUES-1:0] detach_done = detach_apply ? (one_queue << detach_queue) : {QUEUES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) pending_reg <= {QUEUES{1'b0}};
    else pending_reg <= (pending_reg & ~detach_done) | granted;
  end

  // record writes in order: pred, succ, old tail
  wire [2:0] push = {write_old_tail, write_succ, write_pred};
  wire [1:0] push_count = {1'b0, push[0]} + {1'b0, push[1]} + {1'b0, push[2]};
  wire write_pop = !write_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_head_reg  <= {WRITE_PTR_W{1'b0}};
      write_tail_reg  <= {WRITE_PTR_W{1'b0}};
      write_count_reg <= {WRITE_COUNT_W{1'b0}};
    end else begin
      write_tail_reg <= write_tail_reg + {1'b0, push_count};
      if (write_pop) write_head_reg <= write_head_reg + 1'b1;
      write_count_reg <= write_count_reg + {2'b00, push_count} - {3'b000, write_pop};
    end
  end

  wire [WRITE_PTR_W-1:0] slot_succ = write_tail_reg + {2'b00, push[0]};
  wire [WRITE_PTR_W-1:0] slot_tail = slot_succ + {2'b00, push[1]};

  always @(posedge clk) begin
    if (push[0]) begin
      write_addr_reg[write_tail_reg] <= unlink_pred_cell;
      write_data_reg[write_tail_reg] <= pred_record;
    end
    if (push[1]) begin
      write_addr_reg[slot_succ] <= unlink_succ_cell;
      write_data_reg[slot_succ] <= succ_record;
    end
    if (push[2]) begin
      write_addr_reg[slot_tail] <= before_tail;
      write_data_reg[slot_tail] <= old_tail_record;
    end
  end

  assign walk_read_grant = walk_read_request && write_idle && !detach_issue;

  // a read is issued only with no write queued, so the single port never
  // sees both in one cycle
  wire record_read = detach_issue || walk_read_grant;

  sbm_ram_sp #(
      .WIDTH(REC_W),
      .DEPTH(1 << CELL_W)
  ) u_record_ram (
      .clk(clk),
      .enable(record_read || write_pop),
      .write(write_pop),
      .addr      (write_pop ? write_addr_reg[write_head_reg] : (detach_issue ? pick_next : walk_read_addr)),
      .write_data(write_data_reg[write_head_reg]),
      .read_data(ram_read_data)
  );

  assign record_read_data = ram_read_data;

  // views for the walk
  assign walk_present = present_reg[walk_queue];
  assign walk_head_cell = head_cell_reg[walk_queue];
  assign walk_head_record = head_record_reg[walk_queue*REC_W+:REC_W];
  assign walk_tail_cell = tail_cell_reg[walk_queue];
  assign walk_tail_record = tail_record_reg[walk_queue*REC_W+:REC_W];
  assign walk_splice_seq = splice_seq_reg[walk_queue];
  assign walk_detach_busy = pending_reg[walk_queue] || granted[walk_queue];

  assign snoop_valid = splice && before_present;
  assign snoop_queue = splice_queue;
  assign snoop_old_tail = before_tail;
  assign snoop_cell = splice_first_cell;

  // head registers for occupancy and the dequeue ports
  genvar q;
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
