`include "sbm_defs.vh"

module sbm_admit_step #(
    parameter NUM_CELLS = 65536,
    parameter PUSHOUT   = 1
) (
    input wire                        arrival_valid,
    input wire                        arrival_malformed,
    input wire [     `SBM_PORT_W-1:0] arrival_port,
    input wire [    `SBM_CLASS_W-1:0] arrival_class,
    input wire [`SBM_PKT_CELLS_W-1:0] arrival_cells,
    input wire [    `SBM_DELTA_W-1:0] arrival_avail,
    input wire [ 28*`SBM_DELTA_W-1:0] arrival_lead,

    input wire [                                   8*`SBM_RESV_W-1:0] resv,
    input wire [                                  8*`SBM_ALPHA_W-1:0] alpha,
    input wire [    64*(`SBM_WINDOW_PACKETS+1)*`SBM_WINDOW_SUM_W-1:0] window_prefix,
    input wire [64*(`SBM_WINDOW_PACKETS+1)*(`SBM_WINDOW_SUM_W+1)-1:0] window_top,
    input wire [                          64*`SBM_WINDOW_COUNT_W-1:0] window_count,
    input wire [                        64*($clog2(NUM_CELLS)+1)-1:0] queue_len,
    input wire [                           ($clog2(NUM_CELLS)+1)-1:0] free_start,

    input wire [            `SBM_DELTA_W-1:0] spent_in,
    input wire [          8*`SBM_DELTA_W-1:0] port_change_in,
    input wire [            `SBM_DELTA_W-1:0] surplus_in,
    input wire [                         7:0] victim_in,
    input wire [         64*`SBM_DELTA_W-1:0] elig_in,
    input wire [         64*`SBM_DELTA_W-1:0] room_in,
    input wire [         64*`SBM_DELTA_W-1:0] least_in,
    input wire [    64*`SBM_WINDOW_SUM_W-1:0] base_in,
    input wire [    64*`SBM_WINDOW_SUM_W-1:0] left_in,
    input wire [  64*`SBM_WINDOW_COUNT_W-1:0] pops_in,
    input wire [         64*`SBM_DELTA_W-1:0] taken_in,
    input wire [         64*`SBM_DELTA_W-1:0] added_in,
    input wire [  64*`SBM_WINDOW_PACKETS-1:0] live_in,
    input wire [64*(`SBM_WINDOW_SUM_W+1)-1:0] top_in,
    input wire [64*(`SBM_WINDOW_SUM_W+2)-1:0] limit_in,

    output reg [            `SBM_DELTA_W-1:0] spent_out,
    output reg [          8*`SBM_DELTA_W-1:0] port_change_out,
    output reg [            `SBM_DELTA_W-1:0] surplus_out,
    output reg [                         7:0] victim_out,
    output reg [         64*`SBM_DELTA_W-1:0] elig_out,
    output reg [         64*`SBM_DELTA_W-1:0] room_out,
    output reg [         64*`SBM_DELTA_W-1:0] least_out,
    output reg [    64*`SBM_WINDOW_SUM_W-1:0] base_out,
    output reg [    64*`SBM_WINDOW_SUM_W-1:0] left_out,
    output reg [  64*`SBM_WINDOW_COUNT_W-1:0] pops_out,
    output reg [         64*`SBM_DELTA_W-1:0] taken_out,
    output reg [         64*`SBM_DELTA_W-1:0] added_out,
    output reg [  64*`SBM_WINDOW_PACKETS-1:0] live_out,
    output reg [64*(`SBM_WINDOW_SUM_W+1)-1:0] top_out,
    output reg [64*(`SBM_WINDOW_SUM_W+2)-1:0] limit_out,

    output reg [       `SBM_VERDICT_W-1:0] code,
    output reg                             admitted,
    output reg                             claimed,
    output reg [          `SBM_PORT_W-1:0] victim_port,
    output reg [         `SBM_CLASS_W-1:0] victim_class,
    output reg [       8*`SBM_NAMED_W-1:0] named,
    output reg [      8*`SBM_BEYOND_W-1:0] beyond,
    output reg [       8*`SBM_TAKEN_W-1:0] taken,
    output reg [8*`SBM_WINDOW_COUNT_W-1:0] offset
);

  localparam NW = $clog2(NUM_CELLS) + 1;
  localparam PORTS = `SBM_PORTS;
  localparam CLASSES = `SBM_CLASSES;
  localparam QUEUES = `SBM_QUEUES;
  localparam PORT_W = `SBM_PORT_W;
  localparam CLASS_W = `SBM_CLASS_W;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam RESV_W = `SBM_RESV_W;
  localparam ALPHA_W = `SBM_ALPHA_W;
  localparam ENTRIES = `SBM_WINDOW_PACKETS;
  localparam COUNT_W = `SBM_WINDOW_COUNT_W;
  localparam SUM_W = `SBM_WINDOW_SUM_W;
  localparam NAMED_W = `SBM_NAMED_W;
  localparam BEYOND_W = `SBM_BEYOND_W;
  localparam TAKEN_W = `SBM_TAKEN_W;
  localparam DW = `SBM_DELTA_W;
  localparam TOP_W = SUM_W + 1;
  localparam LIMIT_W = SUM_W + 2;
  localparam MARK_W = SUM_W + 3;
  localparam PREFIX_BITS = (ENTRIES + 1) * SUM_W;
  localparam TOP_BITS = (ENTRIES + 1) * TOP_W;
  localparam WW = ((NW > RESV_W) ? NW : RESV_W) + 2;

  // class offers are capped at one packet, which is all a deficit can use
  localparam OFFER_W = CELLS_W;
  localparam [DW-1:0] MAX_CELLS = `SBM_MAX_CELLS;
  localparam [TOP_W-1:0] MAX_TOP = `SBM_MAX_CELLS;

  // first set flag, as a window position
  function [COUNT_W-1:0] first_set;
    input [ENTRIES:0] reached;
    input [COUNT_W-1:0] count;
    integer entry;
    begin
      first_set = {COUNT_W{1'b0}};
      for (entry = 1; entry <= ENTRIES; entry = entry + 1) begin
        if (entry <= count && reached[entry] && !reached[entry-1])
          first_set = first_set | entry[COUNT_W-1:0];
      end
    end
  endfunction

  wire [QUEUE_W-1:0] arrival_queue = {arrival_port, arrival_class};
  wire signed [DW-1:0] need = {{(DW - CELLS_W) {1'b0}}, arrival_cells};

  // The surplus of the arrival before comes in apart from its spent cells and port change,
  // and is added as the last term of the sums that need it.
  wire signed [DW-1:0] spent = spent_in - surplus_in;
  wire signed [DW-1:0] avail = arrival_avail;
  wire signed [DW-1:0] room_left = avail - spent_in + surplus_in;
  wire signed [DW-1:0] visible = room_left[DW-1] ? {DW{1'b0}} : room_left;
  wire fits_free = visible >= need;
  wire signed [DW-1:0] deficit = fits_free ? {DW{1'b0}} : need - visible;

  // Offers and whole-packet ends of every queue, before the victim is known. The window
  // sums are compared against the queue's top (base plus one packet) and limit (base plus
  // least), which a claim of whole packets leaves unchanged, so no sum is formed per entry.
  reg [QUEUES*OFFER_W-1:0] queue_offer;
  reg [QUEUES*SUM_W-1:0] queue_end;
  reg [QUEUES*ENTRIES-1:0] queue_full;

  always @* begin : queue_offers
    integer queue;
    integer entry;
    reg [ENTRIES:0] reached;
    reg [SUM_W-1:0] prefix;
    reg [SUM_W-1:0] base;
    reg [TOP_W-1:0] top;
    reg signed [LIMIT_W-1:0] limit;
    reg [SUM_W-1:0] stop_end;
    reg empty;
    reg wide;
    reg signed [DW-1:0] least;
    reg signed [DW-1:0] capped;
    reg unused_high;

    unused_high = 1'b0;
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      least  = least_in[queue*DW+:DW];
      capped = least;
      if (least < $signed({DW{1'b0}})) capped = {DW{1'b0}};
      if (least > $signed(MAX_CELLS)) capped = MAX_CELLS;
      queue_offer[queue*OFFER_W+:OFFER_W] = capped[OFFER_W-1:0];
      unused_high = unused_high ^ (^capped[DW-1:OFFER_W]);

      base = base_in[queue*SUM_W+:SUM_W];
      top = top_in[queue*TOP_W+:TOP_W];
      limit = limit_in[queue*LIMIT_W+:LIMIT_W];
      empty = (limit <= $signed({2'b00, base}));
      wide = (limit >= $signed({1'b0, top}));

      reached[0] = 1'b0;
      for (entry = 1; entry <= ENTRIES; entry = entry + 1) begin
        prefix = window_prefix[(queue*(ENTRIES+1)+entry)*SUM_W+:SUM_W];
        reached[entry] = live_in[queue*ENTRIES+entry-1]
            && (empty || {1'b0, prefix} >= top || $signed({2'b00, prefix}) >= limit);
      end
      stop_end = {SUM_W{1'b0}};
      for (entry = 1; entry <= ENTRIES; entry = entry + 1) begin
        if (reached[entry] && !reached[entry-1])
          stop_end = stop_end | window_prefix[(queue*(ENTRIES+1)+entry)*SUM_W+:SUM_W];
      end

      queue_full[queue*ENTRIES+:ENTRIES] = reached[ENTRIES:1];
      if (empty) queue_end[queue*SUM_W+:SUM_W] = base;
      else if (reached[ENTRIES:1] != {ENTRIES{1'b0}}) queue_end[queue*SUM_W+:SUM_W] = stop_end;
      else if (wide) queue_end[queue*SUM_W+:SUM_W] = top[SUM_W-1:0];
      else queue_end[queue*SUM_W+:SUM_W] = limit[SUM_W-1:0];
    end
  end

  // victim port from the pair leads and this cycle's port changes, ties to the lower index
  reg [PORTS-1:0] port_best;

  always @* begin : victim_search
    integer port;
    integer other;
    integer pair;
    reg signed [DW-1:0] lead;
    reg [PORTS*PORTS-1:0] ahead;

    pair  = 0;
    ahead = {PORTS * PORTS{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      for (other = port + 1; other < PORTS; other = other + 1) begin
        lead = $signed(arrival_lead[pair*DW+:DW]) + $signed(port_change_in[port*DW+:DW]) -
            $signed(port_change_in[other*DW+:DW]) - (victim_in[port] ? surplus_in : {DW{1'b0}}) +
            (victim_in[other] ? surplus_in : {DW{1'b0}});
        ahead[port*PORTS+other] = !lead[DW-1];
        ahead[other*PORTS+port] = lead[DW-1];
        pair = pair + 1;
      end
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      port_best[port] = 1'b1;
      for (other = 0; other < PORTS; other = other + 1) begin
        if (other != port && !ahead[port*PORTS+other]) port_best[port] = 1'b0;
      end
    end
  end

  always @* begin : select_port
    integer port;
    victim_port = {PORT_W{1'b0}};
    for (port = PORTS - 1; port >= 0; port = port - 1)
    if (port_best[port]) victim_port = port[PORT_W-1:0];
  end

  // classes of the victim port, picked with the one-hot best flags
  reg [    CLASSES*OFFER_W-1:0] offer;
  reg [    CLASSES*ENTRIES-1:0] class_full;
  reg [    CLASSES*ENTRIES-1:0] class_live;
  reg [CLASSES*PREFIX_BITS-1:0] class_prefix;
  reg [   CLASSES*TOP_BITS-1:0] class_top;
  reg [    CLASSES*COUNT_W-1:0] class_count;
  reg [    CLASSES*COUNT_W-1:0] class_first;
  reg [      CLASSES*SUM_W-1:0] class_base;
  reg [      CLASSES*SUM_W-1:0] class_left;
  reg [    CLASSES*LIMIT_W-1:0] class_limit;

  always @* begin : class_select
    integer port;
    integer class_index;
    reg [QUEUE_W-1:0] queue;
    reg allowed;

    offer = {CLASSES * OFFER_W{1'b0}};
    class_full = {CLASSES * ENTRIES{1'b0}};
    class_live = {CLASSES * ENTRIES{1'b0}};
    class_prefix = {CLASSES * PREFIX_BITS{1'b0}};
    class_top = {CLASSES * TOP_BITS{1'b0}};
    class_count = {CLASSES * COUNT_W{1'b0}};
    class_first = {CLASSES * COUNT_W{1'b0}};
    class_base = {CLASSES * SUM_W{1'b0}};
    class_left = {CLASSES * SUM_W{1'b0}};
    class_limit = {CLASSES * LIMIT_W{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        queue = {port[PORT_W-1:0], class_index[CLASS_W-1:0]};
        allowed = port_best[port]
            && !(port[PORT_W-1:0] == arrival_port && class_index[CLASS_W-1:0] >= arrival_class);
        offer[class_index*OFFER_W+:OFFER_W] = offer[class_index*OFFER_W+:OFFER_W]
            | (queue_offer[queue*OFFER_W+:OFFER_W] & {OFFER_W{allowed}});
        class_full[class_index*ENTRIES+:ENTRIES] = class_full[class_index*ENTRIES+:ENTRIES]
            | (queue_full[queue*ENTRIES+:ENTRIES] & {ENTRIES{port_best[port]}});
        class_live[class_index*ENTRIES+:ENTRIES] = class_live[class_index*ENTRIES+:ENTRIES]
            | (live_in[queue*ENTRIES+:ENTRIES] & {ENTRIES{port_best[port]}});
        class_prefix[class_index*PREFIX_BITS+:PREFIX_BITS] =
            class_prefix[class_index*PREFIX_BITS+:PREFIX_BITS]
            | (window_prefix[queue*PREFIX_BITS+:PREFIX_BITS] & {PREFIX_BITS{port_best[port]}});
        class_top[class_index*TOP_BITS+:TOP_BITS] = class_top[class_index*TOP_BITS+:TOP_BITS]
            | (window_top[queue*TOP_BITS+:TOP_BITS] & {TOP_BITS{port_best[port]}});
        class_count[class_index*COUNT_W+:COUNT_W] = class_count[class_index*COUNT_W+:COUNT_W]
            | (window_count[queue*COUNT_W+:COUNT_W] & {COUNT_W{port_best[port]}});
        class_first[class_index*COUNT_W+:COUNT_W] = class_first[class_index*COUNT_W+:COUNT_W]
            | (pops_in[queue*COUNT_W+:COUNT_W] & {COUNT_W{port_best[port]}});
        class_base[class_index*SUM_W+:SUM_W] = class_base[class_index*SUM_W+:SUM_W]
            | (base_in[queue*SUM_W+:SUM_W] & {SUM_W{port_best[port]}});
        class_left[class_index*SUM_W+:SUM_W] = class_left[class_index*SUM_W+:SUM_W]
            | (left_in[queue*SUM_W+:SUM_W] & {SUM_W{port_best[port]}});
        class_limit[class_index*LIMIT_W+:LIMIT_W] = class_limit[class_index*LIMIT_W+:LIMIT_W]
            | (limit_in[queue*LIMIT_W+:LIMIT_W] & {LIMIT_W{port_best[port]}});
      end
    end
  end

  // Each class stops at the first window sum at or above its mark, the deficit moved up by
  // the class's base and down by the whole gains of the classes below. Marks, rests and
  // offer totals are formed for every port while the victim is searched, and picked after.
  reg [PORTS*CLASSES*TAKEN_W-1:0] port_gain;

  always @* begin : port_gains
    integer port;
    integer class_index;
    reg [QUEUE_W-1:0] queue;
    for (port = 0; port < PORTS; port = port + 1) begin
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        queue = {port[PORT_W-1:0], class_index[CLASS_W-1:0]};
        port_gain[queue*TAKEN_W+:TAKEN_W] = queue_end[queue*SUM_W+:TAKEN_W] - base_in[queue*SUM_W+:TAKEN_W];
        if (port[PORT_W-1:0] == arrival_port && class_index[CLASS_W-1:0] >= arrival_class)
          port_gain[queue*TAKEN_W+:TAKEN_W] = {TAKEN_W{1'b0}};
      end
    end
  end

  reg [PORTS*CLASSES*MARK_W-1:0] port_mark;
  reg [PORTS*CLASSES*MARK_W-1:0] port_rest;
  reg [            PORTS*DW-1:0] port_offer;

  always @* begin : port_marks
    integer port;
    integer class_index;
    integer lower;
    reg [QUEUE_W-1:0] queue;
    reg signed [MARK_W-1:0] prior;

    for (port = 0; port < PORTS; port = port + 1) begin
      port_offer[port*DW+:DW] = {DW{1'b0}};
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        queue = {port[PORT_W-1:0], class_index[CLASS_W-1:0]};
        if (!(port[PORT_W-1:0] == arrival_port && class_index[CLASS_W-1:0] >= arrival_class))
          port_offer[port*DW+:DW] = port_offer[port*DW+:DW]
              + {{(DW - OFFER_W) {1'b0}}, queue_offer[queue*OFFER_W+:OFFER_W]};
        prior = {MARK_W{1'b0}};
        for (lower = 0; lower < class_index; lower = lower + 1) begin
          prior = prior + {{(MARK_W - TAKEN_W) {1'b0}}, port_gain[(port*CLASSES+lower)*TAKEN_W+:TAKEN_W]};
        end
        port_rest[queue*MARK_W+:MARK_W] = {{(MARK_W - DW) {deficit[DW-1]}}, deficit} - prior;
        port_mark[queue*MARK_W+:MARK_W] = {{(MARK_W - DW) {deficit[DW-1]}}, deficit} - prior
            + $signed({{(MARK_W - SUM_W) {1'b0}}, base_in[queue*SUM_W+:SUM_W]});
      end
    end
  end

  reg [CLASSES*MARK_W-1:0] mark;
  reg [CLASSES*MARK_W-1:0] class_rest;
  reg [            DW-1:0] offer_total;

  always @* begin : class_marks
    integer port;
    integer class_index;
    reg [QUEUE_W-1:0] queue;

    mark = {CLASSES * MARK_W{1'b0}};
    class_rest = {CLASSES * MARK_W{1'b0}};
    offer_total = {DW{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      offer_total = offer_total | (port_offer[port*DW+:DW] & {DW{port_best[port]}});
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        queue = {port[PORT_W-1:0], class_index[CLASS_W-1:0]};
        mark[class_index*MARK_W+:MARK_W] = mark[class_index*MARK_W+:MARK_W]
            | (port_mark[queue*MARK_W+:MARK_W] & {MARK_W{port_best[port]}});
        class_rest[class_index*MARK_W+:MARK_W] = class_rest[class_index*MARK_W+:MARK_W]
            | (port_rest[queue*MARK_W+:MARK_W] & {MARK_W{port_best[port]}});
      end
    end
  end

  // The window sum at the stop entry, less the mark, is the surplus of the class that
  // finishes the claim.
  reg [       CLASSES*NAMED_W-1:0] class_named;
  reg [       CLASSES*TAKEN_W-1:0] class_cells;
  reg [      CLASSES*BEYOND_W-1:0] class_beyond;
  reg [            CLASSES*DW-1:0] class_taken;
  reg [         CLASSES*SUM_W-1:0] class_end;
  reg [               CLASSES-1:0] class_used;
  reg [               CLASSES-1:0] class_found;
  reg [       CLASSES*ENTRIES-1:0] class_live_next;
  reg [         CLASSES*TOP_W-1:0] class_top_next;
  reg [       CLASSES*LIMIT_W-1:0] class_limit_next;
  reg [                    DW-1:0] surplus;

  reg [CLASSES*ENTRIES*MARK_W-1:0] class_excess;

  always @* begin : class_covers
    integer class_index;
    integer entry;
    reg [COUNT_W-1:0] count;
    reg [COUNT_W-1:0] first;
    reg [SUM_W-1:0] base;
    reg [SUM_W-1:0] left;
    reg [ENTRIES:0] reached;
    reg [ENTRIES:0] stop_at;
    reg [COUNT_W-1:0] stop;
    reg signed [MARK_W-1:0] mark_class;
    reg signed [MARK_W-1:0] rest;
    reg signed [DW-1:0] target;
    reg signed [MARK_W-1:0] excess;
    reg signed [MARK_W-1:0] excess_at_stop;
    reg [SUM_W-1:0] end_at_stop;
    reg [TOP_W-1:0] top_at_stop;
    reg signed [LIMIT_W-1:0] limit;

    surplus = {DW{1'b0}};
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      count = class_count[class_index*COUNT_W+:COUNT_W];
      first = class_first[class_index*COUNT_W+:COUNT_W];
      base = class_base[class_index*SUM_W+:SUM_W];
      left = class_left[class_index*SUM_W+:SUM_W];
      limit = class_limit[class_index*LIMIT_W+:LIMIT_W];
      mark_class = mark[class_index*MARK_W+:MARK_W];
      rest = class_rest[class_index*MARK_W+:MARK_W];
      if (rest < $signed({{(MARK_W - OFFER_W) {1'b0}}, offer[class_index*OFFER_W+:OFFER_W]}))
        target = rest[DW-1:0];
      else target = {{(DW - OFFER_W) {1'b0}}, offer[class_index*OFFER_W+:OFFER_W]};
      if (target < $signed({DW{1'b0}})) target = {DW{1'b0}};

      reached[0] = 1'b0;
      for (entry = 1; entry <= ENTRIES; entry = entry + 1) begin
        excess = $signed({{(MARK_W - SUM_W) {1'b0}},
                          class_prefix[(class_index*(ENTRIES+1)+entry)*SUM_W+:SUM_W]}) - mark_class;
        class_excess[(class_index*ENTRIES+entry-1)*MARK_W+:MARK_W] = excess;
        reached[entry] = class_live[class_index*ENTRIES+entry-1]
            && (class_full[class_index*ENTRIES+entry-1] || !excess[MARK_W-1]);
      end
      stop = first_set(reached, count);
      class_found[class_index] = (reached[ENTRIES:1] != {ENTRIES{1'b0}});
      excess_at_stop = {MARK_W{1'b0}};
      end_at_stop = {SUM_W{1'b0}};
      top_at_stop = {TOP_W{1'b0}};
      stop_at = {(ENTRIES + 1) {1'b0}};
      for (entry = 1; entry <= ENTRIES; entry = entry + 1) begin
        stop_at[entry] = reached[entry] && !reached[entry-1];
        if (stop_at[entry]) begin
          excess_at_stop = excess_at_stop | class_excess[(class_index*ENTRIES+entry-1)*MARK_W+:MARK_W];
          end_at_stop = end_at_stop | class_prefix[(class_index*(ENTRIES+1)+entry)*SUM_W+:SUM_W];
          top_at_stop = top_at_stop | class_top[(class_index*(ENTRIES+1)+entry)*TOP_W+:TOP_W];
        end
      end

      class_used[class_index] = (target != {DW{1'b0}});
      class_live_next[class_index*ENTRIES+:ENTRIES] = {ENTRIES{1'b0}};
      class_top_next[class_index*TOP_W+:TOP_W] = {1'b0, base + left} + MAX_TOP;
      class_limit_next[class_index*LIMIT_W+:LIMIT_W] = limit;
      if (!class_used[class_index]) begin
        class_named[class_index*NAMED_W+:NAMED_W] = {NAMED_W{1'b0}};
        class_cells[class_index*TAKEN_W+:TAKEN_W] = {TAKEN_W{1'b0}};
        class_beyond[class_index*BEYOND_W+:BEYOND_W] = {BEYOND_W{1'b0}};
        class_end[class_index*SUM_W+:SUM_W] = base;
      end else if (class_found[class_index]) begin
        class_named[class_index*NAMED_W+:NAMED_W] = stop - first;
        class_cells[class_index*TAKEN_W+:TAKEN_W] = end_at_stop[TAKEN_W-1:0] - base[TAKEN_W-1:0];
        class_beyond[class_index*BEYOND_W+:BEYOND_W] = {BEYOND_W{1'b0}};
        class_end[class_index*SUM_W+:SUM_W] = end_at_stop;
        class_live_next[class_index*ENTRIES+:ENTRIES] = reached[ENTRIES:1] & ~stop_at[ENTRIES:1];
        class_top_next[class_index*TOP_W+:TOP_W] = top_at_stop;
        if (!excess_at_stop[MARK_W-1]) surplus = surplus | excess_at_stop[DW-1:0];
      end else begin
        class_named[class_index*NAMED_W+:NAMED_W] = count - first;
        class_cells[class_index*TAKEN_W+:TAKEN_W] = left[TAKEN_W-1:0];
        class_beyond[class_index*BEYOND_W+:BEYOND_W] = target[BEYOND_W-1:0] - left[BEYOND_W-1:0];
        class_end[class_index*SUM_W+:SUM_W] = base + left;
        class_limit_next[class_index*LIMIT_W+:LIMIT_W] = limit +
            $signed({{(LIMIT_W - SUM_W) {1'b0}}, left}) - {{(LIMIT_W - DW) {target[DW-1]}}, target};
      end
      // cells and beyond cells together: the stop entry's total, else the whole target
      if (!class_used[class_index]) class_taken[class_index*DW+:DW] = {DW{1'b0}};
      else if (class_found[class_index])
        class_taken[class_index*DW+:DW] = {
          {(DW - TAKEN_W) {1'b0}}, class_cells[class_index*TAKEN_W+:TAKEN_W]
        };
      else class_taken[class_index*DW+:DW] = target;
    end
  end

  // threshold test of the DT build, on full-width counts
  reg dt_fits;

  always @* begin : threshold
    reg [WW-1:0] queue_after;
    reg [WW-1:0] free_work;
    reg [WW+8-1:0] limit;
    reg signed [ALPHA_W-1:0] exponent;

    queue_after = {{(WW - NW) {1'b0}}, queue_len[arrival_queue*NW+:NW]}
        + {{(WW - DW) {added_in[arrival_queue*DW+DW-1]}}, added_in[arrival_queue*DW+:DW]}
        - {{(WW - DW) {taken_in[arrival_queue*DW+DW-1]}}, taken_in[arrival_queue*DW+:DW]}
        + {{(WW - CELLS_W) {1'b0}}, arrival_cells};
    free_work = {{(WW - NW) {1'b0}}, free_start} - {{(WW - DW) {spent[DW-1]}}, spent};
    exponent = alpha[arrival_class*ALPHA_W+:ALPHA_W];
    if (exponent < 0) limit = {8'd0, free_work} >> (-exponent);
    else limit = {8'd0, free_work} << exponent;
    dt_fits = (queue_after <= {{(WW - RESV_W) {1'b0}}, resv[arrival_class*RESV_W+:RESV_W]})
        || ({8'd0, queue_after} <= limit);
  end

  // spent cells, with the surplus left for the next arrival to add
  always @* begin : spent_carry
    spent_out   = spent_in - surplus_in;
    surplus_out = {DW{1'b0}};
    if (claimed) begin
      spent_out   = spent_in - surplus_in + visible;
      surplus_out = surplus;
    end else if (admitted) spent_out = spent_in - surplus_in + need;
  end

  // verdict and the changes left for the next arrival
  always @* begin : decide
    integer class_index;
    integer port;
    reg [QUEUE_W-1:0] queue;
    reg [DW-1:0] cells;
    reg enough;

    queue = {QUEUE_W{1'b0}};
    cells = {DW{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      port_change_out[port*DW+:DW] = port_change_in[port*DW+:DW]
          - (victim_in[port] ? surplus_in : {DW{1'b0}});
    end
    victim_out = {PORTS{1'b0}};
    elig_out = elig_in;
    room_out = room_in;
    least_out = least_in;
    base_out = base_in;
    left_out = left_in;
    pops_out = pops_in;
    taken_out = taken_in;
    added_out = added_in;
    live_out = live_in;
    top_out = top_in;
    limit_out = limit_in;
    admitted = 1'b0;
    claimed = 1'b0;
    victim_class = {CLASS_W{1'b0}};
    named = {8 * NAMED_W{1'b0}};
    beyond = {8 * BEYOND_W{1'b0}};
    taken = {8 * TAKEN_W{1'b0}};
    offset = {8 * COUNT_W{1'b0}};
    enough = (offer_total >= deficit);

    if (arrival_malformed) code = `SBM_VERDICT_DROP_MALFORMED;
    else if (PUSHOUT == 0) begin
      if (fits_free && dt_fits) begin
        code = `SBM_VERDICT_ADMIT;
        admitted = 1'b1;
      end else code = `SBM_VERDICT_DROP_THRESHOLD;
    end else if (fits_free) begin
      code = `SBM_VERDICT_ADMIT;
      admitted = 1'b1;
    end else if (enough) begin
      code = `SBM_VERDICT_ADMIT_PUSHOUT;
      admitted = 1'b1;
      claimed = 1'b1;
    end else code = `SBM_VERDICT_DROP_POLICY;

    if (!arrival_valid) begin
      admitted = 1'b0;
      claimed  = 1'b0;
    end

    if (admitted) begin
      added_out[arrival_queue*DW+:DW] = added_in[arrival_queue*DW+:DW] + need;
      room_out[arrival_queue*DW+:DW]  = room_in[arrival_queue*DW+:DW] + need;
      if ($signed(room_out[arrival_queue*DW+:DW]) < $signed(elig_in[arrival_queue*DW+:DW]))
        least_out[arrival_queue*DW+:DW] = room_out[arrival_queue*DW+:DW];
      else least_out[arrival_queue*DW+:DW] = elig_in[arrival_queue*DW+:DW];
      limit_out[arrival_queue*LIMIT_W+:LIMIT_W] =
          $signed({{(LIMIT_W - SUM_W) {1'b0}}, base_in[arrival_queue*SUM_W+:SUM_W]}) +
          {{(LIMIT_W - DW) {least_out[arrival_queue*DW+DW-1]}}, least_out[arrival_queue*DW+:DW]};
      port_change_out[arrival_port*DW+:DW] = port_change_out[arrival_port*DW+:DW] + need;
    end

    if (claimed) begin
      port_change_out[victim_port*DW+:DW] = port_change_out[victim_port*DW+:DW] - deficit;
      victim_out = port_best;
      for (class_index = CLASSES - 1; class_index >= 0; class_index = class_index - 1) begin
        queue = {victim_port, class_index[CLASS_W-1:0]};
        cells = class_taken[class_index*DW+:DW];
        taken_out[queue*DW+:DW] = taken_in[queue*DW+:DW] + cells;
        elig_out[queue*DW+:DW] = elig_in[queue*DW+:DW] - cells;
        room_out[queue*DW+:DW] = room_out[queue*DW+:DW] - cells;
        least_out[queue*DW+:DW] = least_out[queue*DW+:DW] - cells;
        base_out[queue*SUM_W+:SUM_W] = class_end[class_index*SUM_W+:SUM_W];
        left_out[queue*SUM_W+:SUM_W] = left_in[queue*SUM_W+:SUM_W]
            - {{(SUM_W - TAKEN_W) {1'b0}}, class_cells[class_index*TAKEN_W+:TAKEN_W]};
        pops_out[queue*COUNT_W+:COUNT_W] = pops_in[queue*COUNT_W+:COUNT_W]
            + class_named[class_index*NAMED_W+:NAMED_W];
        named[class_index*NAMED_W+:NAMED_W] = class_named[class_index*NAMED_W+:NAMED_W];
        beyond[class_index*BEYOND_W+:BEYOND_W] = class_beyond[class_index*BEYOND_W+:BEYOND_W];
        taken[class_index*TAKEN_W+:TAKEN_W] = cells[TAKEN_W-1:0];
        offset[class_index*COUNT_W+:COUNT_W] = class_first[class_index*COUNT_W+:COUNT_W];
        if (class_used[class_index]) begin
          victim_class = class_index[CLASS_W-1:0];
          live_out[queue*ENTRIES+:ENTRIES] = class_live_next[class_index*ENTRIES+:ENTRIES];
          top_out[queue*TOP_W+:TOP_W] = class_top_next[class_index*TOP_W+:TOP_W];
          limit_out[queue*LIMIT_W+:LIMIT_W] = class_limit_next[class_index*LIMIT_W+:LIMIT_W];
        end
      end
    end
  end

endmodule
