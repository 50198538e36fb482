`include "sbm_defs.vh"

module sbm_pushout #(
    parameter NUM_CELLS = 65536
) (
    input wire clk,
    input wire rst_n,

    input  wire [                               `SBM_PIPES-1:0] adm_claim_valid,
    input  wire [                   `SBM_PIPES*`SBM_PORT_W-1:0] adm_claim_port,
    input  wire [     `SBM_PIPES*`SBM_CLASSES*`SBM_NAMED_W-1:0] adm_claim_named,
    input  wire [    `SBM_PIPES*`SBM_CLASSES*`SBM_BEYOND_W-1:0] adm_claim_beyond,
    input  wire [`SBM_PIPES*`SBM_CLASSES*$clog2(NUM_CELLS)-1:0] adm_claim_first,
    input  wire [       `SBM_PIPES*`SBM_CLASSES*`SBM_SEQ_W-1:0] adm_claim_seq,
    output wire                                                 po_claim_afull,

    input wire [                 3:0] occ_credit_valid,
    input wire [                23:0] occ_credit_queue,
    input wire [4*`SBM_SURPLUS_W-1:0] occ_credit_cells,

    output wire [`SBM_QUEUES-1:0] po_queue_busy,

    output wire [                  `SBM_PIPES-1:0] po_walk_valid,
    input  wire [                  `SBM_PIPES-1:0] lm_walk_ready,
    output wire [     `SBM_PIPES*`SBM_QUEUE_W-1:0] po_walk_queue,
    output wire [     `SBM_PIPES*`SBM_NAMED_W-1:0] po_walk_named,
    output wire [    `SBM_PIPES*`SBM_BEYOND_W-1:0] po_walk_beyond,
    output wire [`SBM_PIPES*$clog2(NUM_CELLS)-1:0] po_walk_first,
    output wire [       `SBM_PIPES*`SBM_SEQ_W-1:0] po_walk_seq,
    input  wire [                  `SBM_PIPES-1:0] lm_walk_done,

    input  wire [                               `SBM_PIPES-1:0] lm_evict_run_valid,
    output wire [                               `SBM_PIPES-1:0] po_evict_run_ready,
    input  wire [`SBM_PIPES*`SBM_FREE_W($clog2(NUM_CELLS))-1:0] lm_evict_run,
    input  wire [                               `SBM_PIPES-1:0] lm_evict_packet_valid,
    input  wire [             `SBM_PIPES*$clog2(NUM_CELLS)-1:0] lm_evict_packet_cell,
    input  wire [              `SBM_PIPES*`SBM_PKT_CELLS_W-1:0] lm_evict_packet_cells,

    output wire [                  `SBM_PIPES-1:0] m_evict_valid,
    output wire [     `SBM_PIPES*`SBM_QUEUE_W-1:0] m_evict_queue,
    output wire [`SBM_PIPES*$clog2(NUM_CELLS)-1:0] m_evict_cell,
    output wire [ `SBM_PIPES*`SBM_PKT_CELLS_W-1:0] m_evict_cells,

    output wire [               `SBM_PIPES-1:0] po_report_valid,
    output wire [  `SBM_PIPES*`SBM_QUEUE_W-1:0] po_report_queue,
    output wire [               `SBM_PIPES-1:0] po_report_beyond,
    output wire [`SBM_PIPES*`SBM_COVERED_W-1:0] po_report_covered,
    output wire [`SBM_PIPES*`SBM_SURPLUS_W-1:0] po_report_surplus,

    output wire                                      po_free_valid,
    output wire [`SBM_FREE_W($clog2(NUM_CELLS))-1:0] po_free_run,
    input  wire                                      fc_po_free_ready
);

  localparam CW = $clog2(NUM_CELLS);
  localparam FW = `SBM_FREE_W(CW);
  localparam QW = `SBM_QUEUE_W;
  localparam NW = `SBM_PKT_CELLS_W;
  localparam COVERED_W = `SBM_COVERED_W;
  localparam SURPLUS_W = `SBM_SURPLUS_W;
  localparam PW = `SBM_PORT_W;
  localparam SW = `SBM_SEQ_W;
  localparam PIPES = `SBM_PIPES;
  localparam CLASSES = `SBM_CLASSES;
  localparam QUEUES = `SBM_QUEUES;
  localparam LANES = `SBM_PIPES;
  localparam PORTS = `SBM_PORTS;
  localparam NAMED_W = `SBM_NAMED_W;
  localparam BEYOND_W = `SBM_BEYOND_W;
  localparam HOLD = `SBM_WALK_HOLD;

  // claim record: {seq, first, beyond, named} per class above the victim port
  localparam CLASS_W = `SBM_CLAIM_CLASS_W(CW);
  localparam ENTRY_W = PW + CLASSES * CLASS_W;
  localparam NAMED_LSB = `SBM_CLAIM_NAMED_LSB;
  localparam BEYOND_LSB = `SBM_CLAIM_BEYOND_LSB;
  localparam FIRST_LSB = `SBM_CLAIM_FIRST_LSB;
  localparam SEQ_LSB = `SBM_CLAIM_SEQ_LSB(CW);

  // afull must leave room for six cycles of four records. A record is pushed
  // four cycles after its handshake and s_desc_ready is registered from afull,
  // so handshakes go on for one cycle after it rises, and the count it is
  // formed from does not yet hold the push of its own cycle.
  localparam CLAIM_DEPTH = `SBM_CLAIM_DEPTH;
  localparam CLAIM_PTR_W = `SBM_CLAIM_PTR_W;
  localparam CLAIM_COUNT_W = `SBM_CLAIM_COUNT_W;
  localparam CLAIM_AFULL_FREE = `SBM_CLAIM_AFULL_FREE;

  // dispatch window over the oldest records
  localparam WINDOW = `SBM_CLAIM_WINDOW;
  localparam WINDOW_W = `SBM_CLAIM_WINDOW_W;
  localparam POP_W = WINDOW_W + 1;
  // Counts of waiting classes stop at one above the lanes, which is as far as
  // a budget of free lanes can tell them apart.
  localparam WAIT_W = $clog2(`SBM_PIPES + 2);
  localparam [WAIT_W-1:0] WAIT_CAP = `SBM_PIPES + 1;
  localparam COUNT_W = $clog2(CLASSES + 1);

  localparam LANE_W = `SBM_PIPE_W;
  localparam CLASS_ID_W = `SBM_CLASS_W;

  // A lane keeps every run of a packet, up to 72, until the packet's event, so
  // its buffer must hold 72. The fifo stores a power of two in any case, and at
  // 128 the next packet streams in while the released runs wait for the port.
  localparam RUN_DEPTH = 128;
  localparam RUN_COUNT_W = $clog2(RUN_DEPTH + 1);

  integer                           i;
  integer                           c;
  integer                           k;
  integer                           j;

  // claim record fifo, up to four pushes a cycle in pipe order
  reg     [CLAIM_DEPTH*ENTRY_W-1:0] entry_reg;
  reg     [        CLAIM_PTR_W-1:0] head_reg;
  reg     [        CLAIM_PTR_W-1:0] tail_reg;
  reg     [      CLAIM_COUNT_W-1:0] count_reg;
  reg     [        CLAIM_PTR_W-1:0] push_slot   [0:PIPES-1];
  reg     [                    2:0] push_count;
  reg     [      ENTRY_W*PIPES-1:0] push_entry;
  reg     [      CLASSES*PIPES-1:0] push_wanted;
  reg     [              POP_W-1:0] pop_count;

  always @* begin
    push_count = 3'd0;
    for (i = 0; i < PIPES; i = i + 1) begin
      push_slot[i] = tail_reg + {2'b00, push_count};
      push_count = push_count + {2'b00, adm_claim_valid[i]};
      push_entry[i*ENTRY_W+:PW] = adm_claim_port[i*PW+:PW];
      for (c = 0; c < CLASSES; c = c + 1) begin
        push_entry[i*ENTRY_W+PW+c*CLASS_W+NAMED_LSB+:NAMED_W] =
            adm_claim_named[(i*CLASSES+c)*NAMED_W+:NAMED_W];
        push_entry[i*ENTRY_W+PW+c*CLASS_W+BEYOND_LSB+:BEYOND_W] =
            adm_claim_beyond[(i*CLASSES+c)*BEYOND_W+:BEYOND_W];
        push_entry[i*ENTRY_W+PW+c*CLASS_W+FIRST_LSB+:CW] = adm_claim_first[(i*CLASSES+c)*CW+:CW];
        push_entry[i*ENTRY_W+PW+c*CLASS_W+SEQ_LSB+:SW] = adm_claim_seq[(i*CLASSES+c)*SW+:SW];
        push_wanted[i*CLASSES+c] =
            (adm_claim_named[(i*CLASSES+c)*NAMED_W+:NAMED_W] != {NAMED_W{1'b0}}) ||
            (adm_claim_beyond[(i*CLASSES+c)*BEYOND_W+:BEYOND_W] != {BEYOND_W{1'b0}});
      end
    end
  end

  // classes to walk, kept beside each record
  reg [CLAIM_DEPTH*CLASSES-1:0] wanted_reg;

  always @(posedge clk) begin
    for (i = 0; i < PIPES; i = i + 1) begin
      if (adm_claim_valid[i]) begin
        entry_reg[push_slot[i]*ENTRY_W+:ENTRY_W]  <= push_entry[i*ENTRY_W+:ENTRY_W];
        wanted_reg[push_slot[i]*CLASSES+:CLASSES] <= push_wanted[i*CLASSES+:CLASSES];
      end
    end
  end

  // The head is also kept one-hot, so the window reads its records without
  // an adder or a binary mux in front of the dispatch.
  reg [CLAIM_DEPTH-1:0] head_select_reg;
  reg [CLAIM_DEPTH-1:0] head_select_next;

  always @* begin
    head_select_next = head_select_reg;
    for (j = 1; j <= WINDOW; j = j + 1) begin
      if (pop_count == j[POP_W-1:0])
        head_select_next = (head_select_reg << j) | (head_select_reg >> (CLAIM_DEPTH - j));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) head_select_reg <= {{(CLAIM_DEPTH - 1) {1'b0}}, 1'b1};
    else head_select_reg <= head_select_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {CLAIM_PTR_W{1'b0}};
      tail_reg  <= {CLAIM_PTR_W{1'b0}};
      count_reg <= {CLAIM_COUNT_W{1'b0}};
    end else begin
      tail_reg <= tail_reg + {{(CLAIM_PTR_W - 3) {1'b0}}, push_count};
      head_reg <= head_reg + {{(CLAIM_PTR_W - POP_W) {1'b0}}, pop_count};
      count_reg <= count_reg + {{(CLAIM_COUNT_W - 3) {1'b0}}, push_count} -
          {{(CLAIM_COUNT_W - POP_W) {1'b0}}, pop_count};
    end
  end

  wire [CLAIM_COUNT_W-1:0] free_entries = CLAIM_DEPTH[CLAIM_COUNT_W-1:0] - count_reg;
  assign po_claim_afull = (free_entries < CLAIM_AFULL_FREE[CLAIM_COUNT_W-1:0]);

  // The window of the oldest records is registered. It is loaded from the
  // records that follow the new head, or from the pushes of the same cycle
  // where those records arrive only now.
  localparam AHEAD = 2 * WINDOW;

  reg [WINDOW*ENTRY_W-1:0] window_entry_reg;
  reg [WINDOW*CLASSES-1:0] window_wanted_reg;
  reg [WINDOW-1:0] window_valid;
  reg [AHEAD*ENTRY_W-1:0] ahead_entry;
  reg [AHEAD*CLASSES-1:0] ahead_wanted;
  reg [WINDOW*ENTRY_W-1:0] window_entry_next;
  reg [WINDOW*CLASSES-1:0] window_wanted_next;
  // the port of each window record, also one-hot for the credit reads
  reg [WINDOW*PORTS-1:0] window_port_reg;
  reg [WINDOW*PORTS-1:0] window_port_next;
  reg [CLAIM_COUNT_W-1:0] push_position;

  wire [WINDOW*ENTRY_W-1:0] window_entry = window_entry_reg;
  wire [WINDOW*CLASSES-1:0] window_wanted = window_wanted_reg;

  always @* begin
    for (k = 0; k < WINDOW; k = k + 1) begin
      window_valid[k] = (count_reg > k[CLAIM_COUNT_W-1:0]);
    end

    // records held now, at their place behind the head
    ahead_entry[0+:WINDOW*ENTRY_W] = window_entry_reg;
    ahead_wanted[0+:WINDOW*CLASSES] = window_wanted_reg;
    ahead_entry[WINDOW*ENTRY_W+:WINDOW*ENTRY_W] = {(WINDOW * ENTRY_W) {1'b0}};
    ahead_wanted[WINDOW*CLASSES+:WINDOW*CLASSES] = {(WINDOW * CLASSES) {1'b0}};
    for (k = WINDOW; k < AHEAD; k = k + 1) begin
      for (j = 0; j < CLAIM_DEPTH; j = j + 1) begin
        if (head_select_reg[(j+CLAIM_DEPTH-k)%CLAIM_DEPTH]) begin
          ahead_entry[k*ENTRY_W+:ENTRY_W] = ahead_entry[k*ENTRY_W+:ENTRY_W] |
              entry_reg[j*ENTRY_W+:ENTRY_W];
          ahead_wanted[k*CLASSES+:CLASSES] = ahead_wanted[k*CLASSES+:CLASSES] |
              wanted_reg[j*CLASSES+:CLASSES];
        end
      end
    end

    // records pushed in this cycle
    push_position = count_reg;
    for (i = 0; i < PIPES; i = i + 1) begin
      for (k = 0; k < AHEAD; k = k + 1) begin
        if (adm_claim_valid[i] && push_position == k[CLAIM_COUNT_W-1:0]) begin
          ahead_entry[k*ENTRY_W+:ENTRY_W]  = push_entry[i*ENTRY_W+:ENTRY_W];
          ahead_wanted[k*CLASSES+:CLASSES] = push_wanted[i*CLASSES+:CLASSES];
        end
      end
      push_position = push_position + {{(CLAIM_COUNT_W - 1) {1'b0}}, adm_claim_valid[i]};
    end

    // shifted by the records that leave
    window_entry_next  = {(WINDOW * ENTRY_W) {1'b0}};
    window_wanted_next = {(WINDOW * CLASSES) {1'b0}};
    window_port_next   = {(WINDOW * PORTS) {1'b0}};
    for (j = 0; j <= WINDOW; j = j + 1) begin
      if (pop_count == j[POP_W-1:0]) begin
        window_entry_next  = ahead_entry[j*ENTRY_W+:WINDOW*ENTRY_W];
        window_wanted_next = ahead_wanted[j*CLASSES+:WINDOW*CLASSES];
        for (k = 0; k < WINDOW; k = k + 1) begin
          window_port_next[k*PORTS+:PORTS] = {{(PORTS - 1) {1'b0}}, 1'b1} <<
              ahead_entry[(j+k)*ENTRY_W+:PW];
        end
      end
    end
  end

  // records are read only below the count
  always @(posedge clk) begin
    window_entry_reg  <= window_entry_next;
    window_wanted_reg <= window_wanted_next;
    window_port_reg   <= window_port_next;
  end

  genvar g;

  reg [WINDOW*CLASSES-1:0] served_reg;
  reg [LANES-1:0] command_reg;
  reg [LANES-1:0] walking_reg;
  reg [LANES*QW-1:0] walk_queue_reg;
  reg [LANES*NAMED_W-1:0] named_left_reg;
  reg [LANES*BEYOND_W-1:0] beyond_left_reg;
  reg [LANES*CW-1:0] walk_first_reg;
  reg [LANES*SW-1:0] walk_seq_reg;

  // a lane is taken from the issue to its unlink
  wire [LANES-1:0] lane_used = command_reg | walking_reg;

  // the queue of a walk that ended on a straddler stays held until its credit is in
  reg [LANES*HOLD-1:0] hold_reg;
  reg [LANES*QW-1:0] hold_queue_reg;
  reg [LANES-1:0] straddler_reg;

  always @(posedge clk) begin : walk_hold
    integer lane;
    if (!rst_n) hold_reg <= {(LANES * HOLD) {1'b0}};
    else begin
      for (lane = 0; lane < LANES; lane = lane + 1)
      hold_reg[lane*HOLD+:HOLD] <= {
        hold_reg[lane*HOLD+:HOLD-1], lm_walk_done[lane] && straddler_reg[lane]
      };
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lm_walk_done[lane]) hold_queue_reg[lane*QW+:QW] <= walk_queue_reg[lane*QW+:QW];
    end
  end

  // rank of each free lane
  reg [WAIT_W-1:0] free_count;
  reg [LANES*WAIT_W-1:0] lane_rank;

  always @* begin
    free_count = {WAIT_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      lane_rank[i*WAIT_W+:WAIT_W] = free_count;
      free_count = free_count + {{(WAIT_W - 1) {1'b0}}, !lane_used[i]};
    end
  end

  // classes left to issue, and those held for their queue
  reg [WINDOW*CLASSES-1:0] pending;
  reg [WINDOW*CLASSES-1:0] blocked;

  always @* begin
    for (k = 0; k < WINDOW; k = k + 1) begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        pending[k*CLASSES+c] = window_valid[k] && !served_reg[k*CLASSES+c] &&
            window_wanted[k*CLASSES+c];
      end
    end
    blocked = {(WINDOW * CLASSES) {1'b0}};
    for (k = 0; k < WINDOW; k = k + 1) begin
      for (i = 0; i < LANES; i = i + 1) begin
        if (lane_used[i] && (walk_queue_reg[i*QW+CLASS_ID_W+:PW] == window_entry[k*ENTRY_W+:PW]))
          blocked[k*CLASSES+:CLASSES] = blocked[k*CLASSES+:CLASSES] |
              ({{(CLASSES - 1) {1'b0}}, 1'b1} << walk_queue_reg[i*QW+:CLASS_ID_W]);
        if ((hold_reg[i*HOLD+:HOLD] != {HOLD{1'b0}}) &&
            (hold_queue_reg[i*QW+CLASS_ID_W+:PW] == window_entry[k*ENTRY_W+:PW]))
          blocked[k*CLASSES+:CLASSES] = blocked[k*CLASSES+:CLASSES] |
              ({{(CLASSES - 1) {1'b0}}, 1'b1} << hold_queue_reg[i*QW+:CLASS_ID_W]);
      end
      for (j = 0; j < k; j = j + 1) begin
        if (window_entry[j*ENTRY_W+:PW] == window_entry[k*ENTRY_W+:PW])
          blocked[k*CLASSES+:CLASSES] = blocked[k*CLASSES+:CLASSES] | pending[j*CLASSES+:CLASSES];
      end
    end
  end

  // A record takes only the free lanes left over by the classes still waiting
  // in the records ahead of it. A later record then never holds the lane that
  // an older class needs once its queue is released, which the eviction
  // deadline relies on. Picks are ranked from that offset, so the records
  // choose side by side.
  function [COUNT_W-1:0] class_count;
    input [CLASSES-1:0] classes;
    integer bit_index;
    begin
      class_count = {COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < CLASSES; bit_index = bit_index + 1)
      class_count = class_count + {{(COUNT_W - 1) {1'b0}}, classes[bit_index]};
    end
  endfunction

  reg [WINDOW*CLASSES-1:0] pick;
  reg [WINDOW*CLASSES*WAIT_W-1:0] pick_below;
  reg [WINDOW*WAIT_W-1:0] waiting_before;
  reg [WINDOW*WAIT_W-1:0] waiting_through;
  reg [WAIT_W-1:0] waiting_ahead;
  reg [WAIT_W-1:0] budget;
  reg [COUNT_W-1:0] ready_below;
  reg [CLASSES-1:0] ready;
  reg [COUNT_W:0] waiting_sum;

  always @* begin
    waiting_ahead = {WAIT_W{1'b0}};
    for (k = 0; k < WINDOW; k = k + 1) begin
      ready = pending[k*CLASSES+:CLASSES] & ~blocked[k*CLASSES+:CLASSES];
      budget = (free_count > waiting_ahead) ? free_count - waiting_ahead : {WAIT_W{1'b0}};
      waiting_before[k*WAIT_W+:WAIT_W] = waiting_ahead;
      for (c = 0; c < CLASSES; c = c + 1) begin
        ready_below = class_count(ready & ~({CLASSES{1'b1}} << c));
        pick[k*CLASSES+c] = ready[c] && (ready_below < {{(COUNT_W - WAIT_W) {1'b0}}, budget});
        pick_below[(k*CLASSES+c)*WAIT_W+:WAIT_W] = ready_below[WAIT_W-1:0];
      end
      waiting_sum = {{(COUNT_W + 1 - WAIT_W) {1'b0}}, waiting_ahead} +
          {1'b0, class_count(pending[k*CLASSES+:CLASSES])};
      waiting_ahead = (waiting_sum > {{(COUNT_W + 1 - WAIT_W) {1'b0}}, WAIT_CAP}) ? WAIT_CAP :
          waiting_sum[WAIT_W-1:0];
      waiting_through[k*WAIT_W+:WAIT_W] = waiting_ahead;
    end
  end

  // Straddler credit of each queue, taken off the beyond cells of its next
  // walks in decision order. Every window class reads its queue's credit
  // before the pick, so a lane only selects the result.
  reg [QUEUES*BEYOND_W-1:0] carry_reg;
  reg [WINDOW*CLASSES*BEYOND_W-1:0] class_used;
  reg [WINDOW*CLASSES*BEYOND_W-1:0] class_beyond;
  reg [WINDOW*CLASSES-1:0] class_void;

  always @* begin : class_credit
    integer port;
    reg [BEYOND_W-1:0] beyond;
    reg [BEYOND_W-1:0] carry;
    reg [BEYOND_W-1:0] used;
    for (k = 0; k < WINDOW; k = k + 1) begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        beyond = window_entry[k*ENTRY_W+PW+c*CLASS_W+BEYOND_LSB+:BEYOND_W];
        carry  = {BEYOND_W{1'b0}};
        for (port = 0; port < PORTS; port = port + 1) begin
          if (window_port_reg[k*PORTS+port])
            carry = carry | carry_reg[(port*CLASSES+c)*BEYOND_W+:BEYOND_W];
        end
        used = (carry < beyond) ? carry : beyond;
        class_used[(k*CLASSES+c)*BEYOND_W+:BEYOND_W] = used;
        class_beyond[(k*CLASSES+c)*BEYOND_W+:BEYOND_W] = beyond - used;
        class_void[k*CLASSES+c] = (beyond == used) &&
            (window_entry[k*ENTRY_W+PW+c*CLASS_W+NAMED_LSB+:NAMED_W] == {NAMED_W{1'b0}});
      end
    end
  end

  // Picks are sorted by rank first, matched within the record against the
  // rank less the classes waiting ahead, and each free lane then takes the
  // rank it holds. The lane ranks come from registers and select last.
  reg [LANES*WINDOW*CLASSES-1:0] rank_pick;
  reg [LANES-1:0] rank_valid;
  reg [LANES-1:0] rank_walk;
  reg [LANES*WINDOW_W-1:0] rank_record;
  reg [LANES*CLASS_ID_W-1:0] rank_class;
  reg [LANES*PW-1:0] rank_port;
  reg [LANES*CLASS_W-1:0] rank_fields;
  reg [LANES*BEYOND_W-1:0] rank_beyond;
  reg [LANES-1:0] rank_void;
  reg [WAIT_W-1:0] rank_in_record;

  always @* begin
    rank_valid  = {LANES{1'b0}};
    rank_record = {(LANES * WINDOW_W) {1'b0}};
    rank_class  = {(LANES * CLASS_ID_W) {1'b0}};
    rank_port   = {(LANES * PW) {1'b0}};
    rank_fields = {(LANES * CLASS_W) {1'b0}};
    rank_beyond = {(LANES * BEYOND_W) {1'b0}};
    rank_void   = {LANES{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      for (k = 0; k < WINDOW; k = k + 1) begin
        rank_in_record = i[WAIT_W-1:0] - waiting_before[k*WAIT_W+:WAIT_W];
        for (c = 0; c < CLASSES; c = c + 1) begin
          rank_pick[(i*WINDOW+k)*CLASSES+c] = pick[k*CLASSES+c] &&
              (pick_below[(k*CLASSES+c)*WAIT_W+:WAIT_W] == rank_in_record);
        end
      end
      rank_walk[i] = |(rank_pick[i*WINDOW*CLASSES+:WINDOW*CLASSES] & ~class_void);

      // one-hot selects of the picked class
      for (k = 0; k < WINDOW; k = k + 1) begin
        for (c = 0; c < CLASSES; c = c + 1) begin
          if (rank_pick[(i*WINDOW+k)*CLASSES+c]) begin
            rank_valid[i] = 1'b1;
            rank_record[i*WINDOW_W+:WINDOW_W] = rank_record[i*WINDOW_W+:WINDOW_W] | k[WINDOW_W-1:0];
            rank_class[i*CLASS_ID_W+:CLASS_ID_W] = rank_class[i*CLASS_ID_W+:CLASS_ID_W] |
                c[CLASS_ID_W-1:0];
            rank_port[i*PW+:PW] = rank_port[i*PW+:PW] | window_entry[k*ENTRY_W+:PW];
            rank_fields[i*CLASS_W+:CLASS_W] = rank_fields[i*CLASS_W+:CLASS_W] |
                window_entry[k*ENTRY_W+PW+c*CLASS_W+:CLASS_W];
            rank_beyond[i*BEYOND_W+:BEYOND_W] = rank_beyond[i*BEYOND_W+:BEYOND_W] |
                class_beyond[(k*CLASSES+c)*BEYOND_W+:BEYOND_W];
            rank_void[i] = rank_void[i] | class_void[k*CLASSES+c];
          end
        end
      end
    end
  end

  // each free lane takes the pick of its rank
  reg [LANES-1:0] issue_lane;
  reg [LANES-1:0] issue_walk;
  reg [LANES*CLASS_ID_W-1:0] issue_class;
  reg [LANES*PW-1:0] issue_port;
  reg [LANES*CLASS_W-1:0] issue_fields;
  reg [LANES*BEYOND_W-1:0] issue_beyond;
  // the record and void flag of each issue are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LANES*WINDOW_W-1:0] issue_record;
  reg [LANES-1:0] issue_void;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LANE_W-1:0] rank;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      rank = lane_rank[i*WAIT_W+:LANE_W];
      issue_lane[i] = !lane_used[i] && rank_valid[rank];
      issue_walk[i] = !lane_used[i] && rank_walk[rank];
      issue_void[i] = !lane_used[i] && rank_valid[rank] && rank_void[rank];
      issue_record[i*WINDOW_W+:WINDOW_W] = lane_used[i] ? {WINDOW_W{1'b0}} :
          rank_record[rank*WINDOW_W+:WINDOW_W];
      issue_class[i*CLASS_ID_W+:CLASS_ID_W] = lane_used[i] ? {CLASS_ID_W{1'b0}} :
          rank_class[rank*CLASS_ID_W+:CLASS_ID_W];
      issue_port[i*PW+:PW] = lane_used[i] ? {PW{1'b0}} : rank_port[rank*PW+:PW];
      issue_fields[i*CLASS_W+:CLASS_W] = lane_used[i] ? {CLASS_W{1'b0}} :
          rank_fields[rank*CLASS_W+:CLASS_W];
      issue_beyond[i*BEYOND_W+:BEYOND_W] = lane_used[i] ? {BEYOND_W{1'b0}} :
          rank_beyond[rank*BEYOND_W+:BEYOND_W];
    end
  end

  // A queue is picked at most once a cycle, so its credit drops by the used
  // cells of the one window class that names it.
  reg [QUEUES*BEYOND_W-1:0] carry_next;

  always @* begin : carry_update
    integer port;
    integer queue;
    integer lane;
    reg [BEYOND_W-1:0] credit;
    reg [BEYOND_W-1:0] used;
    for (port = 0; port < PORTS; port = port + 1) begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        queue  = port * CLASSES + c;
        credit = {BEYOND_W{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (occ_credit_valid[lane] && occ_credit_queue[lane*QW+:QW] == queue[QW-1:0])
            credit = credit + occ_credit_cells[lane*SURPLUS_W+:SURPLUS_W];
        end
        used = {BEYOND_W{1'b0}};
        for (k = 0; k < WINDOW; k = k + 1) begin
          if (pick[k*CLASSES+c] && window_entry[k*ENTRY_W+:PW] == port[PW-1:0])
            used = used | class_used[(k*CLASSES+c)*BEYOND_W+:BEYOND_W];
        end
        carry_next[queue*BEYOND_W+:BEYOND_W] = carry_reg[queue*BEYOND_W+:BEYOND_W] + credit - used;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) carry_reg <= {(QUEUES * BEYOND_W) {1'b0}};
    else carry_reg <= carry_next;
  end

  // The leading records with every wanted class issued leave together. A
  // record is issued whole when none of its classes is held and the classes
  // waiting up to it fit the free lanes, which needs no pick.
  reg [WINDOW*CLASSES-1:0] served_now;
  reg [WINDOW-1:0] record_done;
  reg [WINDOW*CLASSES-1:0] served_next;

  always @* begin
    served_now = served_reg | pick;
    for (k = 0; k < WINDOW; k = k + 1) begin
      record_done[k] = window_valid[k] &&
          ((pending[k*CLASSES+:CLASSES] & blocked[k*CLASSES+:CLASSES]) == {CLASSES{1'b0}}) &&
          (waiting_through[k*WAIT_W+:WAIT_W] <= free_count);
    end
    pop_count = WINDOW[POP_W-1:0];
    for (k = WINDOW - 1; k >= 0; k = k - 1) begin
      if (!record_done[k]) pop_count = k[POP_W-1:0];
    end
    served_next = {(WINDOW * CLASSES) {1'b0}};
    for (k = 0; k < WINDOW; k = k + 1) begin
      for (j = 0; k + j < WINDOW; j = j + 1) begin
        if (pop_count == j[POP_W-1:0])
          served_next[k*CLASSES+:CLASSES] = served_now[(k+j)*CLASSES+:CLASSES];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) served_reg <= {(WINDOW * CLASSES) {1'b0}};
    else served_reg <= served_next;
  end

  // a command goes out in its issue cycle and is held in the lane until taken
  wire [LANES-1:0] walk_take = po_walk_valid & lm_walk_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      command_reg <= {LANES{1'b0}};
      walking_reg <= {LANES{1'b0}};
    end else begin
      command_reg <= (command_reg | issue_walk) & ~lm_walk_ready;
      walking_reg <= (walking_reg & ~lm_walk_done) | walk_take;
    end
  end

  // named packets first, then beyond cells until covered
  reg [LANES-1:0] named_packet;
  reg [LANES*BEYOND_W-1:0] covered;
  reg [LANES*BEYOND_W-1:0] surplus;
  reg [BEYOND_W-1:0] cells_wide;
  reg [BEYOND_W-1:0] beyond_left;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      cells_wide = {{(BEYOND_W - NW) {1'b0}}, lm_evict_packet_cells[i*NW+:NW]};
      beyond_left = beyond_left_reg[i*BEYOND_W+:BEYOND_W];
      named_packet[i] = (named_left_reg[i*NAMED_W+:NAMED_W] != {NAMED_W{1'b0}});
      if (named_packet[i]) begin
        covered[i*BEYOND_W+:BEYOND_W] = {BEYOND_W{1'b0}};
        surplus[i*BEYOND_W+:BEYOND_W] = {BEYOND_W{1'b0}};
      end else begin
        covered[i*BEYOND_W+:BEYOND_W] = (cells_wide < beyond_left) ? cells_wide : beyond_left;
        surplus[i*BEYOND_W+:BEYOND_W] = cells_wide - covered[i*BEYOND_W+:BEYOND_W];
      end
    end
  end

  // a beyond packet with uncovered cells, the last of its walk
  always @(posedge clk) begin : straddler_seen
    integer lane;
    if (!rst_n) straddler_reg <= {LANES{1'b0}};
    else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (issue_lane[lane]) straddler_reg[lane] <= 1'b0;
        else if (lm_evict_packet_valid[lane] && !named_packet[lane] &&
                 surplus[lane*BEYOND_W+:BEYOND_W] != {BEYOND_W{1'b0}})
          straddler_reg[lane] <= 1'b1;
      end
    end
  end

  // walk state, loaded at the issue
  always @(posedge clk) begin
    for (i = 0; i < LANES; i = i + 1) begin
      if (issue_lane[i]) begin
        walk_queue_reg[i*QW+:QW] <= {issue_port[i*PW+:PW], issue_class[i*CLASS_ID_W+:CLASS_ID_W]};
        named_left_reg[i*NAMED_W+:NAMED_W] <= issue_fields[i*CLASS_W+NAMED_LSB+:NAMED_W];
        beyond_left_reg[i*BEYOND_W+:BEYOND_W] <= issue_beyond[i*BEYOND_W+:BEYOND_W];
        walk_first_reg[i*CW+:CW] <= issue_fields[i*CLASS_W+FIRST_LSB+:CW];
        walk_seq_reg[i*SW+:SW] <= issue_fields[i*CLASS_W+SEQ_LSB+:SW];
      end else if (lm_evict_packet_valid[i]) begin
        if (named_packet[i])
          named_left_reg[i*NAMED_W+:NAMED_W] <= named_left_reg[i*NAMED_W+:NAMED_W] - 1'b1;
        else
          beyond_left_reg[i*BEYOND_W+:BEYOND_W] <= beyond_left_reg[i*BEYOND_W+:BEYOND_W] -
              covered[i*BEYOND_W+:BEYOND_W];
      end
    end
  end

  // a held command is read back from the walk state, whose counts stay as
  // issued until the first packet event
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_command
      assign po_walk_valid[g] = command_reg[g] || issue_walk[g];
      assign po_walk_queue[g*QW+:QW] = command_reg[g] ? walk_queue_reg[g*QW+:QW] :
          {issue_port[g*PW+:PW], issue_class[g*CLASS_ID_W+:CLASS_ID_W]};
      assign po_walk_named[g*NAMED_W+:NAMED_W] = command_reg[g] ?
          named_left_reg[g*NAMED_W+:NAMED_W] : issue_fields[g*CLASS_W+NAMED_LSB+:NAMED_W];
      assign po_walk_beyond[g*BEYOND_W+:BEYOND_W] = command_reg[g] ?
          beyond_left_reg[g*BEYOND_W+:BEYOND_W] : issue_beyond[g*BEYOND_W+:BEYOND_W];
      assign po_walk_first[g*CW+:CW] = command_reg[g] ? walk_first_reg[g*CW+:CW] :
          issue_fields[g*CLASS_W+FIRST_LSB+:CW];
      assign po_walk_seq[g*SW+:SW] = command_reg[g] ? walk_seq_reg[g*SW+:SW] :
          issue_fields[g*CLASS_W+SEQ_LSB+:SW];
    end
  endgenerate

  // queues under a walk, from the command handshake to the unlink
  reg [QUEUES-1:0] busy_queues;

  always @* begin
    busy_queues = {QUEUES{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (walking_reg[i])
        busy_queues = busy_queues | ({{(QUEUES - 1) {1'b0}}, 1'b1} << walk_queue_reg[i*QW+:QW]);
    end
  end

  assign po_queue_busy = busy_queues;

  // events and reports, one lane per walk
  reg [LANES-1:0] event_valid_reg;
  reg [LANES*QW-1:0] event_queue_reg;
  reg [LANES*CW-1:0] event_cell_reg;
  reg [LANES*NW-1:0] event_cells_reg;
  reg [LANES-1:0] event_beyond_reg;
  reg [LANES*COVERED_W-1:0] event_covered_reg;
  reg [LANES*SURPLUS_W-1:0] event_surplus_reg;

  always @(posedge clk) begin
    if (!rst_n) event_valid_reg <= {LANES{1'b0}};
    else event_valid_reg <= lm_evict_packet_valid;
  end

  always @(posedge clk) begin
    for (i = 0; i < LANES; i = i + 1) begin
      if (lm_evict_packet_valid[i]) begin
        event_queue_reg[i*QW+:QW] <= walk_queue_reg[i*QW+:QW];
        event_cell_reg[i*CW+:CW] <= lm_evict_packet_cell[i*CW+:CW];
        event_cells_reg[i*NW+:NW] <= lm_evict_packet_cells[i*NW+:NW];
        event_beyond_reg[i] <= !named_packet[i];
        event_covered_reg[i*COVERED_W+:COVERED_W] <= covered[i*BEYOND_W+:COVERED_W];
        event_surplus_reg[i*SURPLUS_W+:SURPLUS_W] <= surplus[i*BEYOND_W+:SURPLUS_W];
      end
    end
  end

  // run buffers, released packet by packet at the event
  wire [LANES-1:0] run_take = lm_evict_run_valid & po_evict_run_ready;
  wire free_handshake = po_free_valid && fc_po_free_ready;
  reg [LANE_W-1:0] free_pick;
  wire [LANES-1:0] release_pop = free_handshake ?
      ({{(LANES - 1) {1'b0}}, 1'b1} << free_pick) : {LANES{1'b0}};
  reg [LANES*RUN_COUNT_W-1:0] packet_runs_reg;
  reg [LANES*RUN_COUNT_W-1:0] released_reg;
  wire [LANES-1:0] run_empty;
  wire [LANES-1:0] run_full;
  wire [LANES*FW-1:0] run_head;
  wire [LANES-1:0] release_ready;
  // the counts are watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES*RUN_COUNT_W-1:0] run_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_runs_reg <= {(LANES * RUN_COUNT_W) {1'b0}};
      released_reg    <= {(LANES * RUN_COUNT_W) {1'b0}};
    end else begin
      for (i = 0; i < LANES; i = i + 1) begin
        if (lm_evict_packet_valid[i])
          packet_runs_reg[i*RUN_COUNT_W+:RUN_COUNT_W] <= {RUN_COUNT_W{1'b0}};
        else if (run_take[i])
          packet_runs_reg[i*RUN_COUNT_W+:RUN_COUNT_W] <=
              packet_runs_reg[i*RUN_COUNT_W+:RUN_COUNT_W] + 1'b1;
        released_reg[i*RUN_COUNT_W+:RUN_COUNT_W] <= released_reg[i*RUN_COUNT_W+:RUN_COUNT_W] +
            (lm_evict_packet_valid[i] ? packet_runs_reg[i*RUN_COUNT_W+:RUN_COUNT_W] :
            {RUN_COUNT_W{1'b0}}) - {{(RUN_COUNT_W - 1) {1'b0}}, release_pop[i]};
      end
    end
  end

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      sbm_fifo #(
          .WIDTH(FW),
          .DEPTH(RUN_DEPTH)
      ) u_run_buffer (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (run_take[g]),
          .push_data(lm_evict_run[g*FW+:FW]),
          .pop      (release_pop[g]),
          .pop_data (run_head[g*FW+:FW]),
          .empty    (run_empty[g]),
          .full     (run_full[g]),
          .count    (run_count[g*RUN_COUNT_W+:RUN_COUNT_W])
      );

      assign po_evict_run_ready[g] = !run_full[g];
      assign release_ready[g] = !run_empty[g] &&
          (released_reg[g*RUN_COUNT_W+:RUN_COUNT_W] != {RUN_COUNT_W{1'b0}});

      // idle lanes drive zeros
      assign m_evict_queue[g*QW+:QW] = event_valid_reg[g] ? event_queue_reg[g*QW+:QW] : {QW{1'b0}};
      assign m_evict_cell[g*CW+:CW] = event_valid_reg[g] ? event_cell_reg[g*CW+:CW] : {CW{1'b0}};
      assign m_evict_cells[g*NW+:NW] = event_valid_reg[g] ? event_cells_reg[g*NW+:NW] : {NW{1'b0}};
      assign po_report_covered[g*COVERED_W+:COVERED_W] = event_valid_reg[g] ?
          event_covered_reg[g*COVERED_W+:COVERED_W] : {COVERED_W{1'b0}};
      assign po_report_surplus[g*SURPLUS_W+:SURPLUS_W] = event_valid_reg[g] ?
          event_surplus_reg[g*SURPLUS_W+:SURPLUS_W] : {SURPLUS_W{1'b0}};
    end
  endgenerate

  assign m_evict_valid = event_valid_reg;
  assign po_report_valid = event_valid_reg;
  assign po_report_queue = m_evict_queue;
  assign po_report_beyond = event_valid_reg & event_beyond_reg;

  // released runs share the free port, the lanes taking turns. A lane whose
  // run is offered and not accepted stays picked, to hold the run.
  reg [LANE_W-1:0] free_turn_reg;
  reg free_hold_reg;
  reg [LANE_W-1:0] free_hold_lane_reg;
  reg [LANE_W-1:0] free_candidate;

  always @* begin
    free_pick = free_hold_lane_reg;
    free_candidate = free_turn_reg;
    if (!free_hold_reg) begin
      free_pick = free_turn_reg;
      for (i = LANES - 1; i >= 0; i = i - 1) begin
        free_candidate = free_turn_reg + i[LANE_W-1:0];
        if (release_ready[free_candidate]) free_pick = free_candidate;
      end
    end
  end

  assign po_free_valid = release_ready[free_pick];
  assign po_free_run   = run_head[free_pick*FW+:FW];

  always @(posedge clk) begin
    if (!rst_n) begin
      free_turn_reg      <= {LANE_W{1'b0}};
      free_hold_reg      <= 1'b0;
      free_hold_lane_reg <= {LANE_W{1'b0}};
    end else begin
      free_hold_reg      <= po_free_valid && !fc_po_free_ready;
      free_hold_lane_reg <= free_pick;
      if (free_handshake) free_turn_reg <= free_pick + 1'b1;
    end
  end

endmodule
