`include "sbm_defs.vh"

module sbm_free_cells_checker #(
    parameter int NUM_CELLS = 65536,
    parameter int CELL_W = $clog2(NUM_CELLS),
    parameter int COUNT_W = CELL_W + 1,
    parameter int FREE_W = `SBM_FREE_W(CELL_W),
    parameter int LOCAL_W = CELL_W - 6
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [ 7:0] tr_alloc_count,
    input logic [23:0] tr_alloc_queue,
    input logic [ 7:0] fc_alloc_grant,
    input logic [ 7:0] fc_alloc_valid,

    input logic [         7:0] dq_free_valid,
    input logic [8*FREE_W-1:0] dq_free_run,
    input logic [         7:0] fc_dq_free_ready,
    input logic                po_free_valid,
    input logic [  FREE_W-1:0] po_free_run,
    input logic                fc_po_free_ready,

    input logic [        5:0] credit_cells,
    input logic [COUNT_W-1:0] fc_free_cells,

    input logic [          15:0] pop_read,
    input logic [          15:0] pop_stage_valid_reg,
    input logic [          15:0] list_nonempty,
    input logic [           5:0] ready_count,
    input logic [           4:0] pops_taken_reg,
    input logic [           5:0] in_flight_reg,
    input logic [           4:0] pops_taken,
    input logic [           2:0] pops_issued,
    input logic [           2:0] ready_avail,
    input logic [16*LOCAL_W-1:0] pop_stage_local_reg,
    input logic [           8:0] buffer_empty,
    input logic [           8:0] buffer_full,
    input logic [           3:0] free_pointer_reg,
    input logic [  9*FREE_W-1:0] buffer_runs,
    input logic [           8:0] merge_take
);

  localparam int SOURCES = 9;
  localparam int ALLOC_LATENCY = 2;
  localparam int READY_DEPTH = 32;
  // the push-out engine's free port term M of the eviction deadline
  localparam int FREE_PORT_BOUND = 10;

  wire [SOURCES-1:0] free_valid = {po_free_valid, dq_free_valid};
  wire [SOURCES-1:0] free_ready = {fc_po_free_ready, fc_dq_free_ready};
  wire [SOURCES*FREE_W-1:0] free_runs = {po_free_run, dq_free_run};

  // Properties that reach past the edge at which they start, or back from it, need rst_n sampled
  // high at the edges in between, and waits end at a reset edge. After a reset of one cycle
  // rst_n is high again at the next edge, so disable iff alone would check the state that the
  // reset left against the state before it.

  // counts and bounds
  a_free_cells_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fc_free_cells <= NUM_CELLS);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_cells <= 36);

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_count + in_flight_reg <= READY_DEPTH);

  a_pops_taken_reg :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(pops_taken_reg));

  a_pops_issued :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      pop_read
  ) == pops_issued && pops_issued <= 4 && (pop_read & ~list_nonempty) == 0);

  a_pops_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      pops_taken
  ) && $clog2(
      pops_taken
  ) <= ready_avail);

  a_idle_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> fc_alloc_grant == 8'b0 && free_ready == '0 && pop_read == '0);

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && init_done |=> init_done);

  // allocation handshake
  for (genvar pipe = 0; pipe < 4; pipe++) begin : g_pipe
    a_count_legal :
    assert property (@(posedge clk) disable iff (!rst_n) tr_alloc_count[pipe*2+:2] != 2'd3);

    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        fc_alloc_grant[pipe*2+:2] <= tr_alloc_count[pipe*2+:2]);

    a_delivery :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n, 1
    ) && $past(
        rst_n, 2
    ) |-> fc_alloc_valid[pipe*2+:2] == {$past(
        fc_alloc_grant[pipe*2+:2], ALLOC_LATENCY
    ) == 2'd2, $past(
        fc_alloc_grant[pipe*2+:2], ALLOC_LATENCY
    ) != 2'd0});
  end

  // free streams
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    wire [FREE_W-1:0] run = free_runs[source*FREE_W+:FREE_W];

    // The slice is sampled instead of run, because verilator gives a generate-local wire
    // sampled alone the history of the first iteration.
    a_free_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && free_valid[source] && !free_ready[source] |=> free_valid[source] && $stable(
        free_runs[source*FREE_W+:FREE_W]
    ));

    a_free_in_chunk :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[source] |-> {1'b0, run[1:0]} + {1'b0, run[CELL_W+:2]} <= 3'd3);

    // a source held back for a long time means unfair arbitration
    a_free_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[source] && init_done |-> ##[0:64] (free_ready[source] || !rst_n));

    // A run that ranks first is taken when it was already in its buffer two cycles before,
    // which is when the pops of its bank were held back. Every run ranks first within
    // nine cycles, so a buffer holding a run has one taken within the free port bound.
    a_first_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        !buffer_empty[source] && free_pointer_reg == source && $past(rst_n) && $past(rst_n, 2) &&
        (($past(buffer_full[source], 2) &&
        !($past(merge_take[source], 2) && $past(merge_take[source]))) ||
        (!$past(buffer_empty[source], 2) && !$past(merge_take[source], 2) &&
        !$past(merge_take[source]))) |-> merge_take[source]);

    a_merge_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        !buffer_empty[source] |-> ##[0:FREE_PORT_BOUND] (merge_take[source] || !rst_n));

    a_merge_buffered :
    assert property (@(posedge clk) disable iff (!rst_n) merge_take[source] |-> !buffer_empty[source]);

    // heads merged together in one bank name one chunk, and the bank's pop if it has one
    for (genvar other = source + 1; other < SOURCES; other++) begin : g_other
      a_bank_one_chunk :
      assert property (@(posedge clk) disable iff (!rst_n)
          merge_take[source] && merge_take[other] &&
          buffer_runs[source*FREE_W+2+:4] == buffer_runs[other*FREE_W+2+:4] |->
          buffer_runs[source*FREE_W+2+:CELL_W-2] == buffer_runs[other*FREE_W+2+:CELL_W-2]);
    end

    a_pop_one_chunk :
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_take[source] && pop_stage_valid_reg[buffer_runs[source*FREE_W+2+:4]] |->
        pop_stage_local_reg[buffer_runs[source*FREE_W+2+:4]*LOCAL_W+:LOCAL_W] ==
        buffer_runs[source*FREE_W+CELL_W-1-:LOCAL_W]);
  end

endmodule

module sbm_free_cells_bank_checker #(
    parameter int LOCAL_W = 10
) (
    input logic clk,
    input logic rst_n,

    input logic             sweep_write,
    input logic             modify_valid_reg,
    input logic             modify_pop_reg,
    input logic             modify_old_listed,
    input logic [      3:0] modify_old_mask,
    input logic [      3:0] modify_mask_reg,
    input logic             list_push,
    input logic             pop_read,
    input logic [LOCAL_W:0] list_count_reg
);

  localparam int DEPTH = 1 << LOCAL_W;

  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) list_count_reg <= DEPTH);

  a_list_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) list_push |-> list_count_reg < DEPTH);

  a_pop_needs_list :
  assert property (@(posedge clk) disable iff (!rst_n) pop_read |-> list_count_reg != 0);

  a_no_op_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_write |-> !modify_valid_reg && !pop_read);

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      modify_valid_reg |-> (modify_old_mask & modify_mask_reg) == 4'b0);

  a_pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      modify_valid_reg && modify_pop_reg |-> modify_old_listed && modify_old_mask != 4'b0);

  a_listed_has_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      modify_valid_reg |-> modify_old_listed == (modify_old_mask != 4'b0));

  a_free_has_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      modify_valid_reg && !modify_pop_reg |-> modify_mask_reg != 4'b0);

endmodule

bind sbm_free_cells sbm_free_cells_checker #(
    .NUM_CELLS(NUM_CELLS),
    .CELL_W   (CELL_W),
    .COUNT_W  (COUNT_W),
    .FREE_W   (FREE_W),
    .LOCAL_W  (LOCAL_W)
) u_free_cells_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .tr_alloc_count     (tr_alloc_count),
    .tr_alloc_queue     (tr_alloc_queue),
    .fc_alloc_grant     (fc_alloc_grant),
    .fc_alloc_valid     (fc_alloc_valid),
    .dq_free_valid      (dq_free_valid),
    .dq_free_run        (dq_free_run),
    .fc_dq_free_ready   (fc_dq_free_ready),
    .po_free_valid      (po_free_valid),
    .po_free_run        (po_free_run),
    .fc_po_free_ready   (fc_po_free_ready),
    .credit_cells       (credit_reg),
    .fc_free_cells      (fc_free_cells),
    .pop_read           (pop_read),
    .pop_stage_valid_reg(pop_stage_valid_reg),
    .list_nonempty      (list_nonempty),
    .ready_count        (ready_count),
    .pops_taken_reg     (pops_taken_reg),
    .in_flight_reg      (in_flight_reg),
    .pops_taken         (pops_taken),
    .pops_issued        (pops_issued),
    .ready_avail        (ready_avail),
    .pop_stage_local_reg(pop_stage_local_reg),
    .buffer_empty       (buffer_empty),
    .buffer_full        (buffer_full),
    .free_pointer_reg   (free_pointer_reg),
    .buffer_runs        (buffer_runs),
    .merge_take         (merge_take)
);

bind sbm_free_cells_bank sbm_free_cells_bank_checker #(
    .LOCAL_W(LOCAL_W)
) u_free_cells_bank_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .sweep_write      (sweep_write),
    .modify_valid_reg (modify_valid_reg),
    .modify_pop_reg   (modify_pop_reg),
    .modify_old_listed(modify_old_listed),
    .modify_old_mask  (modify_old_mask),
    .modify_mask_reg  (modify_mask_reg),
    .list_push        (list_push),
    .pop_read         (pop_read),
    .list_count_reg   (list_count_reg)
);
