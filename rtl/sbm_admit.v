`include "sbm_defs.vh"

module sbm_admit #(
    parameter NUM_CELLS = 65536,
    parameter PUSHOUT   = 1
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    input  wire [ 3:0] s_desc_valid,
    output wire [ 3:0] s_desc_ready,
    input  wire [11:0] s_desc_port,
    input  wire [11:0] s_desc_class,
    input  wire [55:0] s_desc_length,

    output wire [ 3:0] m_verdict_valid,
    output wire [11:0] m_verdict_code,
    output wire [11:0] m_verdict_victim_port,
    output wire [11:0] m_verdict_victim_class,

    input wire [64*($clog2(NUM_CELLS)+1)-1:0] occ_queue_len,
    input wire [64*($clog2(NUM_CELLS)+1)-1:0] occ_queue_elig,
    input wire [ 8*($clog2(NUM_CELLS)+1)-1:0] occ_port_len,
    input wire [   ($clog2(NUM_CELLS)+1)-1:0] occ_resv_unused,

    input wire [ 7:0] occ_start_valid,
    input wire [47:0] occ_start_queue,
    input wire [55:0] occ_start_cells,

    input wire [8*17-1:0] csr_resv,
    input wire [ 8*4-1:0] csr_alpha,

    input wire [ 3:0] po_report_valid,
    input wire [23:0] po_report_queue,
    input wire [27:0] po_report_cells,

    input wire [4:0] fc_credit_dequeue,
    input wire [4:0] fc_credit_evict,

    input wire tree_afull,

    output wire [ 3:0] adm_valid,
    output wire [23:0] adm_queue,
    output wire [27:0] adm_cells,
    output wire [55:0] adm_length,

    output wire [      3:0] adm_claim_valid,
    output wire [     11:0] adm_claim_port,
    output wire [4*8*7-1:0] adm_claim_take,

    output wire [ 3:0] adm_surplus_valid,
    output wire [23:0] adm_surplus_queue,
    output wire [27:0] adm_surplus_cells,

    output wire [63:0] adm_claim_pending,
    output wire [($clog2(NUM_CELLS)+1)-1:0] adm_free_count,

    output wire [ 3:0] adm_stat_valid,
    output wire [23:0] adm_stat_queue,
    output wire [11:0] adm_stat_code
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
  localparam CODE_W = `SBM_VERDICT_W;
  localparam ALPHA_W = `SBM_ALPHA_W;
  localparam RESV_W = 17;
  localparam CREDIT_W = 5;
  localparam LANES = 4;
  localparam STARTS = 8;

  // working width for counts, reservations and their sums
  localparam WW = ((NW > RESV_W) ? NW : RESV_W) + 2;

  localparam [LEN_W-1:0] MAX_LEN = `SBM_MAX_LEN;
  localparam [WW-1:0] OVERSHOOT = `SBM_EVICT_OVERSHOOT;
  localparam [NW-1:0] ALL_CELLS = NUM_CELLS[NW-1:0];

  localparam QLEN_BITS = QUEUES * NW;
  localparam PLEN_BITS = PORTS * NW;
  localparam TAKE_BITS = CLASSES * CELLS_W;

  // descriptor stage
  reg                       ready_reg;
  reg  [         PIPES-1:0] desc_valid_reg;
  reg  [  PIPES*PORT_W-1:0] desc_port_reg;
  reg  [ PIPES*CLASS_W-1:0] desc_class_reg;
  reg  [   PIPES*LEN_W-1:0] desc_length_reg;

  // verdict stage
  reg  [         PIPES-1:0] verdict_valid_reg;
  reg  [  PIPES*CODE_W-1:0] verdict_code_reg;
  reg  [  PIPES*PORT_W-1:0] verdict_port_reg;
  reg  [ PIPES*CLASS_W-1:0] verdict_class_reg;

  // free count and claim ledger
  reg  [            NW-1:0] free_reg;
  reg  [            NW-1:0] pending_claimed_reg;
  reg  [     QLEN_BITS-1:0] claim_reg;
  reg  [        QUEUES-1:0] claim_pending_reg;

  // occupancy sums the held-back total from its length registers, so the
  // total lags them by one cycle. own is taken from a copy of the same
  // lengths and reservations so that both come from one snapshot.
  reg  [     QLEN_BITS-1:0] len_snapshot_reg;
  reg  [CLASSES*RESV_W-1:0] resv_snapshot_reg;

  wire [         PIPES-1:0] desc_accept = s_desc_valid & {PIPES{ready_reg}};

  assign s_desc_ready = {PIPES{ready_reg}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg      <= 1'b0;
      desc_valid_reg <= {PIPES{1'b0}};
    end else begin
      ready_reg      <= init_done && !tree_afull;
      desc_valid_reg <= desc_accept;
    end
  end

  genvar pipe;
  generate
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin : g_desc
      always @(posedge clk) begin
        if (desc_accept[pipe]) begin
          desc_port_reg[pipe*PORT_W+:PORT_W]    <= s_desc_port[pipe*PORT_W+:PORT_W];
          desc_class_reg[pipe*CLASS_W+:CLASS_W] <= s_desc_class[pipe*CLASS_W+:CLASS_W];
          desc_length_reg[pipe*LEN_W+:LEN_W]    <= s_desc_length[pipe*LEN_W+:LEN_W];
        end
      end
    end
  endgenerate

  // reports, then dequeue starts
  reg [    QLEN_BITS-1:0] base_len;
  reg [    QLEN_BITS-1:0] base_elig;
  reg [    PLEN_BITS-1:0] base_plen;
  reg [    QLEN_BITS-1:0] base_claim;
  reg [           NW-1:0] use_total;
  reg [        LANES-1:0] surplus_valid;
  reg [LANES*CELLS_W-1:0] surplus_cells;

  always @* begin : apply_events
    integer lane;
    integer port;
    reg [QUEUE_W-1:0] queue;
    reg [CELLS_W-1:0] cells;
    reg [NW-1:0] claim;
    reg [NW-1:0] cells_wide;
    reg [NW-1:0] used;
    reg [NW-1:0] surplus;

    base_len = occ_queue_len;
    base_elig = occ_queue_elig;
    base_plen = occ_port_len;
    base_claim = claim_reg;
    use_total = {NW{1'b0}};
    surplus_valid = {LANES{1'b0}};
    surplus_cells = {LANES * CELLS_W{1'b0}};

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      queue = po_report_queue[lane*QUEUE_W+:QUEUE_W];
      cells = po_report_cells[lane*CELLS_W+:CELLS_W];
      cells_wide = {{(NW - CELLS_W) {1'b0}}, cells};
      claim = base_claim[queue*NW+:NW];
      used = (claim < cells_wide) ? claim : cells_wide;
      surplus = cells_wide - used;
      if (po_report_valid[lane]) begin
        base_claim[queue*NW+:NW] = claim - used;
        base_len[queue*NW+:NW] = base_len[queue*NW+:NW] - surplus;
        base_elig[queue*NW+:NW] = base_elig[queue*NW+:NW] - surplus;
        base_plen[queue[QUEUE_W-1-:PORT_W]*NW+:NW] =
            base_plen[queue[QUEUE_W-1-:PORT_W]*NW+:NW] - surplus;
        use_total = use_total + used;
        surplus_valid[lane] = (surplus != {NW{1'b0}});
        surplus_cells[lane*CELLS_W+:CELLS_W] = surplus[CELLS_W-1:0];
      end
    end

    for (port = 0; port < STARTS; port = port + 1) begin
      queue = occ_start_queue[port*QUEUE_W+:QUEUE_W];
      cells_wide = {{(NW - CELLS_W) {1'b0}}, occ_start_cells[port*CELLS_W+:CELLS_W]};
      if (occ_start_valid[port]) begin
        base_len[queue*NW+:NW] = base_len[queue*NW+:NW] - cells_wide;
        base_elig[queue*NW+:NW] = base_elig[queue*NW+:NW] - cells_wide;
        base_plen[queue[QUEUE_W-1-:PORT_W]*NW+:NW] =
            base_plen[queue[QUEUE_W-1-:PORT_W]*NW+:NW] - cells_wide;
      end
    end
  end

  assign adm_surplus_valid = surplus_valid;
  assign adm_surplus_queue = po_report_queue;
  assign adm_surplus_cells = surplus_cells;

  // arrival chain in pipe order
  wire [ PIPES*CODE_W-1:0] decide_code;
  wire [ PIPES*PORT_W-1:0] decide_port;
  wire [PIPES*CLASS_W-1:0] decide_class;

  generate
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin : g_arrival
      wire [   PORT_W-1:0] arrival_port = desc_port_reg[pipe*PORT_W+:PORT_W];
      wire [  CLASS_W-1:0] arrival_class = desc_class_reg[pipe*CLASS_W+:CLASS_W];
      wire [    LEN_W-1:0] arrival_length = desc_length_reg[pipe*LEN_W+:LEN_W];
      wire [  QUEUE_W-1:0] arrival_queue = {arrival_port, arrival_class};

      wire [       NW-1:0] free_in;
      wire [QLEN_BITS-1:0] len_in;
      wire [QLEN_BITS-1:0] elig_in;
      wire [PLEN_BITS-1:0] plen_in;
      wire [QLEN_BITS-1:0] claim_in;

      if (pipe == 0) begin : g_first
        assign free_in  = free_reg;
        assign len_in   = base_len;
        assign elig_in  = base_elig;
        assign plen_in  = base_plen;
        assign claim_in = base_claim;
      end else begin : g_next
        assign free_in  = g_arrival[pipe-1].free_out;
        assign len_in   = g_arrival[pipe-1].len_out;
        assign elig_in  = g_arrival[pipe-1].elig_out;
        assign plen_in  = g_arrival[pipe-1].plen_out;
        assign claim_in = g_arrival[pipe-1].claim_out;
      end

      reg [       NW-1:0] free_out;
      reg [QLEN_BITS-1:0] len_out;
      reg [QLEN_BITS-1:0] elig_out;
      reg [PLEN_BITS-1:0] plen_out;
      reg [QLEN_BITS-1:0] claim_out;
      reg [   CODE_W-1:0] code;
      reg                 admitted;
      reg                 claimed;
      reg [   PORT_W-1:0] victim_port;
      reg [  CLASS_W-1:0] victim_class;
      reg [TAKE_BITS-1:0] take;
      reg [  CELLS_W-1:0] cells;

      always @* begin : decide
        integer port;
        integer class_index;
        reg malformed;
        reg [WW-1:0] free_work;
        reg [WW-1:0] len_arrival;
        reg [WW-1:0] own;
        reg [WW-1:0] others;
        reg [WW-1:0] visible;
        reg [WW-1:0] need;
        reg [WW-1:0] deficit;
        reg [WW-1:0] score;
        reg [WW-1:0] best_score;
        reg [WW-1:0] resv;
        reg [WW-1:0] queue_len;
        reg [WW-1:0] queue_elig;
        reg [WW-1:0] offer;
        reg [WW-1:0] rest;
        reg [WW-1:0] part;
        reg [WW-1:0] taken;
        reg [WW+8-1:0] threshold;
        reg signed [ALPHA_W-1:0] exponent;
        reg [QUEUE_W-1:0] victim_queue;
        reg fits;

        free_out = free_in;
        taken = {WW{1'b0}};
        threshold = {(WW + 8) {1'b0}};
        exponent = {ALPHA_W{1'b0}};
        fits = 1'b0;
        len_out = len_in;
        elig_out = elig_in;
        plen_out = plen_in;
        claim_out = claim_in;
        admitted = 1'b0;
        claimed = 1'b0;
        victim_port = {PORT_W{1'b0}};
        victim_class = {CLASS_W{1'b0}};
        take = {TAKE_BITS{1'b0}};

        // cells of the packet
        cells = arrival_length[`SBM_CELL_SHIFT+:CELLS_W]
            + {{(CELLS_W - 1) {1'b0}}, (arrival_length[`SBM_CELL_SHIFT-1:0] != 0)};
        malformed = (arrival_length == {LEN_W{1'b0}}) || (arrival_length > MAX_LEN);
        need = {{(WW - CELLS_W) {1'b0}}, cells};

        // visible free count
        free_work = {{(WW - NW) {1'b0}}, free_in};
        len_arrival = {{(WW - NW) {1'b0}}, len_in[arrival_queue*NW+:NW]};
        resv = {{(WW - RESV_W) {1'b0}}, resv_snapshot_reg[arrival_class*RESV_W+:RESV_W]};
        queue_len = {{(WW - NW) {1'b0}}, len_snapshot_reg[arrival_queue*NW+:NW]};
        own = (resv > queue_len) ? resv - queue_len : {WW{1'b0}};
        others = {{(WW - NW) {1'b0}}, occ_resv_unused};
        others = (others > own) ? others - own : {WW{1'b0}};
        visible = (free_work > others) ? free_work - others : {WW{1'b0}};

        // victim port, ties to the lower index
        victim_port = {PORT_W{1'b0}};
        best_score = {WW{1'b0}};
        for (port = 0; port < PORTS; port = port + 1) begin
          score = {{(WW - NW) {1'b0}}, plen_in[port*NW+:NW]};
          if (port[PORT_W-1:0] == arrival_port) score = score + need;
          if (port == 0 || score > best_score) begin
            best_score  = score;
            victim_port = port[PORT_W-1:0];
          end
        end

        // offers taken from the lowest class upward
        deficit = need - visible;
        rest = deficit;
        for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
          victim_queue = {victim_port, class_index[CLASS_W-1:0]};
          queue_len = {{(WW - NW) {1'b0}}, len_in[victim_queue*NW+:NW]};
          queue_elig = {{(WW - NW) {1'b0}}, elig_in[victim_queue*NW+:NW]};
          resv = {{(WW - RESV_W) {1'b0}}, csr_resv[class_index*RESV_W+:RESV_W]};
          if (resv == {WW{1'b0}}) offer = queue_elig;
          else if (queue_len > resv + OVERSHOOT) begin
            offer = queue_len - resv - OVERSHOOT;
            if (queue_elig < offer) offer = queue_elig;
          end else offer = {WW{1'b0}};
          if (victim_port == arrival_port && class_index >= arrival_class) offer = {WW{1'b0}};
          part = (offer < rest) ? offer : rest;
          rest = rest - part;
          take[class_index*CELLS_W+:CELLS_W] = part[CELLS_W-1:0];
        end

        // verdict
        if (malformed) code = `SBM_VERDICT_DROP_MALFORMED;
        else if (PUSHOUT == 0) begin
          exponent = csr_alpha[arrival_class*ALPHA_W+:ALPHA_W];
          if (exponent < 0) threshold = {8'd0, free_work} >> (-exponent);
          else threshold = {8'd0, free_work} << exponent;
          fits = (len_arrival + need <= {{(WW - RESV_W) {1'b0}},
                                         csr_resv[arrival_class*RESV_W+:RESV_W]})
              || ({8'd0, len_arrival + need} <= threshold);
          if (visible >= need && fits) begin
            code = `SBM_VERDICT_ADMIT;
            admitted = 1'b1;
          end else code = `SBM_VERDICT_DROP_THRESHOLD;
        end else if (visible >= need) begin
          code = `SBM_VERDICT_ADMIT;
          admitted = 1'b1;
        end else if (rest != {WW{1'b0}}) code = `SBM_VERDICT_DROP_POLICY;
        else begin
          code = `SBM_VERDICT_ADMIT_PUSHOUT;
          admitted = 1'b1;
          claimed = 1'b1;
        end

        if (!desc_valid_reg[pipe]) begin
          admitted = 1'b0;
          claimed  = 1'b0;
        end

        // state left for the next arrival
        if (admitted) begin
          len_out[arrival_queue*NW+:NW] = len_out[arrival_queue*NW+:NW] + need[NW-1:0];
          plen_out[arrival_port*NW+:NW] = plen_out[arrival_port*NW+:NW] + need[NW-1:0];
        end
        if (admitted && !claimed) free_out = free_in - need[NW-1:0];
        if (claimed) begin
          free_out = free_in - visible[NW-1:0];
          taken = {WW{1'b0}};
          for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
            victim_queue = {victim_port, class_index[CLASS_W-1:0]};
            part = {{(WW - CELLS_W) {1'b0}}, take[class_index*CELLS_W+:CELLS_W]};
            len_out[victim_queue*NW+:NW] = len_out[victim_queue*NW+:NW] - part[NW-1:0];
            elig_out[victim_queue*NW+:NW] = elig_out[victim_queue*NW+:NW] - part[NW-1:0];
            claim_out[victim_queue*NW+:NW] = claim_out[victim_queue*NW+:NW] + part[NW-1:0];
            taken = taken + part;
          end
          plen_out[victim_port*NW+:NW] = plen_out[victim_port*NW+:NW] - taken[NW-1:0];
          for (class_index = CLASSES - 1; class_index >= 0; class_index = class_index - 1) begin
            if (take[class_index*CELLS_W+:CELLS_W] != {CELLS_W{1'b0}})
              victim_class = class_index[CLASS_W-1:0];
          end
        end else begin
          victim_port = {PORT_W{1'b0}};
          take = {TAKE_BITS{1'b0}};
        end
      end

      assign adm_valid[pipe] = admitted;
      assign adm_queue[pipe*QUEUE_W+:QUEUE_W] = arrival_queue;
      assign adm_cells[pipe*CELLS_W+:CELLS_W] = cells;
      assign adm_length[pipe*LEN_W+:LEN_W] = arrival_length;

      assign adm_claim_valid[pipe] = claimed;
      assign adm_claim_port[pipe*PORT_W+:PORT_W] = victim_port;
      assign adm_claim_take[pipe*TAKE_BITS+:TAKE_BITS] = take;

      assign adm_stat_valid[pipe] = desc_valid_reg[pipe];
      assign adm_stat_queue[pipe*QUEUE_W+:QUEUE_W] = arrival_queue;
      assign adm_stat_code[pipe*CODE_W+:CODE_W] = code;

      assign decide_code[pipe*CODE_W+:CODE_W] = code;
      assign decide_port[pipe*PORT_W+:PORT_W] = victim_port;
      assign decide_class[pipe*CLASS_W+:CLASS_W] = victim_class;
    end
  endgenerate

  // verdict register
  always @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_reg <= {PIPES{1'b0}};
      verdict_code_reg  <= {PIPES * CODE_W{1'b0}};
      verdict_port_reg  <= {PIPES * PORT_W{1'b0}};
      verdict_class_reg <= {PIPES * CLASS_W{1'b0}};
    end else begin
      verdict_valid_reg <= desc_valid_reg;
      verdict_code_reg  <= decide_code;
      verdict_port_reg  <= decide_port;
      verdict_class_reg <= decide_class;
    end
  end

  assign m_verdict_valid        = verdict_valid_reg;
  assign m_verdict_code         = verdict_code_reg;
  assign m_verdict_victim_port  = verdict_port_reg;
  assign m_verdict_victim_class = verdict_class_reg;

  // free count and claim ledger update
  reg [NW-1:0] pending_sum;
  reg [CREDIT_W-1:0] pending_paid;
  reg [NW-1:0] free_next;
  reg [NW-1:0] pending_claimed_next;
  reg [QUEUES-1:0] claim_pending_next;

  always @* begin : credit_free
    integer queue;

    pending_sum  = pending_claimed_reg + use_total;
    pending_paid = fc_credit_evict;
    if (pending_sum < {{(NW - CREDIT_W) {1'b0}}, fc_credit_evict})
      pending_paid = pending_sum[CREDIT_W-1:0];
    pending_claimed_next = pending_sum - {{(NW - CREDIT_W) {1'b0}}, pending_paid};

    free_next = g_arrival[PIPES-1].free_out
        + {{(NW - CREDIT_W) {1'b0}}, fc_credit_dequeue}
        + {{(NW - CREDIT_W) {1'b0}}, fc_credit_evict}
        - {{(NW - CREDIT_W) {1'b0}}, pending_paid};

    for (queue = 0; queue < QUEUES; queue = queue + 1)
    claim_pending_next[queue] = (g_arrival[PIPES-1].claim_out[queue*NW+:NW] != {NW{1'b0}});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg            <= ALL_CELLS;
      pending_claimed_reg <= {NW{1'b0}};
      claim_reg           <= {QLEN_BITS{1'b0}};
      claim_pending_reg   <= {QUEUES{1'b0}};
      len_snapshot_reg    <= {QLEN_BITS{1'b0}};
      resv_snapshot_reg   <= {CLASSES * RESV_W{1'b0}};
    end else begin
      free_reg            <= free_next;
      pending_claimed_reg <= pending_claimed_next;
      claim_reg           <= g_arrival[PIPES-1].claim_out;
      claim_pending_reg   <= claim_pending_next;
      len_snapshot_reg    <= occ_queue_len;
      resv_snapshot_reg   <= csr_resv;
    end
  end

  assign adm_claim_pending = claim_pending_reg;
  assign adm_free_count    = free_reg;

endmodule
