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
  localparam SHIFT_W = COUNT_W;
  localparam [SHIFT_W-1:0] LANE_SHIFT = LANES;
  localparam MOVED_ENTRIES = TRACK + LANES;
  localparam TRACK_SUM_W = `SBM_TRACK_SUM_W;
  localparam SUM_W = `SBM_WINDOW_SUM_W;
  localparam TRACK_W = TRACK * ENTRY_W;
  localparam TOTALS_W = TRACK * SUM_W;
  localparam [TRACK_COUNT_W-1:0] FULL_TRACK = TRACK;
  localparam [TRACK_COUNT_W-1:0] FULL_WINDOW = ENTRIES;

  // decision cycles with named packets tracked apart per queue
  localparam BATCHES = 4;
  localparam REGION_ENTRIES = 4;
  localparam ENTRY_COUNT_W = 3;

  // widths of the per-port sums and of the reservation total
  localparam PORT_SUM_W = RESV_W + 3;
  localparam TOTAL_W = RESV_W + 6;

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
  reg [LANES*COVERED_W-1:0] report_covered_reg;
  reg [LANES*SURPLUS_W-1:0] report_surplus_reg;

  reg [          LANES-1:0] report_named_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      report_valid_reg <= {LANES{1'b0}};
      report_named_reg <= {LANES{1'b0}};
    end else begin
      report_valid_reg <= (PUSHOUT != 0) ? po_report_valid & po_report_beyond : {LANES{1'b0}};
      report_named_reg <= (PUSHOUT != 0) ? po_report_valid & ~po_report_beyond : {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    report_queue_reg   <= po_report_queue;
    report_covered_reg <= po_report_covered;
    report_surplus_reg <= po_report_surplus;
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
  wire [      QUEUES*TRACK_SUM_W-1:0] track_sum;
  wire [            QUEUES*SEQ_W-1:0] commit_seq;
  wire [                  QUEUES-1:0] head_named;

  // A straddler's uncovered cells go first to the outstanding beyond cells of
  // the later claims on its queue, this cycle's claims included, and only the
  // rest is surplus. One walk of a queue runs at a time, so at most one lane
  // reports a queue in a cycle.
  reg  [         LANES*SURPLUS_W-1:0] lane_credit;
  reg  [               SURPLUS_W+1:0] credit_total;
  reg  [        QUEUES*SURPLUS_W-1:0] queue_credit;
  reg  [               QLEN_BITS-1:0] queue_surplus;
  reg  [                  QUEUES-1:0] straddler_report;

  always @* begin : straddler_credit
    integer lane;
    integer queue;
    reg [QUEUE_W-1:0] at;
    reg [NW-1:0] later;
    reg [SURPLUS_W-1:0] leftover;
    reg [SURPLUS_W-1:0] credit;

    credit_total = {(SURPLUS_W + 2) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      at = report_queue_reg[lane*QUEUE_W+:QUEUE_W];
      leftover = report_surplus_reg[lane*SURPLUS_W+:SURPLUS_W];
      later = beyond_cells[at*NW+:NW]
          - {{(NW - COVERED_W) {1'b0}}, report_covered_reg[lane*COVERED_W+:COVERED_W]}
          + {{(NW - REGION_W) {1'b0}}, dec_region_cells[at*REGION_W+:REGION_W]};
      credit = (later < {{(NW - SURPLUS_W) {1'b0}}, leftover}) ? later[SURPLUS_W-1:0] : leftover;
      if (!report_valid_reg[lane]) credit = {SURPLUS_W{1'b0}};
      lane_credit[lane*SURPLUS_W+:SURPLUS_W] = credit;
      credit_total = credit_total + {2'b00, credit};
    end

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      credit   = {SURPLUS_W{1'b0}};
      leftover = {SURPLUS_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (report_valid_reg[lane] && report_queue_reg[lane*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0])
        begin
          credit   = credit | lane_credit[lane*SURPLUS_W+:SURPLUS_W];
          leftover = leftover | report_surplus_reg[lane*SURPLUS_W+:SURPLUS_W];
        end
      end
      queue_credit[queue*SURPLUS_W+:SURPLUS_W] = credit;
      queue_surplus[queue*NW+:NW] = {{(NW - SURPLUS_W) {1'b0}}, leftover - credit};
    end
  end

  // apart from the credit, because the start grants read it and the loop reads the grants
  always @* begin : straddler_reports
    integer lane;
    integer queue;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      straddler_report[queue] = 1'b0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (report_valid_reg[lane] && report_queue_reg[lane*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0]
            && report_surplus_reg[lane*SURPLUS_W+:SURPLUS_W] != {SURPLUS_W{1'b0}})
          straddler_report[queue] = 1'b1;
      end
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
      for (lane = 0; lane < LANES; lane = lane + 1)
      credit_valid_reg[lane] <= (lane_credit[lane*SURPLUS_W+:SURPLUS_W] != {SURPLUS_W{1'b0}});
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
          && ({{TRACK_SUM_W{1'b0}}, elig_reg[queue*NW+:NW]} ==
              {{NW{1'b0}}, track_sum[queue*TRACK_SUM_W+:TRACK_SUM_W]});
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
    reg [NW-1:0] head_cells;
    reg [NW-1:0] elig;
    reg below;
    reg shown;

    for (port = 0; port < PORTS; port = port + 1) begin
      queue = {port[PORT_W-1:0], dq_start_class[port*CLASS_W+:CLASS_W]};
      head_cells = {{(NW - CELLS_W) {1'b0}}, lm_head_cells[queue*CELLS_W+:CELLS_W]};
      elig = elig_reg[queue*NW+:NW];
      below = !beyond_open[queue] || (head_cells <= below_cells[queue*NW+:NW]);
      shown = lm_head_valid[queue] && !head_named[queue];
      grant[port] = dq_start_req[port] && (elig != {NW{1'b0}}) && shown && below &&
          !straddler_report[queue];
      empty[port] = dq_start_req[port] && ((elig == {NW{1'b0}}) ||
          (shown && !below && !straddler_report[queue]));
      start_queue[port*QUEUE_W+:QUEUE_W] = queue;
      start_cells[port*CELLS_W+:CELLS_W] = grant[port] ? head_cells[CELLS_W-1:0] : {CELLS_W{1'b0}};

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

  // commits and straddler surplus after the decisions
  reg [QLEN_BITS-1:0] len_next;
  reg [QLEN_BITS-1:0] elig_next;
  reg [PLEN_BITS-1:0] plen_next;

  always @* begin : count_update
    integer queue;
    integer lane;
    reg [NW-1:0] surplus;
    reg [NW-1:0] committed;

    len_next  = dec_queue_len;
    elig_next = dec_queue_elig;
    plen_next = dec_port_len;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      surplus   = queue_surplus[queue*NW+:NW];
      committed = {NW{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (commit_valid_reg[lane] && commit_queue_reg[lane*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0])
          committed = committed
              + {{(NW - CELLS_W) {1'b0}}, commit_cells_reg[lane*CELLS_W+:CELLS_W]};
      end
      len_next[queue*NW+:NW] = len_next[queue*NW+:NW] - surplus;
      elig_next[queue*NW+:NW] = elig_next[queue*NW+:NW] + committed - surplus;
      plen_next[(queue>>CLASS_W)*NW+:NW] = plen_next[(queue>>CLASS_W)*NW+:NW] - surplus;
    end
  end

  genvar queue_index;
  generate
    if (PUSHOUT != 0) begin : g_windows
      for (queue_index = 0; queue_index < QUEUES; queue_index = queue_index + 1) begin : g_queue
        reg [TRACK_W-1:0] track_reg;
        reg [TOTALS_W-1:0] track_total_reg;
        reg [TRACK_COUNT_W-1:0] track_count_reg;
        reg [TRACK_SUM_W-1:0] track_sum_reg;
        reg [SUM_W-1:0] floor_reg;
        reg [COUNT_W-1:0] count_reg;
        reg [NW-1:0] beyond_reg;
        reg [REGION_ENTRIES*NW-1:0] below_reg;
        reg [REGION_ENTRIES*NW-1:0] owed_reg;
        reg [SEQ_W-1:0] seq_reg;

        localparam [QUEUE_W-1:0] QUEUE = queue_index;
        wire [PORT_W-1:0] port = QUEUE[QUEUE_W-1:CLASS_W];
        wire [CLASS_W-1:0] class_index = QUEUE[CLASS_W-1:0];
        wire start_here = grant[port] && dq_start_class[port*CLASS_W+:CLASS_W] == class_index;
        wire [COUNT_W-1:0] pops = dec_window_pops[queue_index*COUNT_W+:COUNT_W];

        reg [TRACK_W-1:0] track_next;
        reg [TOTALS_W-1:0] track_total_next;
        reg [TRACK_COUNT_W-1:0] track_count_next;
        reg [TRACK_SUM_W-1:0] track_sum_next;
        reg [SUM_W-1:0] floor_next;
        reg [COUNT_W-1:0] count_next;
        reg [NW-1:0] beyond_next;
        reg [REGION_ENTRIES*NW-1:0] below_next;
        reg [REGION_ENTRIES*NW-1:0] owed_next;
        reg [SEQ_W-1:0] seq_next;
        wire [NW-1:0] surplus = queue_surplus[queue_index*NW+:NW];
        reg [MOVED_ENTRIES*ENTRY_W-1:0] moved;
        reg [MOVED_ENTRIES*SUM_W-1:0] moved_totals;

        // entries moved past the bottom of a full list
        wire unused_moved = ^{
          moved[MOVED_ENTRIES*ENTRY_W-1:TRACK_W], moved_totals[MOVED_ENTRIES*SUM_W-1:(TRACK+1)*SUM_W]
        };

        // Totals count the cells of an entry and of every entry under it, so a
        // stack sum is one subtract. Only differences within a window are used,
        // which 11 bits hold.
        always @* begin : track_update
          integer lane;
          integer entry;
          reg [2:0] pushes;
          reg [TRACK_COUNT_W-1:0] popped_entries;
          reg [TRACK_COUNT_W-1:0] dropped;
          reg [TRACK_COUNT_W-1:0] kept;
          reg [TRACK_INDEX_W-1:0] bottom;
          reg [SHIFT_W-1:0] shift;
          reg [SUM_W-1:0] floor;
          reg [SUM_W-1:0] running;
          reg [SUM_W-1:0] popped;
          reg [SUM_W-1:0] fallen;
          reg [CELLS_W-1:0] cells;
          reg [TRACK_SUM_W-1:0] kept_sum;
          reg [TRACK_SUM_W-1:0] pushed;
          reg [LANES*ENTRY_W-1:0] pushed_entries;
          reg [LANES*SUM_W-1:0] pushed_totals;

          // starts leave from the bottom, claims from the top
          popped_entries = {{(TRACK_COUNT_W - COUNT_W) {1'b0}}, pops};
          dropped = {{(TRACK_COUNT_W - 1) {1'b0}}, start_here && start_tracked[port]};
          bottom = track_count_reg[TRACK_INDEX_W-1:0] - {{(TRACK_INDEX_W - 1) {1'b0}}, 1'b1};
          floor = dropped[0] ? track_total_reg[bottom*SUM_W+:SUM_W] : floor_reg;
          running = (track_count_reg - dropped > popped_entries) ?
              track_total_reg[popped_entries*SUM_W+:SUM_W] : floor;
          popped = track_total_reg[0+:SUM_W] - ((popped_entries < track_count_reg) ?
              track_total_reg[popped_entries*SUM_W+:SUM_W] : floor_reg);
          if (pops == {COUNT_W{1'b0}}) popped = {SUM_W{1'b0}};
          kept = track_count_reg - dropped - popped_entries;
          kept_sum = track_sum_reg - {{(TRACK_SUM_W - SUM_W) {1'b0}}, popped}
              - (dropped[0] ? {{(TRACK_SUM_W - CELLS_W) {1'b0}}, start_cells[port*CELLS_W+:CELLS_W]} :
                 {TRACK_SUM_W{1'b0}});

          // a new region takes every entry under the window
          if (dec_region_open[queue_index]) begin
            kept = {TRACK_COUNT_W{1'b0}};
            floor = running;
            kept_sum = {TRACK_SUM_W{1'b0}};
          end

          // this cycle's commits in pipe order, newest first
          pushes = 3'd0;
          cells = {CELLS_W{1'b0}};
          pushed = {TRACK_SUM_W{1'b0}};
          pushed_entries = {LANES * ENTRY_W{1'b0}};
          pushed_totals = {LANES * SUM_W{1'b0}};
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (commit_valid_reg[lane] && commit_queue_reg[lane*QUEUE_W+:QUEUE_W] == QUEUE) begin
              cells = commit_cells_reg[lane*CELLS_W+:CELLS_W];
              running = running + {{(SUM_W - CELLS_W) {1'b0}}, cells};
              pushed = pushed + {{(TRACK_SUM_W - CELLS_W) {1'b0}}, cells};
              pushed_entries = {
                pushed_entries[(LANES-1)*ENTRY_W-1:0], cells, commit_first_reg[lane*CW+:CW]
              };
              pushed_totals = {pushed_totals[(LANES-1)*SUM_W-1:0], running};
              pushes = pushes + 3'd1;
            end
          end

          // one move by the pops less the pushes, then the pushes on top
          shift = {{(SHIFT_W - COUNT_W) {1'b0}}, pops} + LANE_SHIFT
              - {{(SHIFT_W - 3) {1'b0}}, pushes};
          moved = {track_reg, {LANES * ENTRY_W{1'b0}}} >> (shift * ENTRY_W);
          moved_totals = {track_total_reg, {LANES * SUM_W{1'b0}}} >> (shift * SUM_W);
          track_next = moved[TRACK_W-1:0];
          track_total_next = moved_totals[TOTALS_W-1:0];
          for (entry = 0; entry < LANES; entry = entry + 1) begin
            if (entry < pushes) begin
              track_next[entry*ENTRY_W+:ENTRY_W]   = pushed_entries[entry*ENTRY_W+:ENTRY_W];
              track_total_next[entry*SUM_W+:SUM_W] = pushed_totals[entry*SUM_W+:SUM_W];
            end
          end

          // the bottom entries leave a full list, the newest of them gives the floor
          fallen = {SUM_W{1'b0}};
          track_count_next = kept + {{(TRACK_COUNT_W - 3) {1'b0}}, pushes};
          if (track_count_next > FULL_TRACK) begin
            fallen = moved_totals[TRACK*SUM_W+:SUM_W] - floor;
            floor = moved_totals[TRACK*SUM_W+:SUM_W];
            track_count_next = FULL_TRACK;
          end
          floor_next = floor;
          track_sum_next = kept_sum + pushed - {{(TRACK_SUM_W - SUM_W) {1'b0}}, fallen};
          seq_next = seq_reg + {{(SEQ_W - 3) {1'b0}}, pushes};

          // the window is the top of the list
          if (track_count_next > FULL_WINDOW) count_next = FULL_WINDOW[COUNT_W-1:0];
          else count_next = track_count_next[COUNT_W-1:0];
        end

        // One entry per group of claims, oldest first, each with the cells its
        // claims still owe and the eligible cells under them. A claim merges every
        // entry whose count is not below its own, so the counts never fall from
        // the oldest entry to the newest and the oldest one holds the smallest.
        always @* begin : region_update
          integer lane;
          integer entry;
          reg [NW-1:0] covered;
          reg [NW-1:0] started;
          reg [NW-1:0] claimed;
          reg [NW-1:0] claimed_below;
          reg [NW-1:0] merged;
          reg [NW-1:0] paid;
          reg [NW-1:0] part;
          reg [ENTRY_COUNT_W-1:0] kept;

          kept = {ENTRY_COUNT_W{1'b0}};
          merged = {NW{1'b0}};
          part = {NW{1'b0}};

          // this cycle's claims on top, less the covered and credited cells
          covered = {NW{1'b0}};
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (report_valid_reg[lane] && report_queue_reg[lane*QUEUE_W+:QUEUE_W] == QUEUE)
              covered = covered
                  + {{(NW - COVERED_W) {1'b0}}, report_covered_reg[lane*COVERED_W+:COVERED_W]};
          end
          claimed = {{(NW - REGION_W) {1'b0}}, dec_region_cells[queue_index*REGION_W+:REGION_W]};
          paid = covered + {{(NW - SURPLUS_W) {1'b0}}, queue_credit[queue_index*SURPLUS_W+:SURPLUS_W]};
          beyond_next = beyond_reg - paid + claimed;

          // starts lower every count
          started = start_here ? {{(NW - CELLS_W) {1'b0}}, start_cells[port*CELLS_W+:CELLS_W]} :
              {NW{1'b0}};
          below_next = below_reg;
          owed_next = owed_reg;
          for (entry = 0; entry < REGION_ENTRIES; entry = entry + 1) begin
            if (owed_reg[entry*NW+:NW] != {NW{1'b0}})
              below_next[entry*NW+:NW] = below_reg[entry*NW+:NW] - started;
          end

          // the cycle's claims merge the entries they lie under, or join the newest of a full list
          claimed_below = dec_queue_elig[queue_index*NW+:NW];
          if (dec_region_open[queue_index]) begin
            merged = claimed;
            for (entry = 0; entry < REGION_ENTRIES; entry = entry + 1) begin
              if (kept == entry[ENTRY_COUNT_W-1:0] && owed_next[entry*NW+:NW] != {NW{1'b0}} &&
                  below_next[entry*NW+:NW] < claimed_below)
                kept = kept + {{(ENTRY_COUNT_W - 1) {1'b0}}, 1'b1};
            end
            for (entry = 0; entry < REGION_ENTRIES; entry = entry + 1) begin
              if (entry[ENTRY_COUNT_W-1:0] >= kept) merged = merged + owed_next[entry*NW+:NW];
            end
            if (kept == REGION_ENTRIES[ENTRY_COUNT_W-1:0]) begin
              owed_next[(REGION_ENTRIES-1)*NW+:NW] = owed_next[(REGION_ENTRIES-1)*NW+:NW] + claimed;
            end else begin
              for (entry = 0; entry < REGION_ENTRIES; entry = entry + 1) begin
                if (entry[ENTRY_COUNT_W-1:0] == kept) begin
                  owed_next[entry*NW+:NW]  = merged;
                  below_next[entry*NW+:NW] = claimed_below;
                end else if (entry[ENTRY_COUNT_W-1:0] > kept) begin
                  owed_next[entry*NW+:NW]  = {NW{1'b0}};
                  below_next[entry*NW+:NW] = {NW{1'b0}};
                end
              end
            end
          end

          // Covers and credits are paid from the oldest entry. Claims are served in
          // decision order, so a straddler's own claim owes nothing after its cover.
          for (entry = 0; entry < REGION_ENTRIES; entry = entry + 1) begin
            part = (owed_next[entry*NW+:NW] < paid) ? owed_next[entry*NW+:NW] : paid;
            owed_next[entry*NW+:NW] = owed_next[entry*NW+:NW] - part;
            paid = paid - part;
          end

          // surplus lowers every count
          for (entry = 0; entry < REGION_ENTRIES; entry = entry + 1) begin
            below_next[entry*NW+:NW] = (below_next[entry*NW+:NW] > surplus) ?
                below_next[entry*NW+:NW] - surplus : {NW{1'b0}};
          end

          // paid entries leave from the front
          for (entry = 0; entry < REGION_ENTRIES; entry = entry + 1) begin
            if (owed_next[0+:NW] == {NW{1'b0}}) begin
              owed_next  = owed_next >> NW;
              below_next = below_next >> NW;
            end
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            track_count_reg <= {TRACK_COUNT_W{1'b0}};
            track_sum_reg   <= {TRACK_SUM_W{1'b0}};
            floor_reg       <= {SUM_W{1'b0}};
            count_reg       <= {COUNT_W{1'b0}};
            beyond_reg      <= {NW{1'b0}};
            below_reg       <= {REGION_ENTRIES * NW{1'b0}};
            owed_reg        <= {REGION_ENTRIES * NW{1'b0}};
            seq_reg         <= {SEQ_W{1'b0}};
          end else begin
            track_count_reg <= track_count_next;
            track_sum_reg   <= track_sum_next;
            floor_reg       <= floor_next;
            count_reg       <= count_next;
            beyond_reg      <= beyond_next;
            below_reg       <= below_next;
            owed_reg        <= owed_next;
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
          integer lane;
          integer batch;
          reg [2:0] reported;
          reg [NW-1:0] started;
          reg [NW-1:0] left;
          reg [NW-1:0] cells;
          reg [NW-1:0] unreported;
          reg [NW-1:0] retired;
          reg placed;

          reported = 3'd0;
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (report_named_reg[lane] && report_queue_reg[lane*QUEUE_W+:QUEUE_W] == QUEUE)
              reported = reported + 3'd1;
          end
          started = start_here ? {{(NW - CELLS_W) {1'b0}}, start_cells[port*CELLS_W+:CELLS_W]} :
              {NW{1'b0}};
          left = dec_queue_elig[queue_index*NW+:NW] - surplus;

          // starts below, a straddler below, claims from the top
          batch_count_next = batch_count_reg;
          for (batch = 0; batch < BATCHES; batch = batch + 1) begin
            cells = batch_below_reg[batch*NW+:NW];
            cells = (cells > started) ? cells - started : {NW{1'b0}};
            if (batch_below_reg[batch*NW+:NW] >= below_reg[0+:NW])
              cells = (cells > surplus) ? cells - surplus : {NW{1'b0}};
            if (cells > left) cells = left;
            batch_below_next[batch*NW+:NW] = cells;
          end

          // reports retire the oldest batches, claims of two lanes may share a cycle
          unreported = {{(NW - 3) {1'b0}}, reported};
          for (batch = 0; batch < BATCHES; batch = batch + 1) begin
            retired = (batch_count_next[batch*NW+:NW] < unreported) ?
                batch_count_next[batch*NW+:NW] : unreported;
            batch_count_next[batch*NW+:NW] = batch_count_next[batch*NW+:NW] - retired;
            unreported = unreported - retired;
          end
          for (batch = 0; batch < BATCHES; batch = batch + 1) begin
            if (batch_count_next[0+:NW] == {NW{1'b0}}) begin
              batch_count_next = batch_count_next >> NW;
              batch_below_next = batch_below_next >> NW;
            end
          end

          // this cycle's named packets lie above every eligible cell left
          placed = 1'b0;
          if (pops != {COUNT_W{1'b0}}) begin
            for (batch = 0; batch < BATCHES; batch = batch + 1) begin
              if (!placed && batch_count_next[batch*NW+:NW] == {NW{1'b0}}) begin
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

        assign window[queue_index*WINDOW_W+:WINDOW_W] = track_reg[WINDOW_W-1:0];
        assign window_count[queue_index*COUNT_W+:COUNT_W] = count_reg;
        assign track_count[queue_index*TRACK_COUNT_W+:TRACK_COUNT_W] = track_count_reg;
        assign track_sum[queue_index*TRACK_SUM_W+:TRACK_SUM_W] = track_sum_reg;
        assign beyond_open[queue_index] = (beyond_reg != {NW{1'b0}});
        assign beyond_cells[queue_index*NW+:NW] = beyond_reg;
        assign below_cells[queue_index*NW+:NW] = below_reg[0+:NW];
        assign region_owed[queue_index*REGION_ENTRIES*NW+:REGION_ENTRIES*NW] = owed_reg;
        assign region_below[queue_index*REGION_ENTRIES*NW+:REGION_ENTRIES*NW] = below_reg;
        assign commit_seq[queue_index*SEQ_W+:SEQ_W] = seq_reg;
      end
    end else begin : g_no_windows
      assign window       = {QUEUES{{WINDOW_W{1'b0}}}};
      assign window_count = {QUEUES * COUNT_W{1'b0}};
      assign track_count  = {QUEUES * TRACK_COUNT_W{1'b0}};
      assign track_sum    = {QUEUES * TRACK_SUM_W{1'b0}};
      assign beyond_open  = {QUEUES{1'b0}};
      assign beyond_cells = {QLEN_BITS{1'b0}};
      assign below_cells  = {QLEN_BITS{1'b0}};
      assign region_owed  = {QLEN_BITS * REGION_ENTRIES{1'b0}};
      assign region_below = {QLEN_BITS * REGION_ENTRIES{1'b0}};
      assign commit_seq   = {QUEUES * SEQ_W{1'b0}};
      assign head_named   = {QUEUES{1'b0}};

      // the threshold build takes no claims
      wire unused_claims = ^{dec_window_pops, dec_region_open, dec_region_cells, commit_first_reg,
                             report_covered_reg, report_named_reg, queue_credit};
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
    for (queue = 0; queue < QUEUES; queue = queue + 1)
    nonempty_next[queue] = (elig_next[queue*NW+:NW] != {NW{1'b0}});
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
  reg [         TOTAL_W-1:0] total;

  always @* begin : reservation_total
    integer queue;
    integer port;
    reg [PORT_SUM_W-1:0] resv;
    reg [PORT_SUM_W-1:0] length;
    reg [PORT_SUM_W-1:0] share;
    reg [PORT_SUM_W-1:0] port_sum;

    for (port = 0; port < PORTS; port = port + 1) begin
      port_sum = {PORT_SUM_W{1'b0}};
      for (queue = port * CLASSES; queue < (port + 1) * CLASSES; queue = queue + 1) begin
        resv = {{(PORT_SUM_W - RESV_W) {1'b0}}, resv_lag_reg[(queue-port*CLASSES)*RESV_W+:RESV_W]};
        length = {{(PORT_SUM_W - NW) {1'b0}}, len_reg[queue*NW+:NW]};
        share = (resv > length) ? resv - length : {PORT_SUM_W{1'b0}};
        unused[queue*NW+:NW] = share[NW-1:0];
        port_sum = port_sum + share;
      end
      port_unused[port*PORT_SUM_W+:PORT_SUM_W] = port_sum;
    end

    total = {TOTAL_W{1'b0}};
    for (port = 0; port < PORTS; port = port + 1)
    total = total + {{(TOTAL_W - PORT_SUM_W) {1'b0}}, port_unused_reg[port*PORT_SUM_W+:PORT_SUM_W]};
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
      total_reg       <= total[NW-1:0];
    end
  end

  assign occ_queue_len    = len_reg;
  assign occ_queue_elig   = elig_reg;
  assign occ_port_len     = plen_reg;
  assign occ_resv_total   = total_reg;
  assign occ_resv_own     = own_reg;
  assign m_queue_nonempty = nonempty_reg;

  // region entries are read only by the bound checker
  wire unused_region = ^{region_owed, region_below};

endmodule
