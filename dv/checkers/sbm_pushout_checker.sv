`include "sbm_defs.vh"

module sbm_pushout_checker #(
    parameter NUM_CELLS = 65536
) (
    input logic clk,
    input logic rst_n,
    input logic [`SBM_QUEUES-1:0] adm_claim_pending,
    input logic po_evict_valid,
    input logic [`SBM_QUEUE_W-1:0] po_evict_queue,
    input logic lm_evict_ready,
    input logic lm_evict_run_valid,
    input logic lm_evict_run_first,
    input logic [`SBM_PKT_CELLS_W-1:0] lm_evict_cells,
    input logic [`SBM_PIPES-1:0] m_evict_valid,
    input logic [`SBM_PIPES*`SBM_QUEUE_W-1:0] m_evict_queue,
    input logic [`SBM_PIPES*$clog2(NUM_CELLS)-1:0] m_evict_cell,
    input logic [`SBM_PIPES*`SBM_PKT_CELLS_W-1:0] m_evict_cells,
    input logic [`SBM_PIPES-1:0] po_report_valid,
    input logic [`SBM_PIPES*`SBM_QUEUE_W-1:0] po_report_queue,
    input logic [`SBM_PIPES*`SBM_PKT_CELLS_W-1:0] po_report_cells,
    input logic po_free_valid,
    input logic [`SBM_FREE_W($clog2(NUM_CELLS))-1:0] po_free_run,
    input logic fc_po_free_ready,
    input logic run_take,
    input logic buffer_full
);

  localparam NW = `SBM_PKT_CELLS_W;
  localparam QW = `SBM_QUEUE_W;

  wire  evict_handshake = po_evict_valid && lm_evict_ready;
  wire  free_handshake = po_free_valid && fc_po_free_ready;

  // walk bookkeeping
  logic walk_open;
  int   walk_runs;
  int   released_runs;
  wire  walk_active = walk_open || evict_handshake;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_open <= 1'b0;
      walk_runs <= 0;
      released_runs <= 0;
    end else begin
      automatic int runs = walk_runs;
      automatic int released = released_runs;
      if (evict_handshake) begin
        walk_open <= 1'b1;
        runs = 0;
      end
      if (lm_evict_run_valid && walk_active) runs = runs + 1;
      if (m_evict_valid[0]) begin
        walk_open <= 1'b0;
        released = released + runs;
        runs = 0;
      end
      if (free_handshake) released = released - 1;
      walk_runs <= runs;
      released_runs <= released;
    end
  end

  // handshakes
  evict_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    po_evict_valid && !lm_evict_ready |=> po_evict_valid && $stable(
      po_evict_queue
  ));

  free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    po_free_valid && !fc_po_free_ready |=> po_free_valid && $stable(
      po_free_run
  ));

  // walks and reports
  one_walk_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) evict_handshake |-> !walk_open);

  event_needs_walk :
  assert property (@(posedge clk) disable iff (!rst_n) m_evict_valid[0] |-> walk_open);

  runs_inside_walk :
  assert property (@(posedge clk) disable iff (!rst_n) lm_evict_run_valid |-> walk_active);

  event_follows_first_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    lm_evict_run_valid && lm_evict_run_first && walk_active |=> m_evict_valid[0]);

  event_cells_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_evict_valid[0] |-> m_evict_cells[NW-1:0] >= 1 && m_evict_cells[NW-1:0] <= `SBM_MAX_CELLS);

  event_matches_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_evict_valid[0] |-> m_evict_queue[QW-1:0] == po_evict_queue);

  report_matches_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    po_report_valid == m_evict_valid && po_report_queue == m_evict_queue &&
    po_report_cells == m_evict_cells);

  upper_lanes_idle :
  assert property (@(posedge clk) disable iff (!rst_n) m_evict_valid[`SBM_PIPES-1:1] == '0);

  free_after_report :
  assert property (@(posedge clk) disable iff (!rst_n) free_handshake |-> released_runs > 0);

  run_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) run_take |-> !buffer_full);

  // the ledger needs a full cycle after a report before it is sampled again
  walk_after_ledger :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      po_evict_valid
  ) |-> !$past(
      m_evict_valid[0], 1
  ) && !$past(
      m_evict_valid[0], 2
  ));

  logic [`SBM_QUEUES-1:0] pending_before;
  always_ff @(posedge clk) pending_before <= adm_claim_pending;

  walk_on_pending_queue :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      po_evict_valid
  ) |-> pending_before[po_evict_queue]);

endmodule

bind sbm_pushout sbm_pushout_checker #(.NUM_CELLS(NUM_CELLS)) pushout_checker (.*);
