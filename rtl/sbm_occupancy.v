`include "sbm_defs.vh"

module sbm_occupancy #(
    parameter NUM_CELLS = 65536,
    parameter PUSHOUT   = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [64*($clog2(NUM_CELLS)+1)-1:0] dec_queue_len,
    input wire [64*($clog2(NUM_CELLS)+1)-1:0] dec_queue_elig,
    input wire [ 8*($clog2(NUM_CELLS)+1)-1:0] dec_port_len,
    input wire [  64*`SBM_WINDOW_COUNT_W-1:0] dec_window_pops,
    input wire [                        63:0] dec_region_open,
    input wire [  64*`SBM_REGION_CELLS_W-1:0] dec_region_cells,

    input wire [                    3:0] tr_append_valid,
    input wire [                    3:0] tr_append_last,
    input wire [                   23:0] tr_append_queue,
    input wire [                   55:0] tr_append_length,
    input wire [4*$clog2(NUM_CELLS)-1:0] tr_append_cell0,

    input wire [                 3:0] po_report_valid,
    input wire [                23:0] po_report_queue,
    input wire [                 3:0] po_report_beyond,
    input wire [4*`SBM_COVERED_W-1:0] po_report_covered,
    input wire [4*`SBM_SURPLUS_W-1:0] po_report_surplus,

    output wire [  `SBM_SURPLUS_W+1:0] occ_report_credit,
    output wire [                 3:0] occ_credit_valid,
    output wire [                23:0] occ_credit_queue,
    output wire [4*`SBM_SURPLUS_W-1:0] occ_credit_cells,

    input wire [63:0] lm_head_valid,
    input wire [64*7-1:0] lm_head_cells,

    input  wire [ 7:0] dq_start_req,
    input  wire [23:0] dq_start_class,
    output wire [ 7:0] occ_start_grant,
    output wire [ 7:0] occ_start_empty,

    output wire [ 7:0] occ_start_valid,
    output wire [47:0] occ_start_queue,
    output wire [55:0] occ_start_cells,
    output wire [ 7:0] occ_start_window,

    input wire [8*`SBM_RESV_W-1:0] csr_resv,

    output wire [64*($clog2(NUM_CELLS)+1)-1:0] occ_queue_len,
    output wire [64*($clog2(NUM_CELLS)+1)-1:0] occ_queue_elig,
    output wire [ 8*($clog2(NUM_CELLS)+1)-1:0] occ_port_len,

    output wire [ 64*`SBM_WINDOW_PACKETS*`SBM_PKT_CELLS_W-1:0] occ_window_cells,
    output wire [64*`SBM_WINDOW_PACKETS*$clog2(NUM_CELLS)-1:0] occ_window_first,
    output wire [                  64*`SBM_WINDOW_COUNT_W-1:0] occ_window_count,
    output wire [                           64*`SBM_SEQ_W-1:0] occ_commit_seq,

    output wire [   ($clog2(NUM_CELLS)+1)-1:0] occ_resv_total,
    output wire [64*($clog2(NUM_CELLS)+1)-1:0] occ_resv_own,

    output wire [63:0] m_queue_nonempty
);

  localparam CW = $clog2(NUM_CELLS);
  localparam NW = CW + 1;
  localparam PIPES = `SBM_PIPES;
  localparam PORTS = `SBM_PORTS;
  localparam CLASSES = `SBM_CLASSES;
  localparam QUEUES = `SBM_QUEUES;
  localparam PORT_W = `SBM_PORT_W;
  localparam CLASS_W = `SBM_CLASS_W;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam LEN_W = `SBM_LEN_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam RESV_W = `SBM_RESV_W;
  localparam ENTRIES = `SBM_WINDOW_PACKETS;
  localparam COUNT_W = `SBM_WINDOW_COUNT_W;
  localparam SEQ_W = `SBM_SEQ_W;
  localparam COVERED_W = `SBM_COVERED_W;
  localparam SURPLUS_W = `SBM_SURPLUS_W;
  localparam REGION_W = `SBM_REGION_CELLS_W;
  localparam LANES = 4;
  localparam ENTRY_W = CW + CELLS_W;
  localparam WINDOW_W = ENTRIES * ENTRY_W;
  localparam TRACK = `SBM_WINDOW_TRACK;
  localparam TRACK_COUNT_W = `SBM_TRACK_COUNT_W;
  localparam TRACK_INDEX_W = TRACK_COUNT_W - 1;
  localparam TRACK_W = TRACK * ENTRY_W;
  localparam [TRACK_COUNT_W-1:0] FULL_TRACK = TRACK;
  localparam [TRACK_COUNT_W-1:0] FULL_WINDOW = ENTRIES;

  // Running totals of the tracked list are as wide as its sum, so the sum is
  // the top total less the floor and needs no register of its own.
  localparam LIST_SUM_W = `SBM_TRACK_SUM_W;
  localparam TOTALS_W = TRACK * LIST_SUM_W;

  // moves of the tracked list, from four entries down (four pushes) to the window up
  localparam MOVES = ENTRIES + LANES + 1;

  // decision cycles with named packets tracked apart per queue
  localparam BATCHES = 4;
  localparam REGION_ENTRIES = 4;
  localparam REPORTS_W = 3;

  // a straddler's covered and uncovered cells together, and signed region totals
  localparam PAID_W = COVERED_W + 1;
  localparam SIGNED_W = NW + 1;

  // widths of the per-port sums and of the reservation total
  localparam PORT_SUM_W = RESV_W + 3;
  localparam PORT_SURPLUS_W = (NW < SURPLUS_W + CLASS_W) ? NW : SURPLUS_W + CLASS_W;

  localparam QLEN_BITS = QUEUES * NW;
  localparam PLEN_BITS = PORTS * NW;

  reg [    QLEN_BITS-1:0] len_reg;
  reg [    QLEN_BITS-1:0] elig_reg;
  reg [    PLEN_BITS-1:0] plen_reg;
  reg [       QUEUES-1:0] nonempty_reg;

  // a packet's first cell is the cell0 of its first beat
  reg [        PIPES-1:0] in_packet_reg;
  reg [     PIPES*CW-1:0] first_cell_reg;
  reg [        PIPES-1:0] commit_valid_reg;
  reg [PIPES*QUEUE_W-1:0] commit_queue_reg;
  reg [PIPES*CELLS_W-1:0] commit_cells_reg;
  reg [     PIPES*CW-1:0] commit_first_reg;

  always @(posedge clk) begin : commit_capture
    integer lane;
    reg [LEN_W-1:0] length;
    if (!rst_n) begin
      in_packet_reg    <= {PIPES{1'b0}};
      commit_valid_reg <= {PIPES{1'b0}};
    end else begin
      for (lane = 0; lane < PIPES; lane = lane + 1) begin
        if (tr_append_valid[lane]) in_packet_reg[lane] <= !tr_append_last[lane];
        if (tr_append_valid[lane] && !in_packet_reg[lane])
          first_cell_reg[lane*CW+:CW] <= tr_append_cell0[lane*CW+:CW];
      end
      commit_valid_reg <= tr_append_valid & tr_append_last;
    end
    for (lane = 0; lane < PIPES; lane = lane + 1) begin
      length = tr_append_length[lane*LEN_W+:LEN_W];
      commit_queue_reg[lane*QUEUE_W+:QUEUE_W] <= tr_append_queue[lane*QUEUE_W+:QUEUE_W];
      commit_cells_reg[lane*CELLS_W+:CELLS_W] <= `SBM_LENGTH_CELLS(length);
      commit_first_reg[lane*CW+:CW] <= in_packet_reg[lane] ? first_cell_reg[lane*CW+:CW] :
          tr_append_cell0[lane*CW+:CW];
    end
  end

  // eviction reports of beyond parts
  reg [          LANES-1:0] report_valid_reg;
  reg [  LANES*QUEUE_W-1:0] report_queue_reg;
  reg [LANES*SURPLUS_W-1:0] report_surplus_reg;

  always @(posedge clk) begin
    if (!rst_n) report_valid_reg <= {LANES{1'b0}};
    else report_valid_reg <= (PUSHOUT != 0) ? po_report_valid & po_report_beyond : {LANES{1'b0}};
  end

  always @(posedge clk) begin
    report_queue_reg   <= po_report_queue;
    report_surplus_reg <= po_report_surplus;
  end

  // Reports sorted by queue as they are registered, so that no queue selects
  // its lane in the update. One walk of a queue runs at a time, so at most one
  // lane reports a beyond part of a queue in a cycle.
  reg [   QUEUES*PAID_W-1:0] queue_paid_reg;
  reg [QUEUES*SURPLUS_W-1:0] queue_left_reg;
  reg [QUEUES*REPORTS_W-1:0] queue_named_reg;

  always @(posedge clk) begin : report_queues
    integer queue;
    integer lane;
    reg [COVERED_W-1:0] covered;
    reg [SURPLUS_W-1:0] left;
    reg [REPORTS_W-1:0] named;

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      covered = {COVERED_W{1'b0}};
      left = {SURPLUS_W{1'b0}};
      named = {REPORTS_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (po_report_valid[lane] && po_report_queue[lane*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0])
        begin
          if (po_report_beyond[lane]) begin
            covered = covered | po_report_covered[lane*COVERED_W+:COVERED_W];
            left = left | po_report_surplus[lane*SURPLUS_W+:SURPLUS_W];
          end else begin
            named = named + {{(REPORTS_W - 1) {1'b0}}, 1'b1};
          end
        end
      end
      if (!rst_n || PUSHOUT == 0) begin
        queue_paid_reg[queue*PAID_W+:PAID_W]        <= {PAID_W{1'b0}};
        queue_left_reg[queue*SURPLUS_W+:SURPLUS_W]  <= {SURPLUS_W{1'b0}};
        queue_named_reg[queue*REPORTS_W+:REPORTS_W] <= {REPORTS_W{1'b0}};
      end else begin
        queue_paid_reg[queue*PAID_W+:PAID_W] <= {{(PAID_W - COVERED_W) {1'b0}}, covered}
            + {{(PAID_W - SURPLUS_W) {1'b0}}, left};
        queue_left_reg[queue*SURPLUS_W+:SURPLUS_W] <= left;
        queue_named_reg[queue*REPORTS_W+:REPORTS_W] <= named;
      end
    end
  end

  // claimed regions, tracked lists, windows and commit counts
  wire [                  QUEUES-1:0] beyond_open;
  wire [               QLEN_BITS-1:0] beyond_cells;
  wire [               QLEN_BITS-1:0] below_cells;
  wire [QLEN_BITS*REGION_ENTRIES-1:0] region_owed;
  wire [QLEN_BITS*REGION_ENTRIES-1:0] region_below;
  wire [         QUEUES*WINDOW_W-1:0] window;
  wire [          QUEUES*COUNT_W-1:0] window_count;
  wire [    QUEUES*TRACK_COUNT_W-1:0] track_count;
  wire [       QUEUES*LIST_SUM_W-1:0] track_sum;
  wire [            QUEUES*SEQ_W-1:0] commit_seq;
  wire [                  QUEUES-1:0] head_named;

  // A straddler's uncovered cells go first to the outstanding beyond cells of
  // the later claims on its queue, this cycle's claims included, and only the
  // rest is surplus. The cells that the later claims cannot take are known
  // from registers, so the claims of the cycle only meet them in one compare.
  reg  [         LANES*SURPLUS_W-1:0] lane_credit;
  reg  [               SURPLUS_W+1:0] credit_total;
  reg  [        QUEUES*SURPLUS_W-1:0] queue_credit;
  reg  [               QLEN_BITS-1:0] queue_surplus;
  reg  [         QUEUES*REGION_W-1:0] queue_settled;
  reg  [                  QUEUES-1:0] straddler_report;

  always @* begin : straddler_credit
    integer queue;
    reg [NW-1:0] paid;
    reg [SURPLUS_W-1:0] left;
    reg [SURPLUS_W-1:0] need;
    reg [SURPLUS_W-1:0] surplus;
    reg [REGION_W-1:0] claimed;

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      left = queue_left_reg[queue*SURPLUS_W+:SURPLUS_W];
      paid = {{(NW - PAID_W) {1'b0}}, queue_paid_reg[queue*PAID_W+:PAID_W]};
      need = (paid > beyond_cells[queue*NW+:NW]) ?
          paid[SURPLUS_W-1:0] - beyond_cells[queue*NW+:SURPLUS_W] : {SURPLUS_W{1'b0}};
      claimed = dec_region_cells[queue*REGION_W+:REGION_W];

      // the larger of the claims and the need is what the queue's region settles
      if ({{(REGION_W - SURPLUS_W) {1'b0}}, need} > claimed) begin
        surplus = need - claimed[SURPLUS_W-1:0];
        queue_settled[queue*REGION_W+:REGION_W] = {{(REGION_W - SURPLUS_W) {1'b0}}, need};
      end else begin
        surplus = {SURPLUS_W{1'b0}};
        queue_settled[queue*REGION_W+:REGION_W] = claimed;
      end
      queue_credit[queue*SURPLUS_W+:SURPLUS_W] = left - surplus;
      queue_surplus[queue*NW+:NW] = {{(NW - SURPLUS_W) {1'b0}}, surplus};
    end
  end

  // apart from the credit, because the start grants read it and the loop reads the grants
  always @* begin : straddler_reports
    integer queue;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      straddler_report[queue] = (queue_left_reg[queue*SURPLUS_W+:SURPLUS_W] != {SURPLUS_W{1'b0}});
    end
  end

  always @* begin : lane_credits
    integer lane;
    reg [QUEUE_W-1:0] at;
    reg [SURPLUS_W-1:0] credit;

    credit_total = {(SURPLUS_W + 2) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      at = report_queue_reg[lane*QUEUE_W+:QUEUE_W];
      credit = queue_credit[at*SURPLUS_W+:SURPLUS_W];
      if (!report_valid_reg[lane]) credit = {SURPLUS_W{1'b0}};
      lane_credit[lane*SURPLUS_W+:SURPLUS_W] = credit;
      credit_total = credit_total + {2'b00, credit};
    end
  end

  assign occ_report_credit = credit_total;

  // credits to the push-out engine, which takes them off the next walks of the queue
  reg [          LANES-1:0] credit_valid_reg;
  reg [  LANES*QUEUE_W-1:0] credit_queue_reg;
  reg [LANES*SURPLUS_W-1:0] credit_cells_reg;

  always @(posedge clk) begin : credit_outputs
    integer lane;
    if (!rst_n) credit_valid_reg <= {LANES{1'b0}};
    else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        credit_valid_reg[lane] <= (lane_credit[lane*SURPLUS_W+:SURPLUS_W] != {SURPLUS_W{1'b0}});
      end
    end
    credit_queue_reg <= report_queue_reg;
    credit_cells_reg <= lane_credit;
  end

  assign occ_credit_valid = credit_valid_reg;
  assign occ_credit_queue = credit_queue_reg;
  assign occ_credit_cells = credit_cells_reg;

  // the head is tracked when nothing eligible lies below the tracked list
  reg [QUEUES-1:0] head_tracked;

  always @* begin : tracked_heads
    integer queue;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      head_tracked[queue] = (track_count[queue*TRACK_COUNT_W+:TRACK_COUNT_W] != {TRACK_COUNT_W{1'b0}})
          && ({{LIST_SUM_W{1'b0}}, elig_reg[queue*NW+:NW]} ==
              {{NW{1'b0}}, track_sum[queue*LIST_SUM_W+:LIST_SUM_W]});
    end
  end

  // start answers of each queue before the requests select them
  reg [QUEUES-1:0] head_ready;
  reg [QUEUES-1:0] head_empty;

  always @* begin : start_heads
    integer queue;
    reg [NW-1:0] head_cells;
    reg below;
    reg shown;

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      head_cells = {{(NW - CELLS_W) {1'b0}}, lm_head_cells[queue*CELLS_W+:CELLS_W]};
      below = !beyond_open[queue] || (head_cells <= below_cells[queue*NW+:NW]);
      shown = lm_head_valid[queue] && !head_named[queue];
      head_ready[queue] = (elig_reg[queue*NW+:NW] != {NW{1'b0}}) && shown && below &&
          !straddler_report[queue];
      head_empty[queue] = (elig_reg[queue*NW+:NW] == {NW{1'b0}}) ||
          (shown && !below && !straddler_report[queue]);
    end
  end

  // dequeue start grants from registers
  reg [        PORTS-1:0] grant;
  reg [        PORTS-1:0] empty;
  reg [PORTS*QUEUE_W-1:0] start_queue;
  reg [PORTS*CELLS_W-1:0] start_cells;
  reg [        PORTS-1:0] start_window;
  reg [        PORTS-1:0] start_tracked;

  always @* begin : start_grant
    integer port;
    reg [QUEUE_W-1:0] queue;

    for (port = 0; port < PORTS; port = port + 1) begin
      queue = {port[PORT_W-1:0], dq_start_class[port*CLASS_W+:CLASS_W]};
      grant[port] = dq_start_req[port] && head_ready[queue];
      empty[port] = dq_start_req[port] && head_empty[queue];
      start_queue[port*QUEUE_W+:QUEUE_W] = queue;
      start_cells[port*CELLS_W+:CELLS_W] = grant[port] ? lm_head_cells[queue*CELLS_W+:CELLS_W] :
          {CELLS_W{1'b0}};

      start_tracked[port] = grant[port] && head_tracked[queue];
      start_window[port] = start_tracked[port]
          && (track_count[queue*TRACK_COUNT_W+:TRACK_COUNT_W] <= FULL_WINDOW);
    end
  end

  assign occ_start_grant  = grant;
  assign occ_start_empty  = empty;
  assign occ_start_valid  = grant;
  assign occ_start_queue  = start_queue;
  assign occ_start_cells  = start_cells;
  assign occ_start_window = (PUSHOUT != 0) ? start_window : {PORTS{1'b0}};

  // each queue's own start, decoded without the port's queue select
  reg [QUEUES-1:0] queue_start;

  always @* begin : queue_starts
    integer queue;
    reg [PORT_W-1:0] port;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      port = queue[QUEUE_W-1:CLASS_W];
      queue_start[queue] = dq_start_req[port] && head_ready[queue] &&
          (dq_start_class[port*CLASS_W+:CLASS_W] == queue[CLASS_W-1:0]);
    end
  end

  // commits and straddler surplus after the decisions
  reg [QLEN_BITS-1:0] len_next;
  reg [QLEN_BITS-1:0] elig_next;
  reg [PLEN_BITS-1:0] plen_next;

  always @* begin : count_update
    integer queue;
    integer lane;
    integer port;
    reg [NW-1:0] surplus;
    reg [NW-1:0] committed;
    integer pair;
    reg [PORT_SURPLUS_W-1:0] pairs[0:CLASSES/2-1];
    reg [PORT_SURPLUS_W-1:0] port_surplus;

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      surplus   = queue_surplus[queue*NW+:NW];
      committed = {NW{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (commit_valid_reg[lane] && commit_queue_reg[lane*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0])
          committed = committed
              + {{(NW - CELLS_W) {1'b0}}, commit_cells_reg[lane*CELLS_W+:CELLS_W]};
      end
      len_next[queue*NW+:NW]  = dec_queue_len[queue*NW+:NW] - surplus;
      elig_next[queue*NW+:NW] = dec_queue_elig[queue*NW+:NW] + committed - surplus;
    end

    // the surplus of a port's classes as a tree
    for (port = 0; port < PORTS; port = port + 1) begin
      for (pair = 0; pair < CLASSES / 2; pair = pair + 1) begin
        pairs[pair] = {
          {(PORT_SURPLUS_W - SURPLUS_W) {1'b0}},
          queue_surplus[(port*CLASSES+2*pair)*NW+:SURPLUS_W]
        } + {
          {(PORT_SURPLUS_W - SURPLUS_W) {1'b0}},
          queue_surplus[(port*CLASSES+2*pair+1)*NW+:SURPLUS_W]
        };
      end
      port_surplus = (pairs[0] + pairs[1]) + (pairs[2] + pairs[3]);
      plen_next[port*NW+:NW] = dec_port_len[port*NW+:NW]
          - {{(NW - PORT_SURPLUS_W) {1'b0}}, port_surplus};
    end
  end

  genvar queue_index;
  generate
    if (PUSHOUT != 0) begin : g_windows
      for (queue_index = 0; queue_index < QUEUES; queue_index = queue_index + 1) begin : g_queue
        reg [TRACK_W-1:0] track_reg;
        reg [TOTALS_W-1:0] track_total_reg;
        reg [TRACK_COUNT_W-1:0] track_count_reg;
        reg [LIST_SUM_W-1:0] floor_reg;
        reg [COUNT_W-1:0] count_reg;
        reg [NW-1:0] beyond_reg;
        reg [REGION_ENTRIES*NW-1:0] below_reg;
        reg [REGION_ENTRIES*NW-1:0] owed_total_reg;
        reg [REGION_ENTRIES-1:0] owing_reg;
        reg [SEQ_W-1:0] seq_reg;

        localparam [QUEUE_W-1:0] QUEUE = queue_index;
        wire [COUNT_W-1:0] pops = dec_window_pops[queue_index*COUNT_W+:COUNT_W];
        wire start_here = queue_start[queue_index];
        wire dropped = start_here && head_tracked[queue_index];
        wire [NW-1:0] surplus = queue_surplus[queue_index*NW+:NW];
        wire [NW-1:0] head_cells = {
          {(NW - CELLS_W) {1'b0}}, lm_head_cells[queue_index*CELLS_W+:CELLS_W]
        };
        wire [NW-1:0] lowered = head_cells + surplus;

        reg [TRACK_W-1:0] track_next;
        reg [TOTALS_W-1:0] track_total_next;
        reg [TRACK_COUNT_W-1:0] track_count_next;
        reg [LIST_SUM_W-1:0] floor_next;
        reg [COUNT_W-1:0] count_next;
        reg [NW-1:0] beyond_next;
        reg [REGION_ENTRIES*NW-1:0] below_next;
        reg [REGION_ENTRIES*NW-1:0] owed_total_next;
        reg [REGION_ENTRIES-1:0] owing_next;
        reg [SEQ_W-1:0] seq_next;

        // this cycle's commits in pipe order, newest first, with their cells summed from the oldest
        reg [2:0] pushes;
        reg [LANES*ENTRY_W-1:0] pushed_entries;
        reg [LANES*LIST_SUM_W-1:0] pushed_sums;

        always @* begin : push_update
          integer lane;
          reg [LIST_SUM_W-1:0] pushed;
          pushes = 3'd0;
          pushed = {LIST_SUM_W{1'b0}};
          pushed_entries = {LANES * ENTRY_W{1'b0}};
          pushed_sums = {LANES * LIST_SUM_W{1'b0}};
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (commit_valid_reg[lane] && commit_queue_reg[lane*QUEUE_W+:QUEUE_W] == QUEUE) begin
              pushed = pushed + {{(LIST_SUM_W - CELLS_W) {1'b0}}, commit_cells_reg[lane*CELLS_W+:CELLS_W]};
              pushed_entries = {
                pushed_entries[(LANES-1)*ENTRY_W-1:0],
                commit_cells_reg[lane*CELLS_W+:CELLS_W],
                commit_first_reg[lane*CW+:CW]
              };
              pushed_sums = {pushed_sums[(LANES-1)*LIST_SUM_W-1:0], pushed};
              pushes = pushes + 3'd1;
            end
          end
          seq_next = seq_reg + {{(SEQ_W - 3) {1'b0}}, pushes};
        end

        // Entry i of the next list is entry i + pops - pushes of this one. The
        // move is decoded from the pops and the registered pushes, so the list
        // waits for the pops through one select only.
        reg [MOVES-1:0] move;

        always @* begin : move_select
          integer offset;
          integer pushed_count;
          integer popped_count;
          for (offset = 0; offset < MOVES; offset = offset + 1) begin
            move[offset] = 1'b0;
            for (pushed_count = 0; pushed_count <= LANES; pushed_count = pushed_count + 1) begin
              popped_count = offset + pushed_count - LANES;
              if (popped_count >= 0 && popped_count <= ENTRIES)
                move[offset] = move[offset] || (pushes == pushed_count[2:0] &&
                    pops == popped_count[COUNT_W-1:0]);
            end
          end
        end

        // starts leave from the bottom, claims from the top
        always @* begin : track_update
          integer entry;
          integer offset;
          integer source;
          reg [TRACK_COUNT_W-1:0] popped_entries;
          reg [TRACK_COUNT_W-1:0] dropped_entries;
          reg [TRACK_COUNT_W-1:0] kept;
          reg [TRACK_INDEX_W-1:0] bottom;
          reg [LIST_SUM_W-1:0] floor;
          reg [LIST_SUM_W-1:0] running;
          reg [LIST_SUM_W-1:0] fallen;
          reg [ENTRY_W-1:0] moved;
          reg [LIST_SUM_W-1:0] moved_total;

          // one move of the list, then the pushes on top
          for (entry = 0; entry < TRACK; entry = entry + 1) begin
            moved = {ENTRY_W{1'b0}};
            moved_total = {LIST_SUM_W{1'b0}};
            for (offset = 0; offset < MOVES; offset = offset + 1) begin
              source = entry + offset - LANES;
              if (source >= 0 && source < TRACK && move[offset]) begin
                moved = moved | track_reg[source*ENTRY_W+:ENTRY_W];
                moved_total = moved_total | track_total_reg[source*LIST_SUM_W+:LIST_SUM_W];
              end
            end
            track_next[entry*ENTRY_W+:ENTRY_W] = moved;
            track_total_next[entry*LIST_SUM_W+:LIST_SUM_W] = moved_total;
          end

          // the newest entry below a full list
          fallen = {LIST_SUM_W{1'b0}};
          for (offset = 0; offset < MOVES; offset = offset + 1) begin
            source = TRACK + offset - LANES;
            if (source < TRACK && move[offset])
              fallen = fallen | track_total_reg[source*LIST_SUM_W+:LIST_SUM_W];
          end

          popped_entries = {{(TRACK_COUNT_W - COUNT_W) {1'b0}}, pops};
          dropped_entries = {{(TRACK_COUNT_W - 1) {1'b0}}, dropped};
          bottom = track_count_reg[TRACK_INDEX_W-1:0] - {{(TRACK_INDEX_W - 1) {1'b0}}, 1'b1};
          floor = dropped ? track_total_reg[bottom*LIST_SUM_W+:LIST_SUM_W] : floor_reg;
          running = (track_count_reg - dropped_entries > popped_entries) ?
              track_total_reg[popped_entries[TRACK_INDEX_W-1:0]*LIST_SUM_W+:LIST_SUM_W] : floor;
          kept = track_count_reg - dropped_entries - popped_entries;

          // a new region takes every entry under the window
          if (dec_region_open[queue_index]) begin
            kept  = {TRACK_COUNT_W{1'b0}};
            floor = running;
          end

          for (entry = 0; entry < LANES; entry = entry + 1) begin
            if (entry < pushes) begin
              track_next[entry*ENTRY_W+:ENTRY_W] = pushed_entries[entry*ENTRY_W+:ENTRY_W];
              track_total_next[entry*LIST_SUM_W+:LIST_SUM_W] =
                  running + pushed_sums[entry*LIST_SUM_W+:LIST_SUM_W];
            end
          end

          // the bottom entries leave a full list, the newest of them gives the floor
          track_count_next = kept + {{(TRACK_COUNT_W - 3) {1'b0}}, pushes};
          if (track_count_next > FULL_TRACK) begin
            floor = fallen;
            track_count_next = FULL_TRACK;
          end
          floor_next = floor;

          // the window is the top of the list
          if (track_count_next > FULL_WINDOW) count_next = FULL_WINDOW[COUNT_W-1:0];
          else count_next = track_count_next[COUNT_W-1:0];
        end

        // One entry per group of claims, oldest first, each with the cells its
        // claims still owe and the eligible cells under them. A claim merges every
        // entry whose count is not below its own, so the counts never fall from
        // the oldest entry to the newest and the oldest one holds the smallest.
        // Each entry holds the cells owed by it and every older entry, so a cover
        // or credit paid from the oldest entry is one subtract from every total.
        always @* begin : region_update
          integer entry;
          integer moved_by;
          reg [SIGNED_W-1:0] paid;
          reg [SIGNED_W-1:0] reduced[0:REGION_ENTRIES-1];
          reg [SIGNED_W-1:0] whole;
          reg [SIGNED_W-1:0] owed_total;
          reg [NW-1:0] whole_total;
          reg [NW-1:0] claimed_below;
          reg [NW-1:0] under;
          reg [NW-1:0] idle_below;
          reg [NW-1:0] start_below;
          reg [REGION_ENTRIES:0] held;
          reg [REGION_ENTRIES-1:0] owing;
          reg [REGION_ENTRIES*NW-1:0] totals;
          reg [REGION_ENTRIES*NW-1:0] belows;
          reg [REGION_ENTRIES:0] cleared;
          reg open;
          reg repaid;
          reg whole_repaid;
          reg use_whole;
          reg idle_under;
          reg start_under;

          // covers and the straddler's cells, and the cycle's claims on top
          paid = {{(SIGNED_W - PAID_W) {1'b0}}, queue_paid_reg[queue_index*PAID_W+:PAID_W]};
          for (entry = 0; entry < REGION_ENTRIES; entry = entry + 1) begin
            reduced[entry] = {1'b0, owed_total_reg[entry*NW+:NW]} - paid;
          end
          whole = reduced[REGION_ENTRIES-1]
              + {{(SIGNED_W - REGION_W) {1'b0}}, queue_settled[queue_index*REGION_W+:REGION_W]};
          beyond_next = beyond_reg - paid[NW-1:0]
              + {{(NW - REGION_W) {1'b0}}, queue_settled[queue_index*REGION_W+:REGION_W]};

          // the cycle's claims keep the entries that lie under them, after the start
          open = dec_region_open[queue_index];
          claimed_below = dec_queue_elig[queue_index*NW+:NW];
          // both cases of the start are formed, and the start picks one
          held[0] = 1'b1;
          for (entry = 0; entry < REGION_ENTRIES; entry = entry + 1) begin
            under = below_reg[entry*NW+:NW] - head_cells;
            idle_under = below_reg[entry*NW+:NW] < claimed_below;
            start_under = under < claimed_below;
            held[entry+1] = held[entry] && owing_reg[entry] && (start_here ? start_under : idle_under);
          end

          // the merged entry and those above it owe the whole, the kept ones their own
          whole_repaid = whole[SIGNED_W-1] || (whole == {SIGNED_W{1'b0}});
          whole_total  = whole_repaid ? {NW{1'b0}} : whole[NW-1:0];
          for (entry = 0; entry < REGION_ENTRIES; entry = entry + 1) begin
            owed_total = reduced[entry] + {1'b0, surplus};
            repaid = owed_total[SIGNED_W-1] || (owed_total == {SIGNED_W{1'b0}});
            use_whole = open && (!held[entry+1] || entry == REGION_ENTRIES - 1);
            totals[entry*NW+:NW] = use_whole ? whole_total :
                repaid ? {NW{1'b0}} : owed_total[NW-1:0];
            owing[entry] = (open ? held[entry] : owing_reg[entry]) &&
                !(use_whole ? whole_repaid : repaid);

            // surplus lowers every count
            idle_below = (below_reg[entry*NW+:NW] > surplus) ?
                below_reg[entry*NW+:NW] - surplus : {NW{1'b0}};
            start_below = (below_reg[entry*NW+:NW] > lowered) ?
                below_reg[entry*NW+:NW] - lowered : {NW{1'b0}};
            if (open && held[entry] && !held[entry+1])
              belows[entry*NW+:NW] = (claimed_below > surplus) ? claimed_below - surplus : {NW{1'b0}};
            else if (open && !held[entry]) belows[entry*NW+:NW] = {NW{1'b0}};
            else if (owing_reg[entry] && start_here) belows[entry*NW+:NW] = start_below;
            else belows[entry*NW+:NW] = idle_below;
          end

          // paid entries leave from the front
          cleared[0] = 1'b1;
          for (entry = 0; entry < REGION_ENTRIES; entry = entry + 1) begin
            cleared[entry+1] = cleared[entry] && !owing[entry];
          end
          owed_total_next = {REGION_ENTRIES{totals[(REGION_ENTRIES-1)*NW+:NW]}};
          below_next = {REGION_ENTRIES * NW{1'b0}};
          owing_next = {REGION_ENTRIES{1'b0}};
          for (moved_by = 0; moved_by <= REGION_ENTRIES; moved_by = moved_by + 1) begin
            if (cleared[moved_by] && (moved_by == REGION_ENTRIES || !cleared[moved_by+1])) begin
              for (entry = 0; entry + moved_by < REGION_ENTRIES; entry = entry + 1) begin
                owed_total_next[entry*NW+:NW] = totals[(entry+moved_by)*NW+:NW];
                below_next[entry*NW+:NW] = belows[(entry+moved_by)*NW+:NW];
                owing_next[entry] = owing[entry+moved_by];
              end
            end
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            track_count_reg <= {TRACK_COUNT_W{1'b0}};
            floor_reg       <= {LIST_SUM_W{1'b0}};
            count_reg       <= {COUNT_W{1'b0}};
            beyond_reg      <= {NW{1'b0}};
            below_reg       <= {REGION_ENTRIES * NW{1'b0}};
            owed_total_reg  <= {REGION_ENTRIES * NW{1'b0}};
            owing_reg       <= {REGION_ENTRIES{1'b0}};
            seq_reg         <= {SEQ_W{1'b0}};
          end else begin
            track_count_reg <= track_count_next;
            floor_reg       <= floor_next;
            count_reg       <= count_next;
            beyond_reg      <= beyond_next;
            below_reg       <= below_next;
            owed_total_reg  <= owed_total_next;
            owing_reg       <= owing_next;
            seq_reg         <= seq_next;
          end
        end

        // entries above the count are never read
        always @(posedge clk) begin
          track_reg <= track_next;
          track_total_reg <= track_total_next;
        end

        // named packets not yet reported, one batch per decision cycle, oldest first
        reg [BATCHES*NW-1:0] batch_count_reg;
        reg [BATCHES*NW-1:0] batch_below_reg;
        reg [BATCHES*NW-1:0] batch_count_next;
        reg [BATCHES*NW-1:0] batch_below_next;

        // Each batch holds the eligible cells below its oldest packet. A batch
        // that finds every slot used joins the newest one, which only delays starts.
        always @* begin : named_update
          integer batch;
          integer moved_by;
          reg [NW-1:0] left;
          reg [NW-1:0] cells;
          reg [NW-1:0] cells_idle;
          reg [NW-1:0] cells_started;
          reg [NW-1:0] idle_taken;
          reg [NW-1:0] start_taken;
          reg [REPORTS_W-1:0] unreported;
          reg [REPORTS_W-1:0] retired;
          reg [BATCHES*NW-1:0] counts;
          reg [BATCHES*NW-1:0] belows;
          reg [BATCHES-1:0] vacant;
          reg [BATCHES-1:0] vacant_next;
          reg [BATCHES:0] cleared;
          reg placed;

          left = dec_queue_elig[queue_index*NW+:NW] - surplus;

          // starts below, a straddler below, claims from the top, with both cases of the start
          for (batch = 0; batch < BATCHES; batch = batch + 1) begin
            if (batch_below_reg[batch*NW+:NW] >= below_reg[0+:NW]) begin
              idle_taken  = surplus;
              start_taken = lowered;
            end else begin
              idle_taken  = {NW{1'b0}};
              start_taken = head_cells;
            end
            cells_idle = (batch_below_reg[batch*NW+:NW] > idle_taken) ?
                batch_below_reg[batch*NW+:NW] - idle_taken : {NW{1'b0}};
            cells_started = (batch_below_reg[batch*NW+:NW] > start_taken) ?
                batch_below_reg[batch*NW+:NW] - start_taken : {NW{1'b0}};
            cells = start_here ? cells_started : cells_idle;
            if (cells > left) cells = left;
            belows[batch*NW+:NW] = cells;
          end

          // reports retire the oldest batches, claims of two lanes may share a cycle
          unreported = queue_named_reg[queue_index*REPORTS_W+:REPORTS_W];
          counts = batch_count_reg;
          for (batch = 0; batch < BATCHES; batch = batch + 1) begin
            vacant[batch] = (counts[batch*NW+:NW] <= {{(NW - REPORTS_W) {1'b0}}, unreported});
            retired = (counts[batch*NW+:NW] < {{(NW - REPORTS_W) {1'b0}}, unreported}) ?
                counts[batch*NW+:REPORTS_W] : unreported;
            counts[batch*NW+:NW] = counts[batch*NW+:NW] - {{(NW - REPORTS_W) {1'b0}}, retired};
            unreported = unreported - retired;
          end

          // emptied batches leave from the front
          cleared[0] = 1'b1;
          for (batch = 0; batch < BATCHES; batch = batch + 1) begin
            cleared[batch+1] = cleared[batch] && vacant[batch];
          end
          batch_count_next = {BATCHES * NW{1'b0}};
          batch_below_next = {BATCHES * NW{1'b0}};
          vacant_next = {BATCHES{1'b1}};
          for (moved_by = 0; moved_by <= BATCHES; moved_by = moved_by + 1) begin
            if (cleared[moved_by] && (moved_by == BATCHES || !cleared[moved_by+1])) begin
              for (batch = 0; batch + moved_by < BATCHES; batch = batch + 1) begin
                batch_count_next[batch*NW+:NW] = counts[(batch+moved_by)*NW+:NW];
                batch_below_next[batch*NW+:NW] = belows[(batch+moved_by)*NW+:NW];
                vacant_next[batch] = vacant[batch+moved_by];
              end
            end
          end

          // this cycle's named packets lie above every eligible cell left
          placed = 1'b0;
          if (pops != {COUNT_W{1'b0}}) begin
            for (batch = 0; batch < BATCHES; batch = batch + 1) begin
              if (!placed && vacant_next[batch]) begin
                batch_count_next[batch*NW+:NW] = {{(NW - COUNT_W) {1'b0}}, pops};
                batch_below_next[batch*NW+:NW] = left;
                placed = 1'b1;
              end
            end
            if (!placed)
              batch_count_next[(BATCHES-1)*NW+:NW] = batch_count_next[(BATCHES-1)*NW+:NW] +
                  {{(NW - COUNT_W) {1'b0}}, pops};
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            batch_count_reg <= {BATCHES * NW{1'b0}};
            batch_below_reg <= {BATCHES * NW{1'b0}};
          end else begin
            batch_count_reg <= batch_count_next;
            batch_below_reg <= batch_below_next;
          end
        end

        // the head registers then hold the oldest named packet
        assign head_named[queue_index] = (batch_count_reg[0+:NW] != {NW{1'b0}}) &&
            (batch_below_reg[0+:NW] == {NW{1'b0}});

        // each entry's own owed cells, for the bound checker
        genvar region_index;
        for (
            region_index = 0; region_index < REGION_ENTRIES; region_index = region_index + 1
        ) begin : g_region
          if (region_index == 0) begin : g_oldest
            assign region_owed[(queue_index*REGION_ENTRIES)*NW+:NW] = owed_total_reg[0+:NW];
          end else begin : g_newer
            assign region_owed[(queue_index*REGION_ENTRIES+region_index)*NW+:NW] =
                owed_total_reg[region_index*NW+:NW] - owed_total_reg[(region_index-1)*NW+:NW];
          end
        end

        assign window[queue_index*WINDOW_W+:WINDOW_W] = track_reg[WINDOW_W-1:0];
        assign window_count[queue_index*COUNT_W+:COUNT_W] = count_reg;
        assign track_count[queue_index*TRACK_COUNT_W+:TRACK_COUNT_W] = track_count_reg;
        assign track_sum[queue_index*LIST_SUM_W+:LIST_SUM_W] = track_total_reg[0+:LIST_SUM_W] - floor_reg;
        assign beyond_open[queue_index] = (beyond_reg != {NW{1'b0}});
        assign beyond_cells[queue_index*NW+:NW] = beyond_reg;
        assign below_cells[queue_index*NW+:NW] = below_reg[0+:NW];
        assign region_below[queue_index*REGION_ENTRIES*NW+:REGION_ENTRIES*NW] = below_reg;
        assign commit_seq[queue_index*SEQ_W+:SEQ_W] = seq_reg;
      end
    end else begin : g_no_windows
      assign window       = {QUEUES{{WINDOW_W{1'b0}}}};
      assign window_count = {QUEUES * COUNT_W{1'b0}};
      assign track_count  = {QUEUES * TRACK_COUNT_W{1'b0}};
      assign track_sum    = {QUEUES * LIST_SUM_W{1'b0}};
      assign beyond_open  = {QUEUES{1'b0}};
      assign beyond_cells = {QLEN_BITS{1'b0}};
      assign below_cells  = {QLEN_BITS{1'b0}};
      assign region_owed  = {QLEN_BITS * REGION_ENTRIES{1'b0}};
      assign region_below = {QLEN_BITS * REGION_ENTRIES{1'b0}};
      assign commit_seq   = {QUEUES * SEQ_W{1'b0}};
      assign head_named   = {QUEUES{1'b0}};

      // the threshold build takes no claims
      wire unused_claims = ^{dec_window_pops, dec_region_open, dec_region_cells, commit_first_reg,
                             queue_named_reg, queue_settled, queue_start};
    end
  endgenerate

  // window fields for the loop
  genvar entry_index;
  generate
    for (queue_index = 0; queue_index < QUEUES; queue_index = queue_index + 1) begin : g_fields
      for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin : g_entry
        assign occ_window_first[(queue_index*ENTRIES+entry_index)*CW+:CW] =
            window[queue_index*WINDOW_W+entry_index*ENTRY_W+:CW];
        assign occ_window_cells[(queue_index*ENTRIES+entry_index)*CELLS_W+:CELLS_W] =
            window[queue_index*WINDOW_W+entry_index*ENTRY_W+CW+:CELLS_W];
      end
    end
  endgenerate

  assign occ_window_count = window_count;
  assign occ_commit_seq   = commit_seq;

  reg [QUEUES-1:0] nonempty_next;

  always @* begin : nonempty
    integer queue;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      nonempty_next[queue] = (elig_next[queue*NW+:NW] != {NW{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      len_reg      <= {QLEN_BITS{1'b0}};
      elig_reg     <= {QLEN_BITS{1'b0}};
      plen_reg     <= {PLEN_BITS{1'b0}};
      nonempty_reg <= {QUEUES{1'b0}};
    end else begin
      len_reg      <= len_next;
      elig_reg     <= elig_next;
      plen_reg     <= plen_next;
      nonempty_reg <= nonempty_next;
    end
  end

  // held-back reservation total of decision cycle X, from len of S(X-4)
  reg [  CLASSES*RESV_W-1:0] resv_used_reg;
  reg [  CLASSES*RESV_W-1:0] resv_lag_reg;
  reg [       QLEN_BITS-1:0] unused_reg;
  reg [       QLEN_BITS-1:0] own_reg;
  reg [PORTS*PORT_SUM_W-1:0] port_unused_reg;
  reg [              NW-1:0] total_reg;

  reg [       QLEN_BITS-1:0] unused;
  reg [PORTS*PORT_SUM_W-1:0] port_unused;
  reg [              NW-1:0] total;

  // Each share comes from one subtract, and the eight shares of a port are
  // added in carry-save form, so the port sum has one carry chain.
  function [2*PORT_SUM_W-1:0] compress;
    input [PORT_SUM_W-1:0] first;
    input [PORT_SUM_W-1:0] second;
    input [PORT_SUM_W-1:0] third;
    reg [PORT_SUM_W-2:0] carries;
    begin
      carries = (first[PORT_SUM_W-2:0] & second[PORT_SUM_W-2:0])
          | (first[PORT_SUM_W-2:0] & third[PORT_SUM_W-2:0])
          | (second[PORT_SUM_W-2:0] & third[PORT_SUM_W-2:0]);
      compress = {carries, 1'b0, first ^ second ^ third};
    end
  endfunction

  always @* begin : reservation_total
    integer queue;
    integer port;
    integer pair;
    reg [PORT_SUM_W:0] difference;
    reg [PORT_SUM_W-1:0] shares[0:CLASSES-1];
    reg [2*PORT_SUM_W-1:0] low;
    reg [2*PORT_SUM_W-1:0] high;
    reg [2*PORT_SUM_W-1:0] inner;
    reg [2*PORT_SUM_W-1:0] outer;
    reg [2*PORT_SUM_W-1:0] joined;
    reg [2*PORT_SUM_W-1:0] last;
    reg [NW-1:0] port_pairs[0:PORTS/2-1];

    for (port = 0; port < PORTS; port = port + 1) begin
      for (queue = 0; queue < CLASSES; queue = queue + 1) begin
        difference = {{(PORT_SUM_W + 1 - RESV_W) {1'b0}}, resv_lag_reg[queue*RESV_W+:RESV_W]}
            - {{(PORT_SUM_W + 1 - NW) {1'b0}}, len_reg[(port*CLASSES+queue)*NW+:NW]};
        shares[queue] = difference[PORT_SUM_W] ? {PORT_SUM_W{1'b0}} : difference[PORT_SUM_W-1:0];
        unused[(port*CLASSES+queue)*NW+:NW] = shares[queue][NW-1:0];
      end

      // eight rows to two
      low = compress(shares[0], shares[1], shares[2]);
      high = compress(shares[3], shares[4], shares[5]);
      inner = compress(low[0+:PORT_SUM_W], low[PORT_SUM_W+:PORT_SUM_W], high[0+:PORT_SUM_W]);
      outer = compress(high[PORT_SUM_W+:PORT_SUM_W], shares[6], shares[7]);
      joined = compress(inner[0+:PORT_SUM_W], inner[PORT_SUM_W+:PORT_SUM_W], outer[0+:PORT_SUM_W]);
      last = compress(joined[0+:PORT_SUM_W], joined[PORT_SUM_W+:PORT_SUM_W],
                      outer[PORT_SUM_W+:PORT_SUM_W]);
      port_unused[port*PORT_SUM_W+:PORT_SUM_W] = last[0+:PORT_SUM_W] + last[PORT_SUM_W+:PORT_SUM_W];
    end

    for (pair = 0; pair < PORTS / 2; pair = pair + 1) begin
      port_pairs[pair] = port_unused_reg[2*pair*PORT_SUM_W+:NW]
          + port_unused_reg[(2*pair+1)*PORT_SUM_W+:NW];
    end
    total = (port_pairs[0] + port_pairs[1]) + (port_pairs[2] + port_pairs[3]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      resv_used_reg   <= {CLASSES * RESV_W{1'b0}};
      resv_lag_reg    <= {CLASSES * RESV_W{1'b0}};
      unused_reg      <= {QLEN_BITS{1'b0}};
      own_reg         <= {QLEN_BITS{1'b0}};
      port_unused_reg <= {PORTS * PORT_SUM_W{1'b0}};
      total_reg       <= {NW{1'b0}};
    end else begin
      resv_used_reg   <= csr_resv;
      resv_lag_reg    <= resv_used_reg;
      port_unused_reg <= port_unused;
      unused_reg      <= unused;
      own_reg         <= unused_reg;
      total_reg       <= total;
    end
  end

  assign occ_queue_len    = len_reg;
  assign occ_queue_elig   = elig_reg;
  assign occ_port_len     = plen_reg;
  assign occ_resv_total   = total_reg;
  assign occ_resv_own     = own_reg;
  assign m_queue_nonempty = nonempty_reg;

  // region entries and the lanes' uncovered cells are read only by the bound checker
  wire unused_region = ^{region_owed, region_below, report_surplus_reg};

endmodule
