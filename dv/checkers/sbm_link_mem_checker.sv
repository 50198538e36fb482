`include "sbm_defs.vh"

module sbm_link_mem_checker #(
    parameter NUM_CELLS = 65536,
    parameter CELL_W    = $clog2(NUM_CELLS)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] lm_append_ready,
    input logic [         3:0] tr_append_valid,
    input logic [         7:0] dq_read_valid,
    input logic [8*CELL_W-1:0] dq_read_addr,
    input logic [         7:0] lm_read_ready,
    input logic                walk_busy,
    input logic                lm_walk_done,
    input logic                po_walk_valid,
    input logic                lm_walk_ready,
    input logic [         5:0] po_walk_queue,
    input logic                lm_evict_run_valid,
    input logic                po_evict_run_ready,
    input logic [  CELL_W+1:0] lm_evict_run,
    input logic [        13:0] link_grant
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // single-port link ram
  a_link_one_grant :
  assert property ($onehot0(link_grant));

  // runs and the unlink come from a walk in progress
  a_runs_in_walk :
  assert property (lm_evict_run_valid |-> walk_busy);
  a_done_in_walk :
  assert property (lm_walk_done |-> walk_busy);

  // requests hold until taken
  a_walk_held :
  assert property (po_walk_valid && !lm_walk_ready |=> po_walk_valid && $stable(po_walk_queue));
  a_run_held :
  assert property (lm_evict_run_valid && !po_evict_run_ready |=> lm_evict_run_valid && $stable(
      lm_evict_run
  ));

  for (genvar port = 0; port < 8; port++) begin : g_port
    a_read_held :
    assert property (dq_read_valid[port] && !lm_read_ready[port] |=> dq_read_valid[port] && $stable(
        dq_read_addr[port*CELL_W+:CELL_W]
    ));
    // the shared clients alternate with the queue-state engines and take turns among twelve
    a_read_granted :
    assert property (dq_read_valid[port] |-> ##[0:26] lm_read_ready[port]);
  end

  // append fifo never overflows
  for (genvar pipe = 0; pipe < 4; pipe++) begin : g_pipe
    a_append_room :
    assert property (tr_append_valid[pipe] |-> lm_append_ready[pipe]);
  end

endmodule

module sbm_link_queues_checker #(
    parameter CELL_W = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] present_reg,
    input logic [63:0] pending_reg,
    input logic [63:0] lm_head_valid,
    input logic [63:0] po_queue_busy,
    input logic        detach_apply,
    input logic [ 5:0] detach_queue,
    input logic        detach_read_reg,
    input logic        unlink,
    input logic [ 5:0] unlink_queue,
    input logic        unlink_pred_valid,
    input logic        unlink_succ_valid,
    input logic        splice,
    input logic [ 5:0] splice_queue,
    input logic        record_read,
    input logic        write_pop,
    input logic [ 3:0] write_count_reg,
    input logic [ 1:0] push_count,
    input logic [ 7:0] occ_start_valid,
    input logic [47:0] occ_start_queue
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // head advance and unlink never meet on one queue
  a_detach_unlink_apart :
  assert property (detach_apply && unlink |-> detach_queue != unlink_queue);
  a_unlink_no_pending :
  assert property (unlink |-> !pending_reg[unlink_queue]);
  a_unlink_present :
  assert property (unlink |-> present_reg[unlink_queue]);
  a_detach_pending :
  assert property (detach_apply |-> pending_reg[detach_queue] && present_reg[detach_queue]);
  a_unlink_under_claim :
  assert property (unlink |-> po_queue_busy[unlink_queue]);

  // record writes, and reads only with no write queued
  a_record_port :
  assert property (!(record_read && write_pop));
  a_write_room :
  assert property (write_count_reg + push_count <= 8);

  // a head is offered only when it is the queue's settled oldest packet
  a_head_valid :
  assert property (lm_head_valid == (present_reg & ~pending_reg & ~po_queue_busy));

  for (genvar port = 0; port < 8; port++) begin : g_grant
    a_grant_on_head :
    assert property (occ_start_valid[port] |-> lm_head_valid[occ_start_queue[port*6+:6]]);
  end

endmodule

module sbm_link_walk_checker #(
    parameter CELL_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              packet_valid,
    input logic              search_reg,
    input logic              load_done,
    input logic              loaded_older,
    input logic              more_after,
    input logic              cur_is_head,
    input logic [CELL_W-1:0] load_addr_reg,
    input logic [CELL_W-1:0] head_cell,
    input logic              run_valid,
    input logic              run_ready,
    input logic [CELL_W+1:0] run,
    input logic              detach_busy,
    input logic              unlink
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a claim's packets are all older than its sequence number and present
  a_named_older :
  assert property (load_done && !search_reg |-> loaded_older);
  a_search_finds :
  assert property (load_done && search_reg && !loaded_older |-> load_addr_reg != head_cell);
  a_claim_covered :
  assert property (packet_valid && more_after |-> !cur_is_head);
  a_run_held :
  assert property (run_valid && !run_ready |=> run_valid && $stable(run));
  a_unlink_no_start :
  assert property (unlink |-> !detach_busy);

endmodule

bind sbm_link_mem sbm_link_mem_checker #(
    .NUM_CELLS(NUM_CELLS),
    .CELL_W   (CELL_W)
) u_checker (.*);

bind sbm_link_queues sbm_link_queues_checker #(.CELL_W(CELL_W)) u_queues_checker (.*);

bind sbm_link_walk sbm_link_walk_checker #(.CELL_W(CELL_W)) u_walk_checker (.*);
