`include "sbm_defs.vh"

module sbm_pushout_checker #(
    parameter NUM_CELLS = 65536
) (
    input logic clk,
    input logic rst_n,
    input logic [`SBM_PIPES-1:0] adm_claim_valid,
    input logic [5:0] count_reg,
    input logic [2:0] push_count,
    input logic po_claim_afull,
    input logic [`SBM_QUEUES-1:0] po_queue_busy,
    input logic po_walk_valid,
    input logic lm_walk_ready,
    input logic [`SBM_QUEUE_W-1:0] po_walk_queue,
    input logic [4:0] po_walk_named,
    input logic [6:0] po_walk_beyond,
    input logic [$clog2(NUM_CELLS)-1:0] po_walk_first,
    input logic [`SBM_SEQ_W-1:0] po_walk_seq,
    input logic lm_walk_done,
    input logic walking_reg,
    input logic [`SBM_QUEUE_W-1:0] walk_queue_reg,
    input logic lm_evict_run_valid,
    input logic po_evict_run_ready,
    input logic lm_evict_packet_valid,
    input logic [`SBM_PIPES-1:0] m_evict_valid,
    input logic [`SBM_PIPES*`SBM_QUEUE_W-1:0] m_evict_queue,
    input logic [`SBM_PIPES*$clog2(NUM_CELLS)-1:0] m_evict_cell,
    input logic [`SBM_PIPES*`SBM_PKT_CELLS_W-1:0] m_evict_cells,
    input logic [`SBM_PIPES-1:0] po_report_valid,
    input logic [`SBM_PIPES*`SBM_QUEUE_W-1:0] po_report_queue,
    input logic [`SBM_PIPES-1:0] po_report_beyond,
    input logic [`SBM_PIPES*`SBM_PKT_CELLS_W-1:0] po_report_covered,
    input logic [`SBM_PIPES*`SBM_PKT_CELLS_W-1:0] po_report_surplus,
    input logic po_free_valid,
    input logic [`SBM_FREE_W($clog2(NUM_CELLS))-1:0] po_free_run,
    input logic fc_po_free_ready,
    input logic [7:0] released_reg,
    input logic [7:0] run_count,
    input logic run_full
);

  localparam NW = `SBM_PKT_CELLS_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // claim record fifo
  a_claim_room :
  assert property (count_reg + push_count <= 32);
  a_claim_afull :
  assert property (po_claim_afull == (count_reg > 8));

  // walk commands
  a_walk_held :
  assert property (po_walk_valid && !lm_walk_ready |=> po_walk_valid && $stable(
      {po_walk_queue, po_walk_named, po_walk_beyond, po_walk_first, po_walk_seq}
  ));
  a_walk_wants_cells :
  assert property (po_walk_valid |-> po_walk_named != 0 || po_walk_beyond != 0);
  a_walk_named_range :
  assert property (po_walk_valid |-> po_walk_named <= `SBM_WINDOW_PACKETS);
  a_busy_is_walk :
  assert property (po_queue_busy == (walking_reg ? 64'd1 << walk_queue_reg : 64'd0));
  a_one_walk :
  assert property (po_walk_valid |-> !walking_reg);
  a_done_in_walk :
  assert property (lm_walk_done |-> walking_reg && po_queue_busy[walk_queue_reg]);
  a_packet_in_walk :
  assert property (lm_evict_packet_valid |-> walking_reg);

  // events and reports, lane 0 only
  a_event_follows_packet :
  assert property (lm_evict_packet_valid |=> m_evict_valid == 4'b0001);
  a_event_only_after_packet :
  assert property (m_evict_valid[0] |-> $past(lm_evict_packet_valid));
  a_upper_lanes_idle :
  assert property (m_evict_valid[`SBM_PIPES-1:1] == '0);
  a_event_queue :
  assert property (m_evict_valid[0] |-> m_evict_queue[5:0] == $past(walk_queue_reg));
  a_report_matches_event :
  assert property (po_report_valid == m_evict_valid && po_report_queue == m_evict_queue);
  a_event_cells_range :
  assert property (m_evict_valid[0] |-> m_evict_cells[NW-1:0] >= 1 &&
      m_evict_cells[NW-1:0] <= `SBM_MAX_CELLS);
  a_named_report_plain :
  assert property (po_report_valid[0] && !po_report_beyond[0] |->
      po_report_covered[NW-1:0] == 0 && po_report_surplus[NW-1:0] == 0);
  a_beyond_report_sums :
  assert property (po_report_valid[0] && po_report_beyond[0] |->
      po_report_covered[NW-1:0] + po_report_surplus[NW-1:0] == m_evict_cells[NW-1:0] &&
      po_report_covered[NW-1:0] != 0);

  // runs and frees
  a_run_room :
  assert property (lm_evict_run_valid && po_evict_run_ready |-> !run_full);
  a_free_held :
  assert property (po_free_valid && !fc_po_free_ready |=> po_free_valid && $stable(po_free_run));
  a_free_released :
  assert property (po_free_valid |-> released_reg != 0);
  a_released_buffered :
  assert property (released_reg <= run_count);

endmodule

bind sbm_pushout sbm_pushout_checker #(.NUM_CELLS(NUM_CELLS)) pushout_checker (.*);
