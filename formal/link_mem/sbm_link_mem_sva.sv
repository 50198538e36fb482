module sbm_link_mem_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       commit_busy,
    input logic       detach_busy,
    input logic       walk_busy,
    input logic [5:0] commit_queue,
    input logic [5:0] detach_queue,
    input logic [5:0] walk_queue,
    input logic       commit_start,
    input logic       walk_start,
    input logic       detach_start,
    input logic [5:0] commit_pick_queue,
    input logic [5:0] detach_pick_queue,
    input logic [5:0] po_evict_queue
);

  // holders never share a queue
  a_commit_detach_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_busy && detach_busy |-> commit_queue != detach_queue);

  a_commit_walk_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_busy && walk_busy |-> commit_queue != walk_queue);

  a_detach_walk_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      detach_busy && walk_busy |-> detach_queue != walk_queue);

  // a splice starts only on a queue nobody holds or takes this cycle
  a_commit_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_start |-> !(detach_busy && detach_queue == commit_pick_queue) &&
      !(walk_busy && walk_queue == commit_pick_queue) &&
      !(detach_start && detach_pick_queue == commit_pick_queue) &&
      !(walk_start && po_evict_queue == commit_pick_queue));

  // likewise a walk and a detach
  a_walk_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start |-> !(detach_busy && detach_queue == po_evict_queue) &&
      !(commit_busy && commit_queue == po_evict_queue) &&
      !(detach_start && detach_pick_queue == po_evict_queue));

  a_detach_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      detach_start |-> !(commit_busy && commit_queue == detach_pick_queue) &&
      !(walk_busy && walk_queue == detach_pick_queue));

endmodule

bind sbm_link_mem sbm_link_mem_sva u_link_mem_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .commit_busy      (commit_busy),
    .detach_busy      (detach_busy),
    .walk_busy        (walk_busy),
    .commit_queue     (commit_queue),
    .detach_queue     (detach_queue),
    .walk_queue       (walk_queue),
    .commit_start     (commit_start),
    .walk_start       (walk_start),
    .detach_start     (detach_start),
    .commit_pick_queue(commit_pick_queue),
    .detach_pick_queue(detach_pick_queue),
    .po_evict_queue   (po_evict_queue)
);
