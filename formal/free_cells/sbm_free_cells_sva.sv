`include "sbm_defs.vh"

module sbm_free_cells_sva #(
    parameter int NUM_CELLS = 65536,
    parameter int CELL_W = $clog2(NUM_CELLS),
    parameter int COUNT_W = CELL_W + 1,
    parameter int FREE_W = `SBM_FREE_W(CELL_W),
    parameter int ALLOC_LATENCY = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic                init_done,
    input logic [         3:0] tr_alloc_req,
    input logic [         3:0] fc_alloc_grant,
    input logic [         3:0] fc_alloc_valid,
    input logic [4*CELL_W-1:0] fc_alloc_cell,
    input logic [         7:0] dq_free_valid,
    input logic [8*FREE_W-1:0] dq_free_run,
    input logic [         7:0] fc_dq_free_ready,
    input logic                po_free_valid,
    input logic [  FREE_W-1:0] po_free_run,
    input logic                fc_po_free_ready,
    input logic [         4:0] fc_credit_dequeue,
    input logic [         4:0] fc_credit_evict,
    input logic [ COUNT_W-1:0] fc_free_cells
);

  localparam int PIPES = 4;
  localparam int SOURCES = 9;
  localparam int PUSHOUT_SOURCE = 8;

  wire [SOURCES-1:0] free_valid = {po_free_valid, dq_free_valid};
  wire [SOURCES-1:0] free_ready = {fc_po_free_ready, fc_dq_free_ready};
  wire [SOURCES*FREE_W-1:0] free_runs = {po_free_run, dq_free_run};

  // cells of each offered run
  logic [NUM_CELLS-1:0] run_cells[SOURCES];
  logic [NUM_CELLS-1:0] offered_before[SOURCES+1];
  logic [SOURCES-1:0] run_in_chunk;
  logic [NUM_CELLS-1:0] returned;
  logic [NUM_CELLS-1:0] delivered;

  always_comb begin
    offered_before[0] = '0;
    returned = '0;
    for (int source = 0; source < SOURCES; source++) begin
      logic [FREE_W-1:0] run;
      logic [3:0] span;
      run = free_runs[source*FREE_W+:FREE_W];
      span = 4'b1111 >> (2'd3 - run[CELL_W+:2]);
      run_cells[source] = NUM_CELLS'(span) << run[CELL_W-1:0];
      run_in_chunk[source] = ({1'b0, run[1:0]} + {1'b0, run[CELL_W+:2]}) <= 3'd3;
      offered_before[source+1] = offered_before[source] |
          (free_valid[source] ? run_cells[source] : '0);
      if (free_valid[source] && free_ready[source]) returned = returned | run_cells[source];
    end
    delivered = '0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (fc_alloc_valid[pipe])
        delivered = delivered | (NUM_CELLS'(1) << fc_alloc_cell[pipe*CELL_W+:CELL_W]);
    end
  end

  // cells held by the environment, and the history the counts need
  logic [NUM_CELLS-1:0] held;
  logic [NUM_CELLS-1:0] returned_last;
  logic [4:0] returned_dequeue;
  logic [4:0] returned_evict;
  logic [ALLOC_LATENCY*PIPES-1:0] grant_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held             <= '0;
      returned_last    <= '0;
      returned_dequeue <= '0;
      returned_evict   <= '0;
      grant_line       <= '0;
    end else begin
      held             <= (held | delivered) & ~returned;
      returned_last    <= returned;
      grant_line       <= {grant_line[(ALLOC_LATENCY-1)*PIPES-1:0], fc_alloc_grant};
      returned_dequeue <= '0;
      returned_evict   <= '0;
      for (int source = 0; source < SOURCES; source++) begin
        if (free_valid[source] && free_ready[source]) begin
          if (source == PUSHOUT_SOURCE) returned_evict <= 5'($countones(run_cells[source]));
          else returned_dequeue <= 5'($countones(run_cells[source]));
        end
      end
    end
  end

  wire [COUNT_W+1:0] accounted = (COUNT_W + 2)'($countones(
      held
  )) + (COUNT_W + 2)'($countones(
      grant_line
  )) + (COUNT_W + 2)'($countones(
      returned_last
  )) + (COUNT_W + 2)'(fc_free_cells);

  // legal environment
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    m_run_legal :
    assume property (@(posedge clk) disable iff (!rst_n)
        free_valid[source] |-> run_in_chunk[source] && (run_cells[source] & ~held) == '0 &&
        (run_cells[source] & offered_before[source]) == '0);

    m_run_hold :
    assume property (@(posedge clk) disable iff (!rst_n)
        free_valid[source] && !free_ready[source] |=> free_valid[source] &&
        $stable(
        free_runs[source*FREE_W+:FREE_W]
    ));
  end

  // grants and deliveries
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fc_alloc_grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (fc_alloc_grant & ~tr_alloc_req) == '0);

  a_delivery_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      fc_alloc_valid == grant_line[(ALLOC_LATENCY-1)*PIPES+:PIPES]);

  a_idle_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> fc_alloc_grant == '0 && free_ready == '0);

  // exclusive ownership
  a_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) (delivered & held) == '0);

  a_not_merging :
  assert property (@(posedge clk) disable iff (!rst_n) (delivered & returned_last) == '0);

  // no cell lost, credits match the cells handed back
  a_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> accounted == (COUNT_W + 2)'(NUM_CELLS));

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fc_free_cells <= NUM_CELLS);

  a_credit_dequeue :
  assert property (@(posedge clk) disable iff (!rst_n) fc_credit_dequeue == returned_dequeue);

  a_credit_evict :
  assert property (@(posedge clk) disable iff (!rst_n) fc_credit_evict == returned_evict);

endmodule

bind sbm_free_cells sbm_free_cells_sva #(
    .NUM_CELLS(NUM_CELLS),
    .CELL_W   (CELL_W),
    .COUNT_W  (COUNT_W),
    .FREE_W   (FREE_W)
) u_free_cells_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .tr_alloc_req     (tr_alloc_req),
    .fc_alloc_grant   (fc_alloc_grant),
    .fc_alloc_valid   (fc_alloc_valid),
    .fc_alloc_cell    (fc_alloc_cell),
    .dq_free_valid    (dq_free_valid),
    .dq_free_run      (dq_free_run),
    .fc_dq_free_ready (fc_dq_free_ready),
    .po_free_valid    (po_free_valid),
    .po_free_run      (po_free_run),
    .fc_po_free_ready (fc_po_free_ready),
    .fc_credit_dequeue(fc_credit_dequeue),
    .fc_credit_evict  (fc_credit_evict),
    .fc_free_cells    (fc_free_cells)
);
