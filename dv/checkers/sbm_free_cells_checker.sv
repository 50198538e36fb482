`include "sbm_defs.vh"

module sbm_free_cells_checker #(
    parameter int NUM_CELLS = 65536,
    parameter int CELL_W = $clog2(NUM_CELLS),
    parameter int COUNT_W = CELL_W + 1,
    parameter int FREE_W = `SBM_FREE_W(CELL_W),
    parameter int ALLOC_LATENCY = 3
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [3:0] tr_alloc_req,
    input logic [3:0] fc_alloc_grant,
    input logic [3:0] fc_alloc_valid,

    input logic [         7:0] dq_free_valid,
    input logic [8*FREE_W-1:0] dq_free_run,
    input logic [         7:0] fc_dq_free_ready,
    input logic                po_free_valid,
    input logic [  FREE_W-1:0] po_free_run,
    input logic                fc_po_free_ready,

    input logic [        4:0] fc_credit_dequeue,
    input logic [        4:0] fc_credit_evict,
    input logic [COUNT_W-1:0] fc_free_cells,

    input logic [CELL_W-2:0] list_count_reg,
    input logic              list_push,
    input logic              pop_start,
    input logic              pop_reads_mask,
    input logic              free_accept,
    input logic              modify_free,
    input logic              modify_take,
    input logic              modify_old_listed,
    input logic [       3:0] modify_old_mask,
    input logic [       3:0] modify_mask_reg,
    input logic              take_slack_cell,
    input logic [       5:0] take_queue,
    input logic [       5:0] stage2_queue_reg
);

  localparam int CHUNKS = NUM_CELLS / 4;
  localparam int SOURCES = 9;

  wire [SOURCES-1:0] free_valid = {po_free_valid, dq_free_valid};
  wire [SOURCES-1:0] free_ready = {fc_po_free_ready, fc_dq_free_ready};
  wire [SOURCES*FREE_W-1:0] free_runs = {po_free_run, dq_free_run};

  // counts and bounds
  a_free_cells_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fc_free_cells <= NUM_CELLS);

  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) list_count_reg <= CHUNKS);

  a_list_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) list_push |-> list_count_reg < CHUNKS);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      fc_credit_dequeue <= 4 && fc_credit_evict <= 4 &&
      (fc_credit_dequeue == 0 || fc_credit_evict == 0));

  // allocation handshake
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fc_alloc_grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (fc_alloc_grant & ~tr_alloc_req) == 4'b0);

  a_idle_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> fc_alloc_grant == 4'b0 && free_ready == '0);

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  for (genvar pipe = 0; pipe < 4; pipe++) begin : g_pipe
    a_delivery :
    assert property (@(posedge clk) disable iff (!rst_n)
        fc_alloc_grant[pipe] |-> ##ALLOC_LATENCY fc_alloc_valid[pipe]);

    a_delivery_granted :
    assert property (@(posedge clk) disable iff (!rst_n) fc_alloc_valid[pipe] |-> $past(
        fc_alloc_grant[pipe], ALLOC_LATENCY
    ));
  end

  // free streams
  a_free_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(free_ready));

  a_free_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (free_ready & ~free_valid) == '0);

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    wire [FREE_W-1:0] run = free_runs[source*FREE_W+:FREE_W];

    // The slice is sampled instead of run, because verilator gives a generate-local wire
    // sampled alone the history of the first iteration.
    a_free_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[source] && !free_ready[source] |=> free_valid[source] && $stable(
        free_runs[source*FREE_W+:FREE_W]
    ));

    a_free_in_chunk :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[source] |-> {1'b0, run[1:0]} + {1'b0, run[CELL_W+:2]} <= 3'd3);

    // a source held back for a long time means unfair arbitration
    a_free_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[source] && init_done |-> ##[0:64] free_ready[source]);
  end

  // chunk state pipeline
  a_mask_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop_reads_mask && free_accept));

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      modify_free |-> (modify_old_mask & modify_mask_reg) == 4'b0);

  a_pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      modify_take |-> modify_old_listed && modify_old_mask != 4'b0);

  a_listed_has_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      modify_free |-> modify_old_listed || modify_old_mask == 4'b0);

  a_pop_needs_list :
  assert property (@(posedge clk) disable iff (!rst_n) pop_start |-> list_count_reg != 0);

  a_slack_writers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_slack_cell && modify_take |-> take_queue != stage2_queue_reg);

endmodule

bind sbm_free_cells sbm_free_cells_checker #(
    .NUM_CELLS    (NUM_CELLS),
    .CELL_W       (CELL_W),
    .COUNT_W      (COUNT_W),
    .FREE_W       (FREE_W),
    .ALLOC_LATENCY(ALLOC_LATENCY)
) u_free_cells_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .tr_alloc_req     (tr_alloc_req),
    .fc_alloc_grant   (fc_alloc_grant),
    .fc_alloc_valid   (fc_alloc_valid),
    .dq_free_valid    (dq_free_valid),
    .dq_free_run      (dq_free_run),
    .fc_dq_free_ready (fc_dq_free_ready),
    .po_free_valid    (po_free_valid),
    .po_free_run      (po_free_run),
    .fc_po_free_ready (fc_po_free_ready),
    .fc_credit_dequeue(fc_credit_dequeue),
    .fc_credit_evict  (fc_credit_evict),
    .fc_free_cells    (fc_free_cells),
    .list_count_reg   (list_count_reg),
    .list_push        (list_push),
    .pop_start        (pop_start),
    .pop_reads_mask   (pop_reads_mask),
    .free_accept      (free_accept),
    .modify_free      (modify_free),
    .modify_take      (modify_take),
    .modify_old_listed(modify_old_listed),
    .modify_old_mask  (modify_old_mask),
    .modify_mask_reg  (modify_mask_reg),
    .take_slack_cell  (take_slack_cell),
    .take_queue       (take_queue),
    .stage2_queue_reg (stage2_queue_reg)
);
