module sbm_link_mem_checker #(
    parameter NUM_CELLS = 65536,
    parameter CELL_W    = $clog2(NUM_CELLS)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] lm_append_ready,
    input logic [         3:0] tr_append_valid,
    input logic [         3:0] tr_append_last,
    input logic [        23:0] tr_append_queue,
    input logic [         3:0] lm_commit_valid,
    input logic [        23:0] lm_commit_queue,
    input logic [        63:0] lm_head_valid,
    input logic [         7:0] dq_detach_valid,
    input logic [        23:0] dq_detach_class,
    input logic [         7:0] lm_detach_done,
    input logic [         7:0] dq_read_valid,
    input logic [8*CELL_W-1:0] dq_read_addr,
    input logic [         7:0] lm_read_ready,
    input logic                po_evict_valid,
    input logic [         5:0] po_evict_queue,
    input logic                lm_evict_ready,
    input logic                lm_evict_run_valid,
    input logic                lm_evict_run_first,
    input logic                commit_busy,
    input logic [         5:0] commit_queue,
    input logic                detach_busy,
    input logic [         5:0] detach_queue,
    input logic                walk_busy,
    input logic [         5:0] walk_queue,
    input logic                detach_start,
    input logic [         5:0] detach_pick_queue,
    input logic [        14:0] link_grant,
    input logic [  CELL_W-1:0] head_cell_reg     [64],
    input logic [  CELL_W-1:0] tail_cell_reg     [64]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one owner per queue
  a_lock_commit_detach :
  assert property (commit_busy && detach_busy |-> commit_queue != detach_queue);
  a_lock_commit_walk :
  assert property (commit_busy && walk_busy |-> commit_queue != walk_queue);
  a_lock_detach_walk :
  assert property (detach_busy && walk_busy |-> detach_queue != walk_queue);

  // no walk or detach on an empty queue
  a_walk_start_nonempty :
  assert property (po_evict_valid && lm_evict_ready |-> lm_head_valid[po_evict_queue]);
  a_walk_nonempty :
  assert property (walk_busy |-> lm_head_valid[walk_queue]);
  a_detach_start_nonempty :
  assert property (detach_start |-> lm_head_valid[detach_pick_queue]);
  a_evict_run_in_walk :
  assert property (lm_evict_run_valid |-> $past(walk_busy));
  a_evict_first_ends_walk :
  assert property (lm_evict_run_valid && lm_evict_run_first |-> !walk_busy);

  // single-port link ram
  a_link_one_grant :
  assert property ($onehot0(link_grant));
  a_commit_one :
  assert property ($onehot0(lm_commit_valid));

  // requests hold until taken
  a_evict_held :
  assert property (po_evict_valid && !lm_evict_ready |=> po_evict_valid && $stable(po_evict_queue));

  for (genvar port = 0; port < 8; port++) begin : g_port
    a_detach_held :
    assert property (dq_detach_valid[port] && !lm_detach_done[port] |=>
        dq_detach_valid[port] && $stable(
        dq_detach_class[port*3+:3]
    ));
    a_read_held :
    assert property (dq_read_valid[port] && !lm_read_ready[port] |=> dq_read_valid[port] && $stable(
        dq_read_addr[port*CELL_W+:CELL_W]
    ));
  end

  // bounded progress: the shared clients alternate with the queue-state
  // engines and take turns among twelve, one packet's walk per lock
  a_walk_progress :
  assert property (po_evict_valid && lm_evict_ready |-> ##[1:2047]
      (lm_evict_run_valid && lm_evict_run_first));

  for (genvar port = 0; port < 8; port++) begin : g_progress
    a_read_granted :
    assert property (dq_read_valid[port] |-> ##[0:26] lm_read_ready[port]);
    a_detach_progress :
    assert property (dq_detach_valid[port] |-> ##[0:4095] lm_detach_done[port]);
  end

  // append fifo never overflows
  for (genvar pipe = 0; pipe < 4; pipe++) begin : g_pipe
    a_append_room :
    assert property (tr_append_valid[pipe] |-> lm_append_ready[pipe]);
  end

  // commit order and packet count per queue
  int unsigned order[64][$];
  int packets[64];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < 64; q++) begin
        order[q].delete();
        packets[q] = 0;
      end
    end else begin
      for (int pipe = 0; pipe < 4; pipe++) begin
        if (lm_commit_valid[pipe]) begin
          automatic int q = lm_commit_queue[pipe*6+:6];
          a_commit_order :
          assert (order[q].size() != 0 && order[q][0] == pipe)
          else $error("queue %0d commit from pipe %0d out of order", q, pipe);
          if (order[q].size() != 0) void'(order[q].pop_front());
          packets[q]++;
        end
      end
      for (int port = 0; port < 8; port++) begin
        if (lm_detach_done[port]) packets[detach_queue]--;
      end
      if (lm_evict_run_valid && lm_evict_run_first) packets[walk_queue]--;

      for (int q = 0; q < 64; q++) begin
        a_head_count :
        assert (lm_head_valid[q] == (packets[q] != 0))
        else $error("queue %0d head_valid %0b with %0d packets", q, lm_head_valid[q], packets[q]);
        a_single_run :
        assert (!(lm_head_valid[q] && head_cell_reg[q] == tail_cell_reg[q]) || packets[q] == 1)
        else $error("queue %0d is one run but holds %0d packets", q, packets[q]);
      end

      for (int pipe = 0; pipe < 4; pipe++) begin
        if (tr_append_valid[pipe] && tr_append_last[pipe]) begin
          order[tr_append_queue[pipe*6+:6]].push_back(pipe);
        end
      end
    end
  end

endmodule

bind sbm_link_mem sbm_link_mem_checker #(
    .NUM_CELLS(NUM_CELLS),
    .CELL_W   (CELL_W)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .lm_append_ready   (lm_append_ready),
    .tr_append_valid   (tr_append_valid),
    .tr_append_last    (tr_append_last),
    .tr_append_queue   (tr_append_queue),
    .lm_commit_valid   (lm_commit_valid),
    .lm_commit_queue   (lm_commit_queue),
    .lm_head_valid     (lm_head_valid),
    .dq_detach_valid   (dq_detach_valid),
    .dq_detach_class   (dq_detach_class),
    .lm_detach_done    (lm_detach_done),
    .dq_read_valid     (dq_read_valid),
    .dq_read_addr      (dq_read_addr),
    .lm_read_ready     (lm_read_ready),
    .po_evict_valid    (po_evict_valid),
    .po_evict_queue    (po_evict_queue),
    .lm_evict_ready    (lm_evict_ready),
    .lm_evict_run_valid(lm_evict_run_valid),
    .lm_evict_run_first(lm_evict_run_first),
    .commit_busy       (commit_busy),
    .commit_queue      (commit_queue),
    .detach_busy       (detach_busy),
    .detach_queue      (detach_queue),
    .walk_busy         (walk_busy),
    .walk_queue        (walk_queue),
    .detach_start      (detach_start),
    .detach_pick_queue (detach_pick_queue),
    .link_grant        (link_grant),
    .head_cell_reg     (head_cell_reg),
    .tail_cell_reg     (tail_cell_reg)
);
