`include "sbm_defs.vh"

module sbm_occupancy_checker #(
    parameter int NUM_CELLS = 65536,
    parameter int PUSHOUT   = 1,
    parameter int CW        = $clog2(NUM_CELLS),
    parameter int NW        = $clog2(NUM_CELLS) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [  63:0] lm_head_valid,
    input logic [  63:0] head_named,
    input logic [64*7-1:0] lm_head_cells,
    input logic [   7:0] dq_start_req,
    input logic [  23:0] dq_start_class,
    input logic [   7:0] occ_start_grant,
    input logic [   7:0] occ_start_empty,
    input logic [   7:0] occ_start_valid,
    input logic [  47:0] occ_start_queue,
    input logic [  55:0] occ_start_cells,

    input logic [ 64*NW-1:0] occ_queue_len,
    input logic [ 64*NW-1:0] occ_queue_elig,
    input logic [  8*NW-1:0] occ_port_len,
    input logic [64*16*7-1:0] occ_window_cells,
    input logic [  64*5-1:0] occ_window_count,
    input logic [     63:0] occ_beyond_open,
    input logic [ 64*NW-1:0] below_cells,
    input logic [   64*5-1:0] dec_window_pops,
    input logic [    NW-1:0] occ_resv_total,
    input logic [     63:0] m_queue_nonempty
);

  localparam logic [NW-1:0] ALL_CELLS = NW'(NUM_CELLS);

  for (genvar queue = 0; queue < 64; queue++) begin : g_queue
    wire [NW-1:0] len = occ_queue_len[queue*NW+:NW];
    wire [NW-1:0] elig = occ_queue_elig[queue*NW+:NW];
    wire [4:0] count = occ_window_count[queue*5+:5];
    logic [NW+3:0] window_sum;

    always_comb begin
      window_sum = '0;
      for (int entry = 0; entry < 16; entry++)
      if (entry < count) window_sum += (NW + 4)'(occ_window_cells[(queue*16+entry)*7+:7]);
    end

    // counts
    assert property (@(posedge clk) disable iff (!rst_n) elig <= len)
    else $error("queue %0d eligible %0d above length %0d", queue, $sampled(elig), $sampled(len));
    assert property (@(posedge clk) disable iff (!rst_n) len <= ALL_CELLS)
    else $error("queue %0d length %0d wrapped or above NUM_CELLS", queue, $sampled(len));
    assert property (@(posedge clk) disable iff (!rst_n) m_queue_nonempty[queue] == (elig != '0))
    else $error("queue %0d nonempty flag disagrees with its eligible cells", queue);

    // windows hold eligible packets only, and claims pop no more than the window holds
    assert property (@(posedge clk) disable iff (!rst_n) count <= 5'd16)
    else $error("queue %0d window holds %0d entries", queue, $sampled(count));
    assert property (@(posedge clk) disable iff (!rst_n) window_sum <= (NW + 4)'(elig))
    else $error("queue %0d window holds %0d cells, eligible %0d", queue, $sampled(window_sum),
                $sampled(elig));
    assert property (@(posedge clk) disable iff (!rst_n) dec_window_pops[queue*5+:5] <= count)
    else $error("queue %0d pops %0d window entries of %0d", queue, $sampled(
                dec_window_pops[queue*5+:5]), $sampled(count));

    // the claimed region lies above the cells below it
    if (PUSHOUT != 0) begin : g_region
      assert property (@(posedge clk) disable iff (!rst_n)
                       occ_beyond_open[queue] |-> below_cells[queue*NW+:NW] <= elig)
      else $error("queue %0d has %0d cells below its region, eligible %0d", queue, $sampled(
                  below_cells[queue*NW+:NW]), $sampled(elig));
    end else begin : g_no_region
      assert property (@(posedge clk) disable iff (!rst_n) !occ_beyond_open[queue] && count == '0)
      else $error("queue %0d has a window or region in the threshold build", queue);
    end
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
    else $error("port %0d length %0d is not the sum %0d of its queues", port, occ_port_len[port*NW+:NW],
                sum);

    // start answers
    wire [5:0] queue = {3'(port), dq_start_class[port*3+:3]};
    assert property (@(posedge clk) disable iff (!rst_n)
                     (occ_start_grant[port] || occ_start_empty[port]) |-> dq_start_req[port])
    else $error("port %0d start answered without a request", port);
    assert property (@(posedge clk) disable iff (!rst_n) !(occ_start_grant[port] && occ_start_empty[port]))
    else $error("port %0d start granted and answered empty at once", port);
    assert property (@(posedge clk) disable iff (!rst_n) occ_start_grant[port] |->
                     lm_head_valid[queue] && occ_queue_elig[queue*NW+:NW] != '0)
    else $error("port %0d start granted without an eligible head packet", port);
    assert property (@(posedge clk) disable iff (!rst_n) occ_start_grant[port] |->
                     NW'(lm_head_cells[queue*7+:7]) <= occ_queue_elig[queue*NW+:NW])
    else $error("port %0d start granted beyond the eligible cells", port);
    assert property (@(posedge clk) disable iff (!rst_n) occ_start_grant[port] && occ_beyond_open[queue] |->
                     NW'(lm_head_cells[queue*7+:7]) <= below_cells[queue*NW+:NW])
    else $error("port %0d start granted across a claimed region", port);
    // a named packet at the head is neither started nor taken for an empty queue
    assert property (@(posedge clk) disable iff (!rst_n)
                     (occ_start_grant[port] || occ_start_empty[port]) && head_named[queue] |->
                     occ_queue_elig[queue*NW+:NW] == '0)
    else $error("port %0d start answered while its queue's head is a named packet", port);
    assert property (@(posedge clk) disable iff (!rst_n) occ_start_valid[port] == occ_start_grant[port])
    else $error("port %0d start event does not match its grant", port);
    assert property (@(posedge clk) disable iff (!rst_n) occ_start_valid[port] |->
                     occ_start_queue[port*6+:6] == queue &&
                     occ_start_cells[port*7+:7] == lm_head_cells[queue*7+:7])
    else $error("port %0d start event names another packet", port);
  end

  assert property (@(posedge clk) disable iff (!rst_n) occ_resv_total <= ALL_CELLS)
  else $error("held-back reservation total %0d above NUM_CELLS", occ_resv_total);

endmodule

bind sbm_occupancy sbm_occupancy_checker #(
    .NUM_CELLS(NUM_CELLS),
    .PUSHOUT  (PUSHOUT)
) u_occupancy_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .lm_head_valid   (lm_head_valid),
    .head_named      (head_named),
    .lm_head_cells   (lm_head_cells),
    .dq_start_req    (dq_start_req),
    .dq_start_class  (dq_start_class),
    .occ_start_grant (occ_start_grant),
    .occ_start_empty (occ_start_empty),
    .occ_start_valid (occ_start_valid),
    .occ_start_queue (occ_start_queue),
    .occ_start_cells (occ_start_cells),
    .occ_queue_len   (occ_queue_len),
    .occ_queue_elig  (occ_queue_elig),
    .occ_port_len    (occ_port_len),
    .occ_window_cells(occ_window_cells),
    .occ_window_count(occ_window_count),
    .occ_beyond_open (occ_beyond_open),
    .below_cells     (below_cells),
    .dec_window_pops (dec_window_pops),
    .occ_resv_total  (occ_resv_total),
    .m_queue_nonempty(m_queue_nonempty)
);
