`include "sbm_defs.vh"

module sbm_free_cells_formal #(
    parameter int NUM_CELLS = 16,
    parameter int CELL_W = $clog2(NUM_CELLS),
    parameter int COUNT_W = CELL_W + 1,
    parameter int FREE_W = `SBM_FREE_W(CELL_W)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] tr_alloc_req,
    input logic [        23:0] tr_alloc_queue,
    input logic [         7:0] dq_free_valid,
    input logic [8*FREE_W-1:0] dq_free_run,
    input logic                po_free_valid,
    input logic [  FREE_W-1:0] po_free_run
);

  localparam int PIPES = 4;
  localparam int SOURCES = 9;
  localparam int PUSHOUT_SOURCE = 8;
  localparam int ALLOC_LATENCY = 3;

  logic                init_done;
  logic [         3:0] fc_alloc_grant;
  logic [         3:0] fc_alloc_valid;
  logic [4*CELL_W-1:0] fc_alloc_cell;
  logic [         7:0] fc_dq_free_ready;
  logic                fc_po_free_ready;
  logic [         4:0] fc_credit_dequeue;
  logic [         4:0] fc_credit_evict;
  logic [ COUNT_W-1:0] fc_free_cells;

  sbm_free_cells #(
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .tr_alloc_req     (tr_alloc_req),
      .tr_alloc_queue   (tr_alloc_queue),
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

  // one reset at the start
  logic init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @* begin
    if (init_reg)
      assume (!rst_n);
      else assume (rst_n);
  end

  // cells of each offered run
  wire [SOURCES-1:0] free_valid = {po_free_valid, dq_free_valid};
  wire [SOURCES-1:0] free_ready = {fc_po_free_ready, fc_dq_free_ready};
  wire [SOURCES*FREE_W-1:0] free_runs = {po_free_run, dq_free_run};

  logic [NUM_CELLS-1:0] run_cells[SOURCES];
  logic [NUM_CELLS-1:0] offered_before[SOURCES+1];
  logic [SOURCES-1:0] run_in_chunk;

  always @* begin
    offered_before[0] = '0;
    for (int source = 0; source < SOURCES; source++) begin
      logic [FREE_W-1:0] run;
      logic [3:0] span;
      run = free_runs[source*FREE_W+:FREE_W];
      span = 4'b1111 >> (2'd3 - run[CELL_W+:2]);
      run_cells[source] = NUM_CELLS'(span) << run[CELL_W-1:0];
      run_in_chunk[source] = ({1'b0, run[1:0]} + {1'b0, run[CELL_W+:2]}) <= 3'd3;
      offered_before[source+1] = offered_before[source] |
          (free_valid[source] ? run_cells[source] : '0);
    end
  end

  // cells the environment holds, delivered and not yet handed back
  logic [NUM_CELLS-1:0] held;
  logic [NUM_CELLS-1:0] returned;
  logic [          4:0] returned_dequeue;
  logic [          4:0] returned_evict;

  always @* begin
    returned = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (free_valid[source] && free_ready[source]) returned = returned | run_cells[source];
    end
  end

  // legal offers of held cells, none shared, stable until taken
  logic [SOURCES-1:0] waiting_reg;
  logic [SOURCES*FREE_W-1:0] waiting_runs_reg;

  always @* begin
    for (int source = 0; source < SOURCES; source++) begin
      if (free_valid[source]) begin
        assume (run_in_chunk[source]);
        assume ((run_cells[source] & ~held) == '0);
        assume ((run_cells[source] & offered_before[source]) == '0);
      end
      if (waiting_reg[source]) begin
        assume (free_valid[source]);
        assume (free_runs[source*FREE_W+:FREE_W] == waiting_runs_reg[source*FREE_W+:FREE_W]);
      end
    end
  end

  // delivery and grant history
  logic [ALLOC_LATENCY*PIPES-1:0] grant_line;
  logic [          NUM_CELLS-1:0] delivered;
  logic [          NUM_CELLS-1:0] returned_last;

  always @* begin
    delivered = '0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (fc_alloc_valid[pipe])
        delivered = delivered | (NUM_CELLS'(1) << fc_alloc_cell[pipe*CELL_W+:CELL_W]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held             <= '0;
      waiting_reg      <= '0;
      waiting_runs_reg <= '0;
      grant_line       <= '0;
      returned_last    <= '0;
      returned_dequeue <= '0;
      returned_evict   <= '0;
    end else begin
      held             <= (held | delivered) & ~returned;
      waiting_reg      <= free_valid & ~free_ready;
      waiting_runs_reg <= free_runs;
      grant_line       <= {grant_line[(ALLOC_LATENCY-1)*PIPES-1:0], fc_alloc_grant};
      returned_last    <= returned;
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

  wire [2:0] grants_in_flight = 3'($countones(grant_line));
  wire [CELL_W:0] held_count = (CELL_W + 1)'($countones(held));
  wire [CELL_W:0] returning_count = (CELL_W + 1)'($countones(returned_last));
  wire [COUNT_W+1:0] accounted = (COUNT_W + 2)'(held_count) + (COUNT_W + 2)'(grants_in_flight) +
      (COUNT_W + 2)'(returning_count) + (COUNT_W + 2)'(fc_free_cells);

  always @(posedge clk) begin
    if (!init_reg) begin
      // grants and deliveries
      assert ((fc_alloc_grant & (fc_alloc_grant - 1'b1)) == '0);
      assert ((fc_alloc_grant & ~tr_alloc_req) == '0);
      assert ((fc_alloc_valid & (fc_alloc_valid - 1'b1)) == '0);
      assert (fc_alloc_valid == grant_line[(ALLOC_LATENCY-1)*PIPES+:PIPES]);
      if (!init_done) assert (fc_alloc_grant == '0 && free_ready == '0);

      // exclusive ownership
      assert ((delivered & held) == '0);
      assert ((delivered & returned_last) == '0);

      // no cell lost, credits match the cells handed back
      if (init_done) assert (accounted == (COUNT_W + 2)'(NUM_CELLS));
      assert (fc_free_cells <= NUM_CELLS);
      assert (fc_credit_dequeue == returned_dequeue);
      assert (fc_credit_evict == returned_evict);
    end
  end

endmodule
