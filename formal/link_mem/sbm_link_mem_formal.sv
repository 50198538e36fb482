`include "sbm_defs.vh"

module sbm_link_mem_formal #(
    parameter int NUM_CELLS = 16,
    parameter int CELL_W = $clog2(NUM_CELLS),
    parameter int RUN_W = `SBM_RUN_W(CELL_W),
    parameter int FREE_W = `SBM_FREE_W(CELL_W)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] tr_append_valid,
    input logic [         7:0] tr_append_count,
    input logic [4*CELL_W-1:0] tr_append_cell0,
    input logic [4*CELL_W-1:0] tr_append_cell1,
    input logic [         3:0] tr_append_last,
    input logic [        23:0] tr_append_queue,
    input logic [        55:0] tr_append_length,
    input logic [         7:0] dq_detach_valid,
    input logic [        23:0] dq_detach_class,
    input logic [         7:0] dq_read_valid,
    input logic [8*CELL_W-1:0] dq_read_addr,
    input logic                po_evict_valid,
    input logic [         5:0] po_evict_queue
);

  logic [        3:0] lm_append_ready;
  logic [        3:0] lm_commit_valid;
  logic [       23:0] lm_commit_queue;
  logic [       27:0] lm_commit_cells;
  logic [       63:0] lm_head_valid;
  logic [   64*7-1:0] lm_head_cells;
  logic [        7:0] lm_detach_done;
  logic [       13:0] lm_detach_length;
  logic [  RUN_W-1:0] lm_detach_first;
  logic [ CELL_W-1:0] lm_detach_first_cell;
  logic [ CELL_W-1:0] lm_detach_last_cell;
  logic [  RUN_W-1:0] lm_detach_last;
  logic [        7:0] lm_read_ready;
  logic [        7:0] lm_read_valid;
  logic [8*RUN_W-1:0] lm_read_data;
  logic               lm_evict_ready;
  logic               lm_evict_run_valid;
  logic [ FREE_W-1:0] lm_evict_run;
  logic               lm_evict_run_first;
  logic [        6:0] lm_evict_cells;

  sbm_link_mem #(
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lm_append_ready     (lm_append_ready),
      .tr_append_valid     (tr_append_valid),
      .tr_append_count     (tr_append_count),
      .tr_append_cell0     (tr_append_cell0),
      .tr_append_cell1     (tr_append_cell1),
      .tr_append_last      (tr_append_last),
      .tr_append_queue     (tr_append_queue),
      .tr_append_length    (tr_append_length),
      .lm_commit_valid     (lm_commit_valid),
      .lm_commit_queue     (lm_commit_queue),
      .lm_commit_cells     (lm_commit_cells),
      .lm_head_valid       (lm_head_valid),
      .lm_head_cells       (lm_head_cells),
      .dq_detach_valid     (dq_detach_valid),
      .dq_detach_class     (dq_detach_class),
      .lm_detach_done      (lm_detach_done),
      .lm_detach_length    (lm_detach_length),
      .lm_detach_first     (lm_detach_first),
      .lm_detach_first_cell(lm_detach_first_cell),
      .lm_detach_last_cell (lm_detach_last_cell),
      .lm_detach_last      (lm_detach_last),
      .dq_read_valid       (dq_read_valid),
      .dq_read_addr        (dq_read_addr),
      .lm_read_ready       (lm_read_ready),
      .lm_read_valid       (lm_read_valid),
      .lm_read_data        (lm_read_data),
      .po_evict_valid      (po_evict_valid),
      .po_evict_queue      (po_evict_queue),
      .lm_evict_ready      (lm_evict_ready),
      .lm_evict_run_valid  (lm_evict_run_valid),
      .lm_evict_run        (lm_evict_run),
      .lm_evict_run_first  (lm_evict_run_first),
      .lm_evict_cells      (lm_evict_cells)
  );

  // one reset at the start
  logic init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @* begin
    if (init_reg)
      assume (!rst_n);
      else assume (rst_n);
  end

  // lock holders and the starts of this cycle
  wire commit_busy = dut.commit_busy;
  wire detach_busy = dut.detach_busy;
  wire walk_busy = dut.walk_busy;
  wire [5:0] commit_queue = dut.commit_queue;
  wire [5:0] detach_queue = dut.detach_queue;
  wire [5:0] walk_queue = dut.walk_queue;
  wire commit_start = dut.commit_start;
  wire walk_start = dut.walk_start;
  wire detach_start = dut.detach_start;
  wire [5:0] commit_pick_queue = dut.commit_pick_queue;
  wire [5:0] detach_pick_queue = dut.detach_pick_queue;

  always @(posedge clk) begin
    if (!init_reg) begin
      // holders never share a queue
      if (commit_busy && detach_busy) assert (commit_queue != detach_queue);
      if (commit_busy && walk_busy) assert (commit_queue != walk_queue);
      if (detach_busy && walk_busy) assert (detach_queue != walk_queue);

      // a splice starts only on a queue nobody holds or takes this cycle
      if (commit_start) begin
        assert (!(detach_busy && detach_queue == commit_pick_queue));
        assert (!(walk_busy && walk_queue == commit_pick_queue));
        assert (!(detach_start && detach_pick_queue == commit_pick_queue));
        assert (!(walk_start && po_evict_queue == commit_pick_queue));
      end

      // likewise a walk and a detach
      if (walk_start) begin
        assert (!(detach_busy && detach_queue == po_evict_queue));
        assert (!(commit_busy && commit_queue == po_evict_queue));
        assert (!(detach_start && detach_pick_queue == po_evict_queue));
      end
      if (detach_start) begin
        assert (!(commit_busy && commit_queue == detach_pick_queue));
        assert (!(walk_busy && walk_queue == detach_pick_queue));
      end
    end
  end

endmodule
