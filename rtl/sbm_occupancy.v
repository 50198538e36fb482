`include "sbm_defs.vh"

module sbm_occupancy #(
    parameter NUM_CELLS = 65536
) (
    input wire clk,
    input wire rst_n,

    input wire [ 3:0] adm_valid,
    input wire [23:0] adm_queue,
    input wire [27:0] adm_cells,

    input wire [      3:0] adm_claim_valid,
    input wire [     11:0] adm_claim_port,
    input wire [4*8*7-1:0] adm_claim_take,

    input wire [ 3:0] adm_surplus_valid,
    input wire [23:0] adm_surplus_queue,
    input wire [27:0] adm_surplus_cells,

    input wire [ 3:0] lm_commit_valid,
    input wire [23:0] lm_commit_queue,
    input wire [27:0] lm_commit_cells,

    input wire [63:0] lm_head_valid,
    input wire [64*7-1:0] lm_head_cells,

    input  wire [ 7:0] dq_start_req,
    input  wire [23:0] dq_start_class,
    output wire [ 7:0] occ_start_grant,

    output wire [ 7:0] occ_start_valid,
    output wire [47:0] occ_start_queue,
    output wire [55:0] occ_start_cells,

    input wire [8*17-1:0] csr_resv,

    output wire [64*($clog2(NUM_CELLS)+1)-1:0] occ_queue_len,
    output wire [64*($clog2(NUM_CELLS)+1)-1:0] occ_queue_elig,
    output wire [ 8*($clog2(NUM_CELLS)+1)-1:0] occ_port_len,
    output wire [   ($clog2(NUM_CELLS)+1)-1:0] occ_resv_unused,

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
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam RESV_W = 17;
  localparam TAKE_BITS = CLASSES * CELLS_W;

  // per-queue events sum to less than 2^10 cells a cycle
  localparam DELTA_W = NW + 2;
  localparam SUM_W = NW + RESV_W;

  localparam QLEN_BITS = QUEUES * NW;
  localparam PLEN_BITS = PORTS * NW;

  reg [    QLEN_BITS-1:0] len_reg;
  reg [    QLEN_BITS-1:0] elig_reg;
  reg [    PLEN_BITS-1:0] plen_reg;
  reg [           NW-1:0] unused_reg;
  reg [       QUEUES-1:0] nonempty_reg;

  // dequeue start grants
  reg [        PORTS-1:0] grant;
  reg [PORTS*QUEUE_W-1:0] start_queue;
  reg [PORTS*CELLS_W-1:0] start_cells;
  reg [       QUEUES-1:0] may_start;

  always @* begin : start_grant
    integer port;
    integer queue;
    reg [QUEUE_W-1:0] requested;

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      may_start[queue] = lm_head_valid[queue]
          && ({{(NW - CELLS_W) {1'b0}}, lm_head_cells[queue*CELLS_W+:CELLS_W]}
              <= elig_reg[queue*NW+:NW]);
    end

    for (port = 0; port < PORTS; port = port + 1) begin
      requested = {port[PORT_W-1:0], dq_start_class[port*CLASS_W+:CLASS_W]};
      grant[port] = dq_start_req[port] && may_start[requested];
      start_queue[port*QUEUE_W+:QUEUE_W] = requested;
      start_cells[port*CELLS_W+:CELLS_W] =
          grant[port] ? lm_head_cells[requested*CELLS_W+:CELLS_W] : {CELLS_W{1'b0}};
    end
  end

  assign occ_start_grant = grant;
  assign occ_start_valid = grant;
  assign occ_start_queue = start_queue;
  assign occ_start_cells = start_cells;

  // per-queue gains and losses of this cycle
  reg [QLEN_BITS-1:0] len_next;
  reg [QLEN_BITS-1:0] elig_next;
  reg [PLEN_BITS-1:0] plen_next;

  always @* begin : count_update
    integer queue;
    integer lane;
    reg [PORT_W-1:0] port;
    reg [CLASS_W-1:0] class_index;
    reg [DELTA_W-1:0] admitted;
    reg [DELTA_W-1:0] committed;
    reg [DELTA_W-1:0] removed;
    reg [DELTA_W-1:0] port_gain[0:PORTS-1];
    reg [DELTA_W-1:0] port_loss[0:PORTS-1];

    for (queue = 0; queue < PORTS; queue = queue + 1) begin
      port_gain[queue] = {DELTA_W{1'b0}};
      port_loss[queue] = {DELTA_W{1'b0}};
    end

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      port = queue[QUEUE_W-1:CLASS_W];
      class_index = queue[CLASS_W-1:0];
      admitted = {DELTA_W{1'b0}};
      committed = {DELTA_W{1'b0}};
      removed = {DELTA_W{1'b0}};

      for (lane = 0; lane < PIPES; lane = lane + 1) begin
        if (adm_valid[lane] && adm_queue[lane*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0])
          admitted = admitted + {{(DELTA_W - CELLS_W) {1'b0}}, adm_cells[lane*CELLS_W+:CELLS_W]};
        if (adm_claim_valid[lane] && adm_claim_port[lane*PORT_W+:PORT_W] == port)
          removed = removed + {{(DELTA_W - CELLS_W) {1'b0}}, adm_claim_take[lane*TAKE_BITS+class_index*CELLS_W+:CELLS_W]};
        if (adm_surplus_valid[lane] &&
            adm_surplus_queue[lane*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0])
          removed = removed + {{(DELTA_W - CELLS_W) {1'b0}}, adm_surplus_cells[lane*CELLS_W+:CELLS_W]};
        if (lm_commit_valid[lane] && lm_commit_queue[lane*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0])
          committed = committed + {{(DELTA_W - CELLS_W) {1'b0}}, lm_commit_cells[lane*CELLS_W+:CELLS_W]};
      end

      if (grant[port] && dq_start_class[port*CLASS_W+:CLASS_W] == class_index)
        removed = removed + {{(DELTA_W - CELLS_W) {1'b0}}, start_cells[port*CELLS_W+:CELLS_W]};

      len_next[queue*NW+:NW] = len_reg[queue*NW+:NW] + admitted[NW-1:0] - removed[NW-1:0];
      elig_next[queue*NW+:NW] = elig_reg[queue*NW+:NW] + committed[NW-1:0] - removed[NW-1:0];
      port_gain[port] = port_gain[port] + admitted;
      port_loss[port] = port_loss[port] + removed;
    end

    for (queue = 0; queue < PORTS; queue = queue + 1)
    plen_next[queue*NW+:NW] =
          plen_reg[queue*NW+:NW] + port_gain[queue][NW-1:0] - port_loss[queue][NW-1:0];
  end

  // held-back reservation total, one cycle behind the lengths
  // admission keeps a copy of the lengths delayed to match, so a deeper
  // pipeline here needs the same depth there
  reg [SUM_W-1:0] unused_sum;

  always @* begin : reservation_total
    integer queue;
    reg [SUM_W-1:0] resv;
    reg [SUM_W-1:0] length;

    unused_sum = {SUM_W{1'b0}};
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      resv   = {{(SUM_W - RESV_W) {1'b0}}, csr_resv[queue[CLASS_W-1:0]*RESV_W+:RESV_W]};
      length = {{(SUM_W - NW) {1'b0}}, len_reg[queue*NW+:NW]};
      if (resv > length) unused_sum = unused_sum + (resv - length);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      len_reg      <= {QLEN_BITS{1'b0}};
      elig_reg     <= {QLEN_BITS{1'b0}};
      plen_reg     <= {PLEN_BITS{1'b0}};
      unused_reg   <= {NW{1'b0}};
      nonempty_reg <= {QUEUES{1'b0}};
    end else begin
      len_reg      <= len_next;
      elig_reg     <= elig_next;
      plen_reg     <= plen_next;
      unused_reg   <= unused_sum[NW-1:0];
      nonempty_reg <= may_start;
    end
  end

  assign occ_queue_len    = len_reg;
  assign occ_queue_elig   = elig_reg;
  assign occ_port_len     = plen_reg;
  assign occ_resv_unused  = unused_reg;
  assign m_queue_nonempty = nonempty_reg;

endmodule
