`include "sbm_defs.vh"

module sbm_occupancy_checker #(
    parameter int NUM_CELLS = 65536,
    parameter int NW        = $clog2(NUM_CELLS) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [  63:0] lm_head_valid,
    input logic [64*7-1:0] lm_head_cells,
    input logic [   7:0] dq_start_req,
    input logic [  23:0] dq_start_class,
    input logic [   7:0] occ_start_grant,
    input logic [   7:0] occ_start_valid,
    input logic [  47:0] occ_start_queue,
    input logic [  55:0] occ_start_cells,

    input logic [64*NW-1:0] occ_queue_len,
    input logic [64*NW-1:0] occ_queue_elig,
    input logic [ 8*NW-1:0] occ_port_len,
    input logic [   NW-1:0] occ_resv_unused,
    input logic [     63:0] m_queue_nonempty
);

  localparam logic [NW-1:0] ALL_CELLS = NW'(NUM_CELLS);

  // queue counts
  for (genvar queue = 0; queue < 64; queue++) begin : g_queue
    wire [NW-1:0] len = occ_queue_len[queue*NW+:NW];
    wire [NW-1:0] elig = occ_queue_elig[queue*NW+:NW];
    wire [6:0] head_cells = lm_head_cells[queue*7+:7];

    assert property (@(posedge clk) disable iff (!rst_n) elig <= len)
    else $error("queue %0d eligible %0d above length %0d", queue, $sampled(elig), $sampled(len));
    assert property (@(posedge clk) disable iff (!rst_n) len <= ALL_CELLS)
    else $error("queue %0d length %0d wrapped or above NUM_CELLS", queue, $sampled(len));
    assert property (@(posedge clk) disable iff (!rst_n) m_queue_nonempty[queue] == $past(
        lm_head_valid[queue] && NW'(head_cells) <= elig
    ))
    else $error("queue %0d nonempty flag is not the registered grant condition", queue);
  end

  // port sums
  for (genvar port = 0; port < 8; port++) begin : g_port
    logic [NW+2:0] sum;
    always_comb begin
      sum = '0;
      for (int class_index = 0; class_index < 8; class_index++)
      sum += (NW + 3)'(occ_queue_len[(port*8+class_index)*NW+:NW]);
    end
    assert property (@(posedge clk) disable iff (!rst_n) (NW + 3)'(occ_port_len[port*NW+:NW]) == sum)
    else
      $error(
          "port %0d length %0d is not the sum %0d of its queues",
          port,
          occ_port_len[port*NW+:NW],
          sum
      );

    // start grants
    wire [5:0] queue = {3'(port), dq_start_class[port*3+:3]};
    assert property (@(posedge clk) disable iff (!rst_n) occ_start_grant[port] |->
                     dq_start_req[port] && lm_head_valid[queue])
    else $error("port %0d start granted without a request and a head packet", port);
    assert property (@(posedge clk) disable iff (!rst_n) occ_start_grant[port] |->
                     NW'(lm_head_cells[queue*7+:7]) <= occ_queue_elig[queue*NW+:NW])
    else $error("port %0d start granted beyond the eligible cells", port);
    assert property (@(posedge clk) disable iff (!rst_n) occ_start_valid[port] |->
                     occ_start_grant[port] && occ_start_queue[port*6+:6] == queue &&
                     occ_start_cells[port*7+:7] == lm_head_cells[queue*7+:7])
    else $error("port %0d start event does not match its grant", port);
    assert property (@(posedge clk) disable iff (!rst_n) occ_start_grant[port] |-> occ_start_valid[port])
    else $error("port %0d grant without a start event", port);
  end

  assert property (@(posedge clk) disable iff (!rst_n) occ_resv_unused <= ALL_CELLS)
  else $error("held-back reservation total %0d above NUM_CELLS", occ_resv_unused);

endmodule

bind sbm_occupancy sbm_occupancy_checker #(
    .NUM_CELLS(NUM_CELLS)
) u_occupancy_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .lm_head_valid   (lm_head_valid),
    .lm_head_cells   (lm_head_cells),
    .dq_start_req    (dq_start_req),
    .dq_start_class  (dq_start_class),
    .occ_start_grant (occ_start_grant),
    .occ_start_valid (occ_start_valid),
    .occ_start_queue (occ_start_queue),
    .occ_start_cells (occ_start_cells),
    .occ_queue_len   (occ_queue_len),
    .occ_queue_elig  (occ_queue_elig),
    .occ_port_len    (occ_port_len),
    .occ_resv_unused (occ_resv_unused),
    .m_queue_nonempty(m_queue_nonempty)
);
