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

    input wire [                               8*`SBM_RESV_W-1:0] resv,
    input wire [                              8*`SBM_ALPHA_W-1:0] alpha,
    input wire [64*(`SBM_WINDOW_PACKETS+1)*`SBM_WINDOW_SUM_W-1:0] window_prefix,
    input wire [                      64*`SBM_WINDOW_COUNT_W-1:0] window_count,
    input wire [                    64*($clog2(NUM_CELLS)+1)-1:0] queue_len,
    input wire [                       ($clog2(NUM_CELLS)+1)-1:0] free_start,

    input wire [          `SBM_DELTA_W-1:0] spent_in,
    input wire [        8*`SBM_DELTA_W-1:0] port_change_in,
    input wire [       64*`SBM_DELTA_W-1:0] elig_in,
    input wire [       64*`SBM_DELTA_W-1:0] room_in,
    input wire [       64*`SBM_DELTA_W-1:0] least_in,
    input wire [  64*`SBM_WINDOW_SUM_W-1:0] base_in,
    input wire [  64*`SBM_WINDOW_SUM_W-1:0] left_in,
    input wire [64*`SBM_WINDOW_COUNT_W-1:0] pops_in,
    input wire [       64*`SBM_DELTA_W-1:0] taken_in,
    input wire [       64*`SBM_DELTA_W-1:0] added_in,

    output reg [          `SBM_DELTA_W-1:0] spent_out,
    output reg [        8*`SBM_DELTA_W-1:0] port_change_out,
    output reg [       64*`SBM_DELTA_W-1:0] elig_out,
    output reg [       64*`SBM_DELTA_W-1:0] room_out,
    output reg [       64*`SBM_DELTA_W-1:0] least_out,
    output reg [  64*`SBM_WINDOW_SUM_W-1:0] base_out,
    output reg [  64*`SBM_WINDOW_SUM_W-1:0] left_out,
    output reg [64*`SBM_WINDOW_COUNT_W-1:0] pops_out,
    output reg [       64*`SBM_DELTA_W-1:0] taken_out,
    output reg [       64*`SBM_DELTA_W-1:0] added_out,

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
  localparam PREFIX_BITS = (ENTRIES + 1) * SUM_W;
  localparam WW = ((NW > RESV_W) ? NW : RESV_W) + 2;

  // class offers are capped at one packet, which is all a deficit can use
  localparam OFFER_W = CELLS_W;
  localparam [DW-1:0] MAX_CELLS = `SBM_MAX_CELLS;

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
  wire signed [DW-1:0] spent = spent_in;
  wire signed [DW-1:0] avail = arrival_avail;
  wire signed [DW-1:0] room_left = avail - spent;
  wire signed [DW-1:0] visible = room_left[DW-1] ? {DW{1'b0}} : room_left;
  wire fits_free = visible >= need;
  wire signed [DW-1:0] deficit = fits_free ? {DW{1'b0}} : need - visible;

  // offers and whole-packet gains of every queue, before the victim is known
  localparam RUN_BITS = ENTRIES * SUM_W;

  reg [ QUEUES*OFFER_W-1:0] queue_offer;
  reg [ QUEUES*TAKEN_W-1:0] queue_gain;
  reg [ QUEUES*ENTRIES-1:0] queue_full;
  reg [ QUEUES*ENTRIES-1:0] queue_live;
  reg [QUEUES*RUN_BITS-1:0] queue_run;

  always @* begin : queue_offers
    integer queue;
    integer entry;
    reg [COUNT_W-1:0] count;
    reg [ENTRIES:0] reached;
    reg [ENTRIES:0] live;
    reg [COUNT_W-1:0] stop;
    reg [TAKEN_W-1:0] cells;
    reg signed [DW-1:0] least;
    reg signed [DW-1:0] capped;
    reg [OFFER_W-1:0] full;
    reg signed [DW-1:0] excess;

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      count  = window_count[queue*COUNT_W+:COUNT_W];
      least  = least_in[queue*DW+:DW];
      capped = least;
      if (least < $signed({DW{1'b0}})) capped = {DW{1'b0}};
      if (least > $signed(MAX_CELLS)) capped = MAX_CELLS;
      full = capped[OFFER_W-1:0];

      reached[0] = 1'b0;
      live[0] = 1'b0;
      cells = {TAKEN_W{1'b0}};
      for (entry = 1; entry <= ENTRIES; entry = entry + 1) begin
        queue_run[(queue*ENTRIES+entry-1)*SUM_W+:SUM_W] =
            window_prefix[(queue*(ENTRIES+1)+entry)*SUM_W+:SUM_W] - base_in[queue*SUM_W+:SUM_W];
        excess = $signed({{(DW - SUM_W) {1'b0}},
                          window_prefix[(queue*(ENTRIES+1)+entry)*SUM_W+:SUM_W]}) -
            $signed({{(DW - SUM_W) {1'b0}}, base_in[queue*SUM_W+:SUM_W]}) - capped;
        live[entry] = entry <= count && entry > pops_in[queue*COUNT_W+:COUNT_W];
        reached[entry] = live[entry] && !excess[DW-1];
      end
      stop = first_set(reached, count);
      for (entry = 1; entry <= ENTRIES; entry = entry + 1) begin
        if (stop == entry[COUNT_W-1:0]) cells = queue_run[(queue*ENTRIES+entry-1)*SUM_W+:TAKEN_W];
      end

      queue_offer[queue*OFFER_W+:OFFER_W] = full;
      queue_full[queue*ENTRIES+:ENTRIES]  = reached[ENTRIES:1];
      queue_live[queue*ENTRIES+:ENTRIES]  = live[ENTRIES:1];
      if (capped == {DW{1'b0}}) queue_gain[queue*TAKEN_W+:TAKEN_W] = {TAKEN_W{1'b0}};
      else if (reached[ENTRIES:1] != {ENTRIES{1'b0}}) queue_gain[queue*TAKEN_W+:TAKEN_W] = cells;
      else queue_gain[queue*TAKEN_W+:TAKEN_W] = {{(TAKEN_W - OFFER_W) {1'b0}}, full};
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
            $signed(port_change_in[other*DW+:DW]);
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
  reg [    CLASSES*TAKEN_W-1:0] gain;
  reg [    CLASSES*ENTRIES-1:0] class_full;
  reg [    CLASSES*ENTRIES-1:0] class_live;
  reg [   CLASSES*RUN_BITS-1:0] class_run;
  reg [CLASSES*PREFIX_BITS-1:0] class_prefix;
  reg [    CLASSES*COUNT_W-1:0] class_count;
  reg [    CLASSES*COUNT_W-1:0] class_first;
  reg [      CLASSES*SUM_W-1:0] class_base;
  reg [      CLASSES*SUM_W-1:0] class_left;

  always @* begin : class_select
    integer port;
    integer class_index;
    reg [QUEUE_W-1:0] queue;
    reg allowed;

    offer = {CLASSES * OFFER_W{1'b0}};
    gain = {CLASSES * TAKEN_W{1'b0}};
    class_full = {CLASSES * ENTRIES{1'b0}};
    class_live = {CLASSES * ENTRIES{1'b0}};
    class_run = {CLASSES * RUN_BITS{1'b0}};
    class_prefix = {CLASSES * PREFIX_BITS{1'b0}};
    class_count = {CLASSES * COUNT_W{1'b0}};
    class_first = {CLASSES * COUNT_W{1'b0}};
    class_base = {CLASSES * SUM_W{1'b0}};
    class_left = {CLASSES * SUM_W{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        queue = {port[PORT_W-1:0], class_index[CLASS_W-1:0]};
        allowed = port_best[port]
            && !(port[PORT_W-1:0] == arrival_port && class_index[CLASS_W-1:0] >= arrival_class);
        offer[class_index*OFFER_W+:OFFER_W] = offer[class_index*OFFER_W+:OFFER_W]
            | (queue_offer[queue*OFFER_W+:OFFER_W] & {OFFER_W{allowed}});
        gain[class_index*TAKEN_W+:TAKEN_W] = gain[class_index*TAKEN_W+:TAKEN_W]
            | (queue_gain[queue*TAKEN_W+:TAKEN_W] & {TAKEN_W{allowed}});
        class_full[class_index*ENTRIES+:ENTRIES] = class_full[class_index*ENTRIES+:ENTRIES]
            | (queue_full[queue*ENTRIES+:ENTRIES] & {ENTRIES{port_best[port]}});
        class_live[class_index*ENTRIES+:ENTRIES] = class_live[class_index*ENTRIES+:ENTRIES]
            | (queue_live[queue*ENTRIES+:ENTRIES] & {ENTRIES{port_best[port]}});
        class_run[class_index*RUN_BITS+:RUN_BITS] = class_run[class_index*RUN_BITS+:RUN_BITS]
            | (queue_run[queue*RUN_BITS+:RUN_BITS] & {RUN_BITS{port_best[port]}});
        class_prefix[class_index*PREFIX_BITS+:PREFIX_BITS] =
            class_prefix[class_index*PREFIX_BITS+:PREFIX_BITS]
            | (window_prefix[queue*PREFIX_BITS+:PREFIX_BITS] & {PREFIX_BITS{port_best[port]}});
        class_count[class_index*COUNT_W+:COUNT_W] = class_count[class_index*COUNT_W+:COUNT_W]
            | (window_count[queue*COUNT_W+:COUNT_W] & {COUNT_W{port_best[port]}});
        class_first[class_index*COUNT_W+:COUNT_W] = class_first[class_index*COUNT_W+:COUNT_W]
            | (pops_in[queue*COUNT_W+:COUNT_W] & {COUNT_W{port_best[port]}});
        class_base[class_index*SUM_W+:SUM_W] = class_base[class_index*SUM_W+:SUM_W]
            | (base_in[queue*SUM_W+:SUM_W] & {SUM_W{port_best[port]}});
        class_left[class_index*SUM_W+:SUM_W] = class_left[class_index*SUM_W+:SUM_W]
            | (left_in[queue*SUM_W+:SUM_W] & {SUM_W{port_best[port]}});
      end
    end
  end

  // cells of the classes below each class, when each gives its whole gain
  reg [CLASSES*DW-1:0] prior;
  reg [        DW-1:0] offer_total;

  always @* begin : class_prior
    integer class_index;
    integer level;

    offer_total = {DW{1'b0}};
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      offer_total = offer_total + {{(DW - OFFER_W) {1'b0}}, offer[class_index*OFFER_W+:OFFER_W]};
      prior[class_index*DW+:DW] = {{(DW - TAKEN_W) {1'b0}}, gain[class_index*TAKEN_W+:TAKEN_W]};
    end
    for (level = 1; level < CLASSES; level = level * 2) begin
      for (class_index = CLASSES - 1; class_index >= 0; class_index = class_index - 1) begin
        if (class_index >= level)
          prior[class_index*DW+:DW] = prior[class_index*DW+:DW] + prior[(class_index-level)*DW+:DW];
      end
    end
    prior = {prior[(CLASSES-1)*DW-1:0], {DW{1'b0}}};
  end

  // Each class stops at the first window entry that covers its offer or the rest of the
  // deficit. The running total at that entry, less the deficit, is the surplus of the class
  // that finishes the claim.
  reg [   CLASSES*NAMED_W-1:0] class_named;
  reg [   CLASSES*TAKEN_W-1:0] class_cells;
  reg [  CLASSES*BEYOND_W-1:0] class_beyond;
  reg [        CLASSES*DW-1:0] class_taken;
  reg [     CLASSES*SUM_W-1:0] class_end;
  reg [           CLASSES-1:0] class_used;
  reg [                DW-1:0] surplus;

  reg [CLASSES*ENTRIES*DW-1:0] class_excess;

  always @* begin : class_covers
    integer class_index;
    integer entry;
    integer lower;
    reg [COUNT_W-1:0] count;
    reg [COUNT_W-1:0] first;
    reg [SUM_W-1:0] base;
    reg [SUM_W-1:0] left;
    reg [ENTRIES:0] reached;
    reg [COUNT_W-1:0] stop;
    reg signed [DW-1:0] rest;
    reg signed [DW-1:0] target;
    reg signed [DW-1:0] excess;
    reg signed [DW-1:0] excess_at_stop;
    reg [TAKEN_W-1:0] cells_at_stop;
    reg [SUM_W-1:0] end_at_stop;
    reg found;

    surplus = {DW{1'b0}};
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      count = class_count[class_index*COUNT_W+:COUNT_W];
      first = class_first[class_index*COUNT_W+:COUNT_W];
      base = class_base[class_index*SUM_W+:SUM_W];
      left = class_left[class_index*SUM_W+:SUM_W];
      rest = deficit - $signed(prior[class_index*DW+:DW]);
      target = (rest < $signed({{(DW - OFFER_W) {1'b0}}, offer[class_index*OFFER_W+:OFFER_W]})) ?
          rest : {{(DW - OFFER_W) {1'b0}}, offer[class_index*OFFER_W+:OFFER_W]};
      if (target < $signed({DW{1'b0}})) target = {DW{1'b0}};

      // the running total at each entry, as one sum of the gains below
      reached[0] = 1'b0;
      excess_at_stop = {DW{1'b0}};
      cells_at_stop = {TAKEN_W{1'b0}};
      end_at_stop = {SUM_W{1'b0}};
      for (entry = 1; entry <= ENTRIES; entry = entry + 1) begin
        excess = $signed({{(DW - SUM_W) {1'b0}},
                          class_run[(class_index*ENTRIES+entry-1)*SUM_W+:SUM_W]}) - deficit;
        for (lower = 0; lower < class_index; lower = lower + 1) begin
          excess = excess + $signed({{(DW - TAKEN_W) {1'b0}}, gain[lower*TAKEN_W+:TAKEN_W]});
        end
        class_excess[(class_index*ENTRIES+entry-1)*DW+:DW] = excess;
        reached[entry] = class_live[class_index*ENTRIES+entry-1]
            && (class_full[class_index*ENTRIES+entry-1] || !excess[DW-1]);
      end
      stop  = first_set(reached, count);
      found = (stop != {COUNT_W{1'b0}});
      for (entry = 1; entry <= ENTRIES; entry = entry + 1) begin
        if (stop == entry[COUNT_W-1:0]) begin
          excess_at_stop = class_excess[(class_index*ENTRIES+entry-1)*DW+:DW];
          cells_at_stop = class_run[(class_index*ENTRIES+entry-1)*SUM_W+:TAKEN_W];
          end_at_stop = class_prefix[(class_index*(ENTRIES+1)+entry)*SUM_W+:SUM_W];
        end
      end

      class_used[class_index] = (target != {DW{1'b0}});
      if (!class_used[class_index]) begin
        class_named[class_index*NAMED_W+:NAMED_W] = {NAMED_W{1'b0}};
        class_cells[class_index*TAKEN_W+:TAKEN_W] = {TAKEN_W{1'b0}};
        class_beyond[class_index*BEYOND_W+:BEYOND_W] = {BEYOND_W{1'b0}};
        class_end[class_index*SUM_W+:SUM_W] = base;
      end else if (found) begin
        class_named[class_index*NAMED_W+:NAMED_W] = stop - first;
        class_cells[class_index*TAKEN_W+:TAKEN_W] = cells_at_stop;
        class_beyond[class_index*BEYOND_W+:BEYOND_W] = {BEYOND_W{1'b0}};
        class_end[class_index*SUM_W+:SUM_W] = end_at_stop;
        if (!excess_at_stop[DW-1]) surplus = surplus | excess_at_stop;
      end else begin
        class_named[class_index*NAMED_W+:NAMED_W] = count - first;
        class_cells[class_index*TAKEN_W+:TAKEN_W] = left[TAKEN_W-1:0];
        class_beyond[class_index*BEYOND_W+:BEYOND_W] = target[BEYOND_W-1:0] - left[BEYOND_W-1:0];
        class_end[class_index*SUM_W+:SUM_W] = base + left;
      end
      // cells and beyond cells together: the stop entry's total, else the whole target
      if (!class_used[class_index]) class_taken[class_index*DW+:DW] = {DW{1'b0}};
      else if (found) class_taken[class_index*DW+:DW] = {{(DW - TAKEN_W) {1'b0}}, cells_at_stop};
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

  // verdict and the changes left for the next arrival
  always @* begin : decide
    integer class_index;
    reg [QUEUE_W-1:0] queue;
    reg [DW-1:0] cells;
    reg enough;

    queue = {QUEUE_W{1'b0}};
    cells = {DW{1'b0}};
    spent_out = spent_in;
    port_change_out = port_change_in;
    elig_out = elig_in;
    room_out = room_in;
    least_out = least_in;
    base_out = base_in;
    left_out = left_in;
    pops_out = pops_in;
    taken_out = taken_in;
    added_out = added_in;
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
      port_change_out[arrival_port*DW+:DW] = port_change_in[arrival_port*DW+:DW] + need;
      if (!claimed) spent_out = spent_in + need;
    end

    if (claimed) begin
      spent_out = spent_in + visible - surplus;
      port_change_out[victim_port*DW+:DW] = port_change_out[victim_port*DW+:DW] - deficit - surplus;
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
        if (class_used[class_index]) victim_class = class_index[CLASS_W-1:0];
      end
    end
  end

endmodule
