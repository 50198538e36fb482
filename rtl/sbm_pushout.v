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

  localparam LANE_W = `SBM_PIPE_W;
  localparam CLASS_ID_W = `SBM_CLASS_W;

  // A lane keeps every run of a packet, up to 72, until the packet's event, so
  // its buffer must hold 72. The fifo stores a power of two in any case, and at
  // 128 the next packet streams in while the released runs wait for the port.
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

  // classes of the head record, lowest first, each to a free lane
  wire entry_valid = (count_reg != {CLAIM_COUNT_W{1'b0}});
  wire [ENTRY_W-1:0] head_entry = entry_reg[head_reg*ENTRY_W+:ENTRY_W];
  wire [PW-1:0] head_port = head_entry[PW-1:0];
  reg [CLASSES-1:0] served_reg;
  reg [LANES-1:0] command_reg;
  reg [LANES-1:0] walking_reg;
  reg [LANES*QW-1:0] walk_queue_reg;
  reg [LANES*NAMED_W-1:0] named_left_reg;
  reg [LANES*BEYOND_W-1:0] beyond_left_reg;
  reg [LANES*CW-1:0] walk_first_reg;
  reg [LANES*SW-1:0] walk_seq_reg;
  reg [CLASSES-1:0] wanted;
  reg [CLASSES-1:0] blocked;
  reg [CLASS_ID_W-1:0] pick;
  reg pick_valid;
  reg [LANE_W-1:0] lane_pick;
  reg lane_pick_valid;

  // a lane is taken from the issue to its unlink
  wire [LANES-1:0] lane_used = command_reg | walking_reg;

  always @* begin
    blocked = {CLASSES{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (lane_used[i] && (walk_queue_reg[i*QW+CLASS_ID_W+:PW] == head_port))
        blocked = blocked | ({{(CLASSES - 1) {1'b0}}, 1'b1} << walk_queue_reg[i*QW+:CLASS_ID_W]);
    end
    for (c = 0; c < CLASSES; c = c + 1) begin
      wanted[c] = ((head_entry[PW+c*CLASS_W+NAMED_LSB+:NAMED_W] != {NAMED_W{1'b0}}) ||
          (head_entry[PW+c*CLASS_W+BEYOND_LSB+:BEYOND_W] != {BEYOND_W{1'b0}})) && !served_reg[c];
    end
    pick = {CLASS_ID_W{1'b0}};
    pick_valid = 1'b0;
    for (c = CLASSES - 1; c >= 0; c = c - 1) begin
      if (wanted[c] && !blocked[c]) begin
        pick = c[CLASS_ID_W-1:0];
        pick_valid = 1'b1;
      end
    end
    lane_pick = {LANE_W{1'b0}};
    lane_pick_valid = 1'b0;
    for (i = LANES - 1; i >= 0; i = i - 1) begin
      if (!lane_used[i]) begin
        lane_pick = i[LANE_W-1:0];
        lane_pick_valid = 1'b1;
      end
    end
  end

  wire [CLASS_W-1:0] pick_fields = head_entry[PW+pick*CLASS_W+:CLASS_W];
  wire issue = entry_valid && pick_valid && lane_pick_valid;
  wire [CLASSES-1:0] issue_class = issue ? ({{(CLASSES - 1) {1'b0}}, 1'b1} << pick) :
      {CLASSES{1'b0}};
  wire [LANES-1:0] issue_lane = issue ? ({{(LANES - 1) {1'b0}}, 1'b1} << lane_pick) : {LANES{1'b0}};

  // the record leaves with the issue of its last wanted class
  assign entry_pop = entry_valid && ((wanted & ~issue_class) == {CLASSES{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) served_reg <= {CLASSES{1'b0}};
    else if (entry_pop) served_reg <= {CLASSES{1'b0}};
    else served_reg <= served_reg | issue_class;
  end

  // a command goes out in its issue cycle and is held in the lane until taken
  wire [LANES-1:0] walk_take = po_walk_valid & lm_walk_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      command_reg <= {LANES{1'b0}};
      walking_reg <= {LANES{1'b0}};
    end else begin
      command_reg <= (command_reg | issue_lane) & ~lm_walk_ready;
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

  // walk state, loaded at the issue
  always @(posedge clk) begin
    for (i = 0; i < LANES; i = i + 1) begin
      if (issue_lane[i]) begin
        walk_queue_reg[i*QW+:QW] <= {head_port, pick};
        named_left_reg[i*NAMED_W+:NAMED_W] <= pick_fields[NAMED_LSB+:NAMED_W];
        beyond_left_reg[i*BEYOND_W+:BEYOND_W] <= pick_fields[BEYOND_LSB+:BEYOND_W];
        walk_first_reg[i*CW+:CW] <= pick_fields[FIRST_LSB+:CW];
        walk_seq_reg[i*SW+:SW] <= pick_fields[SEQ_LSB+:SW];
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
  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_command
      assign po_walk_valid[g] = command_reg[g] || issue_lane[g];
      assign po_walk_queue[g*QW+:QW] = command_reg[g] ? walk_queue_reg[g*QW+:QW] : {head_port, pick};
      assign po_walk_named[g*NAMED_W+:NAMED_W] = command_reg[g] ?
          named_left_reg[g*NAMED_W+:NAMED_W] : pick_fields[NAMED_LSB+:NAMED_W];
      assign po_walk_beyond[g*BEYOND_W+:BEYOND_W] = command_reg[g] ?
          beyond_left_reg[g*BEYOND_W+:BEYOND_W] : pick_fields[BEYOND_LSB+:BEYOND_W];
      assign po_walk_first[g*CW+:CW] = command_reg[g] ? walk_first_reg[g*CW+:CW] :
          pick_fields[FIRST_LSB+:CW];
      assign po_walk_seq[g*SW+:SW] = command_reg[g] ? walk_seq_reg[g*SW+:SW] :
          pick_fields[SEQ_LSB+:SW];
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
