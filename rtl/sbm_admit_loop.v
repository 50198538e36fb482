`include "sbm_defs.vh"

module sbm_admit_loop #(
    parameter NUM_CELLS = 65536,
    parameter PUSHOUT   = 1
) (
    input wire [                        3:0] arrival_valid,
    input wire [                        3:0] arrival_malformed,
    input wire [                       11:0] arrival_port,
    input wire [                       11:0] arrival_class,
    input wire [                       27:0] arrival_cells,
    input wire [4*($clog2(NUM_CELLS)+1)-1:0] arrival_hold,

    input wire [ 8*`SBM_RESV_W-1:0] resv,
    input wire [8*`SBM_ALPHA_W-1:0] alpha,

    input wire [   ($clog2(NUM_CELLS)+1)-1:0] free_in,
    input wire [64*($clog2(NUM_CELLS)+1)-1:0] queue_len,
    input wire [64*($clog2(NUM_CELLS)+1)-1:0] queue_elig,
    input wire [ 8*($clog2(NUM_CELLS)+1)-1:0] port_len,

    input wire [64*`SBM_WINDOW_PACKETS*`SBM_PKT_CELLS_W-1:0] window_cells,
    input wire [                 64*`SBM_WINDOW_COUNT_W-1:0] window_count,

    input wire [ 7:0] start_valid,
    input wire [47:0] start_queue,
    input wire [55:0] start_cells,
    input wire [ 7:0] start_window,

    output wire [   ($clog2(NUM_CELLS)+1)-1:0] free_out,
    output wire [64*($clog2(NUM_CELLS)+1)-1:0] queue_len_out,
    output wire [64*($clog2(NUM_CELLS)+1)-1:0] queue_elig_out,
    output wire [ 8*($clog2(NUM_CELLS)+1)-1:0] port_len_out,
    output wire [  64*`SBM_WINDOW_COUNT_W-1:0] window_pops,
    output wire [                        63:0] region_open,
    output wire [  64*`SBM_REGION_CELLS_W-1:0] region_cells,

    output wire [       4*`SBM_VERDICT_W-1:0] code,
    output wire [                        3:0] admitted,
    output wire [                        3:0] claimed,
    output wire [                       11:0] victim_port,
    output wire [                       11:0] victim_class,
    output wire [       4*8*`SBM_NAMED_W-1:0] named,
    output wire [      4*8*`SBM_BEYOND_W-1:0] beyond,
    output wire [       4*8*`SBM_TAKEN_W-1:0] taken,
    output wire [4*8*`SBM_WINDOW_COUNT_W-1:0] offset
);

  localparam NW = $clog2(NUM_CELLS) + 1;
  localparam PIPES = `SBM_PIPES;
  localparam PORTS = `SBM_PORTS;
  localparam QUEUES = `SBM_QUEUES;
  localparam PORT_W = `SBM_PORT_W;
  localparam CLASS_W = `SBM_CLASS_W;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam CODE_W = `SBM_VERDICT_W;
  localparam ENTRIES = `SBM_WINDOW_PACKETS;
  localparam COUNT_W = `SBM_WINDOW_COUNT_W;
  localparam SUM_W = `SBM_WINDOW_SUM_W;
  localparam NAMED_W = `SBM_NAMED_W;
  localparam BEYOND_W = `SBM_BEYOND_W;
  localparam REGION_W = `SBM_REGION_CELLS_W;
  localparam TAKEN_W = `SBM_TAKEN_W;
  localparam TOP_W = SUM_W + 1;
  localparam LIMIT_W = SUM_W + 2;
  localparam PREFIX_BITS = (ENTRIES + 1) * SUM_W;
  localparam TOP_BITS = (ENTRIES + 1) * TOP_W;
  localparam QLEN_BITS = QUEUES * NW;
  localparam PLEN_BITS = PORTS * NW;
  localparam COUNT_BITS = QUEUES * COUNT_W;
  localparam RESV_W = `SBM_RESV_W;
  localparam CLASSES = `SBM_CLASSES;
  localparam DW = `SBM_DELTA_W;
  localparam PAIRS = PORTS * (PORTS - 1) / 2;
  localparam WIDE_W = ((NW > RESV_W) ? NW : RESV_W) + 3;
  localparam signed [WIDE_W-1:0] LIMIT = `SBM_DELTA_LIMIT;
  localparam [DW-1:0] LIMIT_NARROW = `SBM_DELTA_LIMIT;
  localparam signed [WIDE_W-1:0] OVERSHOOT = `SBM_EVICT_OVERSHOOT;
  localparam [TOP_W-1:0] MAX_TOP = `SBM_MAX_CELLS;

  // window cell sums from the top, four levels of adders
  reg [QUEUES*PREFIX_BITS-1:0] window_prefix;

  always @* begin : prefix_sums
    integer queue;
    integer entry;
    integer level;
    reg [SUM_W-1:0] sum[0:ENTRIES-1];

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      window_prefix[queue*PREFIX_BITS+:SUM_W] = {SUM_W{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        sum[entry] = {
          {(SUM_W - CELLS_W) {1'b0}}, window_cells[(queue*ENTRIES+entry)*CELLS_W+:CELLS_W]
        };
      end
      for (level = 1; level < ENTRIES; level = level * 2) begin
        for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
          if (entry >= level) sum[entry] = sum[entry] + sum[entry-level];
        end
      end
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        window_prefix[(queue*(ENTRIES+1)+entry+1)*SUM_W+:SUM_W] = sum[entry];
      end
    end
  end

  // window sums one packet up, the top of a queue whose base is that sum
  reg [QUEUES*TOP_BITS-1:0] window_top;

  always @* begin : top_sums
    integer position;
    for (position = 0; position < QUEUES * (ENTRIES + 1); position = position + 1)
    window_top[position*TOP_W+:TOP_W] = {1'b0, window_prefix[position*SUM_W+:SUM_W]} + MAX_TOP;
  end

  // dequeue starts enter as the first changes of the cycle
  reg [QUEUES*DW-1:0] start_taken;
  reg [PORTS*DW-1:0] start_change;
  reg [COUNT_BITS-1:0] start_count;
  reg [QUEUES*SUM_W-1:0] window_end;

  always @* begin : apply_starts
    integer port;
    integer queue;
    integer entry;
    reg [QUEUE_W-1:0] start_at;
    reg [DW-1:0] cells;

    start_taken  = {QUEUES * DW{1'b0}};
    start_change = {PORTS * DW{1'b0}};
    start_count  = window_count;
    for (port = 0; port < PORTS; port = port + 1) begin
      start_at = {port[PORT_W-1:0], start_queue[port*QUEUE_W+:CLASS_W]};
      cells = {{(DW - CELLS_W) {1'b0}}, start_cells[port*CELLS_W+:CELLS_W]};
      if (start_valid[port]) begin
        start_taken[start_at*DW+:DW] = cells;
        start_change[port*DW+:DW] = -cells;
        if (start_window[port])
          start_count[start_at*COUNT_W+:COUNT_W] = start_count[start_at*COUNT_W+:COUNT_W] - 1'b1;
      end
    end
    window_end = {QUEUES * SUM_W{1'b0}};
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      for (entry = 0; entry <= ENTRIES; entry = entry + 1) begin
        if (start_count[queue*COUNT_W+:COUNT_W] == entry[COUNT_W-1:0])
          window_end[queue*SUM_W+:SUM_W] = window_prefix[(queue*(ENTRIES+1)+entry)*SUM_W+:SUM_W];
      end
    end
  end

  // saturated counts for the narrow compares of the steps
  function [DW-1:0] saturate;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > LIMIT) saturate = LIMIT[DW-1:0];
      else if (value < -LIMIT - 1) saturate = -LIMIT_NARROW - 1'b1;
      else saturate = value[DW-1:0];
    end
  endfunction

  reg [QUEUES*DW-1:0] elig_cap;
  reg [QUEUES*DW-1:0] room;

  always @* begin : queue_bases
    integer port;
    integer class_index;
    reg [QUEUE_W-1:0] queue;
    reg signed [WIDE_W-1:0] len_wide;
    reg signed [WIDE_W-1:0] elig_wide;
    reg signed [WIDE_W-1:0] resv_wide;

    for (port = 0; port < PORTS; port = port + 1) begin
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        queue = {port[PORT_W-1:0], class_index[CLASS_W-1:0]};
        len_wide = {{(WIDE_W - NW) {1'b0}}, queue_len[queue*NW+:NW]};
        elig_wide = {{(WIDE_W - NW) {1'b0}}, queue_elig[queue*NW+:NW]};
        resv_wide = {{(WIDE_W - RESV_W) {1'b0}}, resv[class_index*RESV_W+:RESV_W]};
        elig_cap[queue*DW+:DW] = saturate(elig_wide);
        if (resv_wide == {WIDE_W{1'b0}}) room[queue*DW+:DW] = LIMIT[DW-1:0];
        else room[queue*DW+:DW] = saturate(len_wide - resv_wide - OVERSHOOT);
      end
    end
  end

  // free budget and port leads of each arrival against the cycle's first state
  reg [      PIPES*DW-1:0] avail;
  reg [PIPES*PAIRS*DW-1:0] lead;

  always @* begin : arrival_bases
    integer lane;
    integer port;
    integer other;
    integer pair;
    reg signed [WIDE_W-1:0] score[0:PORTS-1];

    for (lane = 0; lane < PIPES; lane = lane + 1) begin
      avail[lane*DW+:DW] = saturate({{(WIDE_W - NW) {1'b0}}, free_in} -
                                    {{(WIDE_W - NW) {1'b0}}, arrival_hold[lane*NW+:NW]});
      for (port = 0; port < PORTS; port = port + 1) begin
        score[port] = {{(WIDE_W - NW) {1'b0}}, port_len[port*NW+:NW]};
        if (port[PORT_W-1:0] == arrival_port[lane*PORT_W+:PORT_W])
          score[port] = score[port] + {{(WIDE_W - CELLS_W) {1'b0}}, arrival_cells[lane*CELLS_W+:CELLS_W]};
      end
      pair = 0;
      for (port = 0; port < PORTS; port = port + 1) begin
        for (other = port + 1; other < PORTS; other = other + 1) begin
          lead[(lane*PAIRS+pair)*DW+:DW] = saturate(score[port] - score[other]);
          pair = pair + 1;
        end
      end
    end
  end

  // carried offer bases, net of the starts
  reg [QUEUES*DW-1:0] elig_start;
  reg [QUEUES*DW-1:0] room_start;
  reg [QUEUES*DW-1:0] least_start;
  reg [QUEUES*ENTRIES-1:0] live_start;
  reg [QUEUES*TOP_W-1:0] top_start;
  reg [QUEUES*LIMIT_W-1:0] limit_start;

  always @* begin : start_bases
    integer queue;
    integer entry;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      for (entry = 1; entry <= ENTRIES; entry = entry + 1) begin
        live_start[queue*ENTRIES+entry-1] = (entry <= start_count[queue*COUNT_W+:COUNT_W]);
      end
      top_start[queue*TOP_W+:TOP_W] = MAX_TOP;
      elig_start[queue*DW+:DW] = elig_cap[queue*DW+:DW] - start_taken[queue*DW+:DW];
      room_start[queue*DW+:DW] = room[queue*DW+:DW] - start_taken[queue*DW+:DW];
      if ($signed(room_start[queue*DW+:DW]) < $signed(elig_start[queue*DW+:DW]))
        least_start[queue*DW+:DW] = room_start[queue*DW+:DW];
      else least_start[queue*DW+:DW] = elig_start[queue*DW+:DW];
      limit_start[queue*LIMIT_W+:LIMIT_W] = {
        {(LIMIT_W - DW) {least_start[queue*DW+DW-1]}}, least_start[queue*DW+:DW]
      };
    end
  end

  // four arrivals in pipe order
  genvar pipe;
  generate
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin : g_step
      wire [            DW-1:0] spent_before;
      wire [      PORTS*DW-1:0] change_before;
      wire [            DW-1:0] surplus_before;
      wire [         PORTS-1:0] victim_before;
      wire [     QUEUES*DW-1:0] elig_before;
      wire [     QUEUES*DW-1:0] room_before;
      wire [     QUEUES*DW-1:0] least_before;
      wire [  QUEUES*SUM_W-1:0] base_before;
      wire [  QUEUES*SUM_W-1:0] left_before;
      wire [     QUEUES*DW-1:0] taken_before;
      wire [     QUEUES*DW-1:0] added_before;
      wire [    COUNT_BITS-1:0] pops_before;
      wire [QUEUES*ENTRIES-1:0] live_before;
      wire [  QUEUES*TOP_W-1:0] top_before;
      wire [QUEUES*LIMIT_W-1:0] limit_before;

      wire [            DW-1:0] spent_after;
      wire [      PORTS*DW-1:0] change_after;
      wire [            DW-1:0] surplus_after;
      wire [         PORTS-1:0] victim_after;
      wire [     QUEUES*DW-1:0] elig_after;
      wire [     QUEUES*DW-1:0] room_after;
      wire [     QUEUES*DW-1:0] least_after;
      wire [  QUEUES*SUM_W-1:0] base_after;
      wire [  QUEUES*SUM_W-1:0] left_after;
      wire [     QUEUES*DW-1:0] taken_after;
      wire [     QUEUES*DW-1:0] added_after;
      wire [    COUNT_BITS-1:0] pops_after;
      wire [QUEUES*ENTRIES-1:0] live_after;
      wire [  QUEUES*TOP_W-1:0] top_after;
      wire [QUEUES*LIMIT_W-1:0] limit_after;

      if (pipe == 0) begin : g_first
        assign spent_before  = {DW{1'b0}};
        assign change_before = start_change;
        assign surplus_before = {DW{1'b0}};
        assign victim_before = {PORTS{1'b0}};
        assign elig_before   = elig_start;
        assign room_before   = room_start;
        assign least_before  = least_start;
        assign base_before   = {QUEUES * SUM_W{1'b0}};
        assign left_before   = window_end;
        assign taken_before  = start_taken;
        assign added_before  = {QUEUES * DW{1'b0}};
        assign pops_before   = {COUNT_BITS{1'b0}};
        assign live_before   = live_start;
        assign top_before    = top_start;
        assign limit_before  = limit_start;
      end else begin : g_next
        assign spent_before  = g_step[pipe-1].spent_after;
        assign change_before = g_step[pipe-1].change_after;
        assign surplus_before = g_step[pipe-1].surplus_after;
        assign victim_before = g_step[pipe-1].victim_after;
        assign elig_before   = g_step[pipe-1].elig_after;
        assign room_before   = g_step[pipe-1].room_after;
        assign least_before  = g_step[pipe-1].least_after;
        assign base_before   = g_step[pipe-1].base_after;
        assign left_before   = g_step[pipe-1].left_after;
        assign taken_before  = g_step[pipe-1].taken_after;
        assign added_before  = g_step[pipe-1].added_after;
        assign pops_before   = g_step[pipe-1].pops_after;
        assign live_before   = g_step[pipe-1].live_after;
        assign top_before    = g_step[pipe-1].top_after;
        assign limit_before  = g_step[pipe-1].limit_after;
      end

      sbm_admit_step #(
          .NUM_CELLS(NUM_CELLS),
          .PUSHOUT  (PUSHOUT)
      ) step (
          .arrival_valid    (arrival_valid[pipe]),
          .arrival_malformed(arrival_malformed[pipe]),
          .arrival_port     (arrival_port[pipe*PORT_W+:PORT_W]),
          .arrival_class    (arrival_class[pipe*CLASS_W+:CLASS_W]),
          .arrival_cells    (arrival_cells[pipe*CELLS_W+:CELLS_W]),
          .arrival_avail    (avail[pipe*DW+:DW]),
          .arrival_lead     (lead[pipe*PAIRS*DW+:PAIRS*DW]),
          .resv             (resv),
          .alpha            (alpha),
          .window_prefix    (window_prefix),
          .window_top       (window_top),
          .window_count     (start_count),
          .queue_len        (queue_len),
          .free_start       (free_in),
          .spent_in         (spent_before),
          .port_change_in   (change_before),
          .surplus_in       (surplus_before),
          .victim_in        (victim_before),
          .elig_in          (elig_before),
          .room_in          (room_before),
          .least_in         (least_before),
          .base_in          (base_before),
          .left_in          (left_before),
          .pops_in          (pops_before),
          .taken_in         (taken_before),
          .added_in         (added_before),
          .live_in          (live_before),
          .top_in           (top_before),
          .limit_in         (limit_before),
          .spent_out        (spent_after),
          .port_change_out  (change_after),
          .surplus_out      (surplus_after),
          .victim_out       (victim_after),
          .elig_out         (elig_after),
          .room_out         (room_after),
          .least_out        (least_after),
          .base_out         (base_after),
          .left_out         (left_after),
          .pops_out         (pops_after),
          .taken_out        (taken_after),
          .added_out        (added_after),
          .live_out         (live_after),
          .top_out          (top_after),
          .limit_out        (limit_after),
          .code             (code[pipe*CODE_W+:CODE_W]),
          .admitted         (admitted[pipe]),
          .claimed          (claimed[pipe]),
          .victim_port      (victim_port[pipe*PORT_W+:PORT_W]),
          .victim_class     (victim_class[pipe*CLASS_W+:CLASS_W]),
          .named            (named[pipe*8*NAMED_W+:8*NAMED_W]),
          .beyond           (beyond[pipe*8*BEYOND_W+:8*BEYOND_W]),
          .taken            (taken[pipe*8*TAKEN_W+:8*TAKEN_W]),
          .offset           (offset[pipe*8*COUNT_W+:8*COUNT_W])
      );
    end
  endgenerate

  // full-width state after the cycle
  reg [   NW-1:0] free_after;
  reg [QLEN_BITS-1:0] len_after;
  reg [QLEN_BITS-1:0] elig_final;
  reg [PLEN_BITS-1:0] plen_after;

  always @* begin : apply_changes
    integer queue;
    integer port;
    reg signed [WIDE_W-1:0] spent;
    reg signed [WIDE_W-1:0] taken_cells;
    reg signed [WIDE_W-1:0] added_cells;
    reg signed [WIDE_W-1:0] change;
    reg [WIDE_W-1:0] total;
    reg unused_high;

    spent = {{(WIDE_W - DW) {g_step[PIPES-1].spent_after[DW-1]}}, g_step[PIPES-1].spent_after}
        - {{(WIDE_W - DW) {g_step[PIPES-1].surplus_after[DW-1]}}, g_step[PIPES-1].surplus_after};
    total = {{(WIDE_W - NW) {1'b0}}, free_in} - spent;
    free_after = total[NW-1:0];
    unused_high = ^total[WIDE_W-1:NW];
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      taken_cells = {
        {(WIDE_W - DW) {g_step[PIPES-1].taken_after[queue*DW+DW-1]}},
        g_step[PIPES-1].taken_after[queue*DW+:DW]
      };
      added_cells = {
        {(WIDE_W - DW) {g_step[PIPES-1].added_after[queue*DW+DW-1]}},
        g_step[PIPES-1].added_after[queue*DW+:DW]
      };
      total = {{(WIDE_W - NW) {1'b0}}, queue_len[queue*NW+:NW]} + added_cells - taken_cells;
      len_after[queue*NW+:NW] = total[NW-1:0];
      unused_high = unused_high ^ (^total[WIDE_W-1:NW]);
      total = {{(WIDE_W - NW) {1'b0}}, queue_elig[queue*NW+:NW]} - taken_cells;
      elig_final[queue*NW+:NW] = total[NW-1:0];
      unused_high = unused_high ^ (^total[WIDE_W-1:NW]);
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      change = {
        {(WIDE_W - DW) {g_step[PIPES-1].change_after[port*DW+DW-1]}},
        g_step[PIPES-1].change_after[port*DW+:DW]
      };
      if (g_step[PIPES-1].victim_after[port])
        change = change
            - {{(WIDE_W - DW) {g_step[PIPES-1].surplus_after[DW-1]}}, g_step[PIPES-1].surplus_after};
      total = {{(WIDE_W - NW) {1'b0}}, port_len[port*NW+:NW]} + change;
      plen_after[port*NW+:NW] = total[NW-1:0];
      unused_high = unused_high ^ (^total[WIDE_W-1:NW]);
    end
  end

  assign free_out       = free_after;
  assign queue_len_out  = len_after;
  assign queue_elig_out = elig_final;
  assign port_len_out   = plen_after;
  assign window_pops    = g_step[PIPES-1].pops_after;
  // beyond cells of the cycle per queue, summed over the arrivals
  reg [QUEUES-1:0] region_any;
  reg [QUEUES*REGION_W-1:0] region_sum;

  always @* begin : region_totals
    integer queue;
    integer arrival;
    reg [BEYOND_W-1:0] cells;
    region_any = {QUEUES{1'b0}};
    region_sum = {QUEUES * REGION_W{1'b0}};
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      for (arrival = 0; arrival < PIPES; arrival = arrival + 1) begin
        cells = beyond[(arrival*CLASSES+(queue%CLASSES))*BEYOND_W+:BEYOND_W];
        if (victim_port[arrival*PORT_W+:PORT_W] == queue[QUEUE_W-1:CLASS_W] &&
            cells != {BEYOND_W{1'b0}}) begin
          region_any[queue] = 1'b1;
          region_sum[queue*REGION_W+:REGION_W] = region_sum[queue*REGION_W+:REGION_W]
              + {{(REGION_W - BEYOND_W) {1'b0}}, cells};
        end
      end
    end
  end

  assign region_open  = region_any;
  assign region_cells = region_sum;

  // carried values that the last arrival leaves unused
  wire unused_carried = ^{
    g_step[PIPES-1].elig_after,
    g_step[PIPES-1].room_after,
    g_step[PIPES-1].least_after,
    g_step[PIPES-1].base_after,
    g_step[PIPES-1].left_after,
    g_step[PIPES-1].live_after,
    g_step[PIPES-1].top_after,
    g_step[PIPES-1].limit_after
  };

endmodule
