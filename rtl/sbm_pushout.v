`include "sbm_defs.vh"

module sbm_pushout #(
    parameter NUM_CELLS = 65536
) (
    input wire clk,
    input wire rst_n,

    input wire [`SBM_QUEUES-1:0] adm_claim_pending,

    output wire                                      po_evict_valid,
    output wire [                  `SBM_QUEUE_W-1:0] po_evict_queue,
    input  wire                                      lm_evict_ready,
    input  wire                                      lm_evict_run_valid,
    input  wire [`SBM_FREE_W($clog2(NUM_CELLS))-1:0] lm_evict_run,
    input  wire                                      lm_evict_run_first,
    input  wire [              `SBM_PKT_CELLS_W-1:0] lm_evict_cells,

    output wire [                  `SBM_PIPES-1:0] m_evict_valid,
    output wire [     `SBM_PIPES*`SBM_QUEUE_W-1:0] m_evict_queue,
    output wire [`SBM_PIPES*$clog2(NUM_CELLS)-1:0] m_evict_cell,
    output wire [ `SBM_PIPES*`SBM_PKT_CELLS_W-1:0] m_evict_cells,

    output wire [                 `SBM_PIPES-1:0] po_report_valid,
    output wire [    `SBM_PIPES*`SBM_QUEUE_W-1:0] po_report_queue,
    output wire [`SBM_PIPES*`SBM_PKT_CELLS_W-1:0] po_report_cells,

    output wire                                      po_free_valid,
    output wire [`SBM_FREE_W($clog2(NUM_CELLS))-1:0] po_free_run,
    input  wire                                      fc_po_free_ready
);

  localparam CW = $clog2(NUM_CELLS);
  localparam FW = `SBM_FREE_W(CW);
  localparam QW = `SBM_QUEUE_W;
  localparam NW = `SBM_PKT_CELLS_W;
  localparam LANES = `SBM_PIPES;
  localparam RUN_DEPTH = `SBM_MAX_CELLS;
  localparam RUN_COUNT_W = $clog2(RUN_DEPTH + 1);

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_PICK = 3'd0;
  localparam [STATE_W-1:0] STATE_REQUEST = 3'd1;
  localparam [STATE_W-1:0] STATE_COLLECT = 3'd2;
  localparam [STATE_W-1:0] STATE_REPORT = 3'd3;
  localparam [STATE_W-1:0] STATE_SETTLE = 3'd4;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [QW-1:0] queue_reg;
  reg [QW-1:0] queue_next;
  reg [QW-1:0] last_pick_reg;
  reg [QW-1:0] last_pick_next;
  reg [RUN_COUNT_W-1:0] walk_runs_reg;
  reg [RUN_COUNT_W-1:0] walk_runs_next;
  reg [RUN_COUNT_W-1:0] released_reg;
  reg [RUN_COUNT_W-1:0] released_next;
  reg event_valid_reg;
  reg event_valid_next;
  reg [CW-1:0] event_cell_reg;
  reg [CW-1:0] event_cell_next;
  reg [NW-1:0] event_cells_reg;
  reg [NW-1:0] event_cells_next;

  wire buffer_empty;
  // full and count are watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire buffer_full;
  wire [RUN_COUNT_W-1:0] buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FW-1:0] buffer_head;

  // round robin pick
  reg [`SBM_QUEUES-1:0] later_mask;
  reg [`SBM_QUEUES-1:0] candidates;
  reg [QW-1:0] pick;
  integer index;

  always @(*) begin
    for (index = 0; index < `SBM_QUEUES; index = index + 1) begin
      later_mask[index] = (index > last_pick_reg);
    end
    if (|(adm_claim_pending & later_mask)) candidates = adm_claim_pending & later_mask;
    else candidates = adm_claim_pending;
    pick = {QW{1'b0}};
    for (index = `SBM_QUEUES - 1; index >= 0; index = index - 1) begin
      if (candidates[index]) pick = index[QW-1:0];
    end
  end

  // walk control
  wire evict_handshake = (state_reg == STATE_REQUEST) && lm_evict_ready;
  wire collecting = (state_reg == STATE_COLLECT) || evict_handshake;
  wire run_take = collecting && lm_evict_run_valid;
  wire free_handshake = po_free_valid && fc_po_free_ready;

  always @(*) begin
    state_next = state_reg;
    queue_next = queue_reg;
    last_pick_next = last_pick_reg;
    walk_runs_next = walk_runs_reg;
    released_next = released_reg;
    event_valid_next = 1'b0;
    event_cell_next = event_cell_reg;
    event_cells_next = event_cells_reg;

    if (free_handshake) released_next = released_reg - 1'b1;

    case (state_reg)
      STATE_PICK: begin
        // a new walk needs the whole buffer because runs arrive without backpressure
        if (buffer_empty && |adm_claim_pending) begin
          queue_next = pick;
          last_pick_next = pick;
          walk_runs_next = {RUN_COUNT_W{1'b0}};
          state_next = STATE_REQUEST;
        end
      end
      STATE_REQUEST: begin
        if (lm_evict_ready) state_next = STATE_COLLECT;
      end
      STATE_REPORT: begin
        released_next = released_next + walk_runs_reg;
        state_next = STATE_SETTLE;
      end
      STATE_SETTLE: begin
        // the ledger registers the report one cycle late, so skip one more sample
        state_next = STATE_PICK;
      end
      default: ;
    endcase

    if (run_take) begin
      walk_runs_next = walk_runs_reg + 1'b1;
      if (lm_evict_run_first) begin
        event_valid_next = 1'b1;
        event_cell_next = lm_evict_run[CW-1:0];
        event_cells_next = lm_evict_cells;
        state_next = STATE_REPORT;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_PICK;
      queue_reg <= {QW{1'b0}};
      last_pick_reg <= {QW{1'b1}};
      walk_runs_reg <= {RUN_COUNT_W{1'b0}};
      released_reg <= {RUN_COUNT_W{1'b0}};
      event_valid_reg <= 1'b0;
      event_cell_reg <= {CW{1'b0}};
      event_cells_reg <= {NW{1'b0}};
    end else begin
      state_reg <= state_next;
      queue_reg <= queue_next;
      last_pick_reg <= last_pick_next;
      walk_runs_reg <= walk_runs_next;
      released_reg <= released_next;
      event_valid_reg <= event_valid_next;
      event_cell_reg <= event_cell_next;
      event_cells_reg <= event_cells_next;
    end
  end

  // run buffer
  sbm_fifo #(
      .WIDTH(FW),
      .DEPTH(RUN_DEPTH)
  ) run_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .push(run_take),
      .push_data(lm_evict_run),
      .pop(free_handshake),
      .pop_data(buffer_head),
      .empty(buffer_empty),
      .full(buffer_full),
      .count(buffer_count)
  );

  // walk request
  assign po_evict_valid = (state_reg == STATE_REQUEST);
  assign po_evict_queue = queue_reg;

  // lane 0 event and report
  assign m_evict_valid = {{(LANES - 1) {1'b0}}, event_valid_reg};
  assign m_evict_queue = {{((LANES - 1) * QW) {1'b0}}, event_valid_reg ? queue_reg : {QW{1'b0}}};
  assign m_evict_cell = {
    {((LANES - 1) * CW) {1'b0}}, event_valid_reg ? event_cell_reg : {CW{1'b0}}
  };
  assign m_evict_cells = {
    {((LANES - 1) * NW) {1'b0}}, event_valid_reg ? event_cells_reg : {NW{1'b0}}
  };
  assign po_report_valid = m_evict_valid;
  assign po_report_queue = m_evict_queue;
  assign po_report_cells = m_evict_cells;

  // frees of reported runs
  assign po_free_valid = !buffer_empty && (released_reg != {RUN_COUNT_W{1'b0}});
  assign po_free_run = buffer_head;

endmodule
