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

    output wire [`SBM_QUEUES-1:0] po_queue_busy,

    output wire                         po_walk_valid,
    input  wire                         lm_walk_ready,
    output wire [     `SBM_QUEUE_W-1:0] po_walk_queue,
    output wire [     `SBM_NAMED_W-1:0] po_walk_named,
    output wire [    `SBM_BEYOND_W-1:0] po_walk_beyond,
    output wire [$clog2(NUM_CELLS)-1:0] po_walk_first,
    output wire [       `SBM_SEQ_W-1:0] po_walk_seq,
    input  wire                         lm_walk_done,

    input  wire                                      lm_evict_run_valid,
    output wire                                      po_evict_run_ready,
    input  wire [`SBM_FREE_W($clog2(NUM_CELLS))-1:0] lm_evict_run,
    input  wire                                      lm_evict_packet_valid,
    input  wire [             $clog2(NUM_CELLS)-1:0] lm_evict_packet_cell,
    input  wire [              `SBM_PKT_CELLS_W-1:0] lm_evict_packet_cells,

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
  localparam NAMED_W = `SBM_NAMED_W;
  localparam BEYOND_W = `SBM_BEYOND_W;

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
  localparam CLAIM_DEPTH = 32;
  localparam CLAIM_PTR_W = 5;
  localparam CLAIM_COUNT_W = 6;
  localparam CLAIM_AFULL_FREE = 24;

  // a packet's runs stay buffered until its event, one packet has at most 72
  localparam RUN_DEPTH = 128;
  localparam RUN_COUNT_W = $clog2(RUN_DEPTH + 1);

  integer                           i;
  integer                           c;

  // claim record fifo, up to four pushes a cycle in pipe order
  reg     [CLAIM_DEPTH*ENTRY_W-1:0] entry_reg;
  reg     [        CLAIM_PTR_W-1:0] head_reg;
  reg     [        CLAIM_PTR_W-1:0] tail_reg;
  reg     [      CLAIM_COUNT_W-1:0] count_reg;
  reg     [        CLAIM_PTR_W-1:0] push_slot  [0:PIPES-1];
  reg     [                    2:0] push_count;
  reg     [      ENTRY_W*PIPES-1:0] push_entry;
  wire                              entry_pop;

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
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < PIPES; i = i + 1) begin
      if (adm_claim_valid[i])
        entry_reg[push_slot[i]*ENTRY_W+:ENTRY_W] <= push_entry[i*ENTRY_W+:ENTRY_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {CLAIM_PTR_W{1'b0}};
      tail_reg  <= {CLAIM_PTR_W{1'b0}};
      count_reg <= {CLAIM_COUNT_W{1'b0}};
    end else begin
      tail_reg <= tail_reg + {{(CLAIM_PTR_W - 3) {1'b0}}, push_count};
      if (entry_pop) head_reg <= head_reg + 1'b1;
      count_reg <= count_reg + {{(CLAIM_COUNT_W - 3) {1'b0}}, push_count} -
          {{(CLAIM_COUNT_W - 1) {1'b0}}, entry_pop};
    end
  end

  wire [CLAIM_COUNT_W-1:0] free_entries = CLAIM_DEPTH[CLAIM_COUNT_W-1:0] - count_reg;
  assign po_claim_afull = (free_entries < CLAIM_AFULL_FREE[CLAIM_COUNT_W-1:0]);

  // classes of the head record, lowest first
  wire entry_valid = (count_reg != {CLAIM_COUNT_W{1'b0}});
  wire [ENTRY_W-1:0] head_entry = entry_reg[head_reg*ENTRY_W+:ENTRY_W];
  reg [CLASSES-1:0] served_reg;
  reg walking_reg;
  reg [CLASSES-1:0] wanted;
  reg [2:0] pick;
  reg pick_valid;

  always @* begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      wanted[c] = ((head_entry[PW+c*CLASS_W+NAMED_LSB+:NAMED_W] != {NAMED_W{1'b0}}) ||
          (head_entry[PW+c*CLASS_W+BEYOND_LSB+:BEYOND_W] != {BEYOND_W{1'b0}})) && !served_reg[c];
    end
    pick = 3'd0;
    pick_valid = 1'b0;
    for (c = CLASSES - 1; c >= 0; c = c - 1) begin
      if (wanted[c]) begin
        pick = c[2:0];
        pick_valid = 1'b1;
      end
    end
  end

  wire [CLASS_W-1:0] pick_fields = head_entry[PW+pick*CLASS_W+:CLASS_W];
  wire walk_issue = po_walk_valid && lm_walk_ready;

  assign po_walk_valid = entry_valid && pick_valid && !walking_reg;
  assign po_walk_queue = {head_entry[PW-1:0], pick};
  assign po_walk_named = pick_fields[NAMED_LSB+:NAMED_W];
  assign po_walk_beyond = pick_fields[BEYOND_LSB+:BEYOND_W];
  assign po_walk_first = pick_fields[FIRST_LSB+:CW];
  assign po_walk_seq = pick_fields[SEQ_LSB+:SW];

  assign entry_pop = entry_valid && !walking_reg && !pick_valid;

  reg [QW-1:0] walk_queue_reg;
  reg [NAMED_W-1:0] named_left_reg;
  reg [BEYOND_W-1:0] beyond_left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      served_reg  <= {CLASSES{1'b0}};
      walking_reg <= 1'b0;
    end else begin
      if (walk_issue) begin
        walking_reg <= 1'b1;
        served_reg  <= served_reg | ({{(CLASSES - 1) {1'b0}}, 1'b1} << pick);
      end else if (lm_walk_done) begin
        walking_reg <= 1'b0;
      end
      if (entry_pop) served_reg <= {CLASSES{1'b0}};
    end
  end

  // named packets first, then beyond cells until covered
  wire [BEYOND_W-1:0] cells_wide = {{(BEYOND_W - NW) {1'b0}}, lm_evict_packet_cells};
  wire named_packet = (named_left_reg != {NAMED_W{1'b0}});
  wire [BEYOND_W-1:0] covered = named_packet ? {BEYOND_W{1'b0}} :
      (cells_wide < beyond_left_reg) ? cells_wide : beyond_left_reg;
  wire [BEYOND_W-1:0] surplus = named_packet ? {BEYOND_W{1'b0}} : cells_wide - covered;

  always @(posedge clk) begin
    if (walk_issue) begin
      walk_queue_reg  <= po_walk_queue;
      named_left_reg  <= po_walk_named;
      beyond_left_reg <= po_walk_beyond;
    end else if (lm_evict_packet_valid) begin
      if (named_packet) named_left_reg <= named_left_reg - 1'b1;
      else beyond_left_reg <= beyond_left_reg - covered;
    end
  end

  // queue under a walk, from the command to its unlink
  genvar g;
  generate
    for (g = 0; g < QUEUES; g = g + 1) begin : g_busy
      localparam [QW-1:0] QUEUE = g;
      assign po_queue_busy[g] = walking_reg && (walk_queue_reg == QUEUE);
    end
  endgenerate

  // event and report, lane 0
  reg event_valid_reg;
  reg [QW-1:0] event_queue_reg;
  reg [CW-1:0] event_cell_reg;
  reg [NW-1:0] event_cells_reg;
  reg event_beyond_reg;
  reg [COVERED_W-1:0] event_covered_reg;
  reg [SURPLUS_W-1:0] event_surplus_reg;

  always @(posedge clk) begin
    if (!rst_n) event_valid_reg <= 1'b0;
    else event_valid_reg <= lm_evict_packet_valid;
  end

  always @(posedge clk) begin
    if (lm_evict_packet_valid) begin
      event_queue_reg   <= walk_queue_reg;
      event_cell_reg    <= lm_evict_packet_cell;
      event_cells_reg   <= lm_evict_packet_cells;
      event_beyond_reg  <= !named_packet;
      event_covered_reg <= covered[COVERED_W-1:0];
      event_surplus_reg <= surplus[SURPLUS_W-1:0];
    end
  end

  wire [QW-1:0] lane_queue = event_valid_reg ? event_queue_reg : {QW{1'b0}};
  wire [CW-1:0] lane_cell = event_valid_reg ? event_cell_reg : {CW{1'b0}};
  wire [NW-1:0] lane_cells = event_valid_reg ? event_cells_reg : {NW{1'b0}};
  wire lane_beyond = event_valid_reg && event_beyond_reg;
  wire [COVERED_W-1:0] lane_covered = event_valid_reg ? event_covered_reg : {COVERED_W{1'b0}};
  wire [SURPLUS_W-1:0] lane_surplus = event_valid_reg ? event_surplus_reg : {SURPLUS_W{1'b0}};

  assign m_evict_valid = {{(LANES - 1) {1'b0}}, event_valid_reg};
  assign m_evict_queue = {{((LANES - 1) * QW) {1'b0}}, lane_queue};
  assign m_evict_cell = {{((LANES - 1) * CW) {1'b0}}, lane_cell};
  assign m_evict_cells = {{((LANES - 1) * NW) {1'b0}}, lane_cells};
  assign po_report_valid = m_evict_valid;
  assign po_report_queue = m_evict_queue;
  assign po_report_beyond = {{(LANES - 1) {1'b0}}, lane_beyond};
  assign po_report_covered = {{((LANES - 1) * COVERED_W) {1'b0}}, lane_covered};
  assign po_report_surplus = {{((LANES - 1) * SURPLUS_W) {1'b0}}, lane_surplus};

  // run buffer, released packet by packet at the event
  wire run_take = lm_evict_run_valid && po_evict_run_ready;
  wire free_handshake = po_free_valid && fc_po_free_ready;
  reg [RUN_COUNT_W-1:0] packet_runs_reg;
  reg [RUN_COUNT_W-1:0] released_reg;
  wire run_empty;
  wire run_full;
  // the count is watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RUN_COUNT_W-1:0] run_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_runs_reg <= {RUN_COUNT_W{1'b0}};
      released_reg    <= {RUN_COUNT_W{1'b0}};
    end else begin
      if (lm_evict_packet_valid) packet_runs_reg <= {RUN_COUNT_W{1'b0}};
      else if (run_take) packet_runs_reg <= packet_runs_reg + 1'b1;
      released_reg <= released_reg + (lm_evict_packet_valid ? packet_runs_reg : {RUN_COUNT_W{1'b0}}) -
          {{(RUN_COUNT_W - 1) {1'b0}}, free_handshake};
    end
  end

  sbm_fifo #(
      .WIDTH(FW),
      .DEPTH(RUN_DEPTH)
  ) u_run_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (run_take),
      .push_data(lm_evict_run),
      .pop      (free_handshake),
      .pop_data (po_free_run),
      .empty    (run_empty),
      .full     (run_full),
      .count    (run_count)
  );

  assign po_evict_run_ready = !run_full;
  assign po_free_valid = !run_empty && (released_reg != {RUN_COUNT_W{1'b0}});

endmodule
