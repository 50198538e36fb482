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
    input logic [   7:0] occ_start_window,

    input logic [ 64*NW-1:0] occ_queue_len,
    input logic [ 64*NW-1:0] occ_queue_elig,
    input logic [  8*NW-1:0] occ_port_len,
    input logic [64*16*7-1:0] occ_window_cells,
    input logic [64*16*CW-1:0] occ_window_first,
    input logic [  64*5-1:0] occ_window_count,
    input logic [  64*6-1:0] track_count,
    input logic [     63:0] occ_beyond_open,
    input logic [ 64*NW-1:0] below_cells,
    input logic [64*4*NW-1:0] region_owed,
    input logic [64*4*NW-1:0] region_below,
    input logic [ 64*NW-1:0] beyond_cells,
    input logic [   64*5-1:0] dec_window_pops,
    input logic [     63:0] dec_region_open,
    input logic [      3:0] commit_valid_reg,
    input logic [     23:0] commit_queue_reg,
    input logic [    4*7-1:0] commit_cells_reg,
    input logic [   4*CW-1:0] commit_first_reg,
    input logic [    NW-1:0] occ_resv_total,
    input logic [     63:0] m_queue_nonempty,
    input logic [      3:0] report_valid_reg,
    input logic [    4*7-1:0] report_surplus_reg,
    input logic [    4*7-1:0] lane_credit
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

      // region entries: a prefix of owing entries, counts rising, owing X(q) in all
      logic [NW+2:0] owed_sum;
      logic entries_ordered;
      always_comb begin
        owed_sum = '0;
        entries_ordered = 1'b1;
        for (int entry = 0; entry < 4; entry++) begin
          owed_sum += (NW + 3)'(region_owed[(queue*4+entry)*NW+:NW]);
          if (entry > 0 && region_owed[(queue*4+entry)*NW+:NW] != '0 &&
              (region_owed[(queue*4+entry-1)*NW+:NW] == '0 ||
               region_below[(queue*4+entry)*NW+:NW] < region_below[(queue*4+entry-1)*NW+:NW]))
            entries_ordered = 1'b0;
        end
      end
      assert property (@(posedge clk) disable iff (!rst_n)
                       owed_sum == (NW + 3)'(beyond_cells[queue*NW+:NW]))
      else $error("queue %0d region entries owe %0d cells, X(q) %0d", queue, $sampled(owed_sum),
                  $sampled(beyond_cells[queue*NW+:NW]));
      assert property (@(posedge clk) disable iff (!rst_n) entries_ordered)
      else $error("queue %0d region entries out of order", queue);
    end else begin : g_no_region
      assert property (@(posedge clk) disable iff (!rst_n) !occ_beyond_open[queue] && count == '0)
      else $error("queue %0d has a window or region in the threshold build", queue);
    end
  end

  // a straddler credit comes out of its own uncovered cells
  for (genvar lane = 0; lane < 4; lane++) begin : g_credit
    assert property (@(posedge clk) disable iff (!rst_n)
                     lane_credit[lane*7+:7] <= (report_valid_reg[lane] ? report_surplus_reg[lane*7+:7] : 7'd0))
    else $error("lane %0d credits %0d cells of %0d uncovered", lane, $sampled(lane_credit[lane*7+:7]),
                $sampled(report_surplus_reg[lane*7+:7]));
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

  // tracked lists kept apart, newest first, and the windows compared with their tops
  if (PUSHOUT != 0) begin : g_track
    int track_cells[64][$];
    int track_first[64][$];

    for (genvar queue = 0; queue < 64; queue++) begin : g_count
      wire [5:0] tracked = track_count[queue*6+:6];
      assert property (@(posedge clk) disable iff (!rst_n) tracked <= 6'd32)
      else $error("queue %0d tracks %0d packets", queue, $sampled(tracked));
      assert property (@(posedge clk) disable iff (!rst_n)
                       occ_window_count[queue*5+:5] == (tracked > 6'd16 ? 5'd16 : tracked[4:0]))
      else $error("queue %0d window of %0d entries is not the top of %0d tracked", queue, $sampled(
                  occ_window_count[queue*5+:5]), $sampled(tracked));
    end

    function automatic int tracked_cells(int queue);
      int sum = 0;
      for (int entry = 0; entry < track_cells[queue].size(); entry++) sum += track_cells[queue][entry];
      return sum;
    endfunction

    // registers hold S(X-1) and the events of X are stable at the falling edge
    always @(negedge clk) begin
      if (!rst_n) begin
        for (int queue = 0; queue < 64; queue++) begin
          track_cells[queue].delete();
          track_first[queue].delete();
        end
      end else begin
        automatic bit in_list;

        for (int queue = 0; queue < 64; queue++) begin
          automatic int size = track_cells[queue].size();
          automatic int count = size > 16 ? 16 : size;
          assert (int'(track_count[queue*6+:6]) == size)
          else $error("queue %0d tracks %0d packets, expected %0d", queue, track_count[queue*6+:6], size);
          for (int entry = 0; entry < count && entry < int'(occ_window_count[queue*5+:5]); entry++) begin
            assert (int'(occ_window_cells[(queue*16+entry)*7+:7]) == track_cells[queue][entry] &&
                    int'(occ_window_first[(queue*16+entry)*CW+:CW]) == track_first[queue][entry])
            else $error("queue %0d window entry %0d is %0d cells at %0d, expected %0d cells at %0d",
                        queue, entry, occ_window_cells[(queue*16+entry)*7+:7],
                        occ_window_first[(queue*16+entry)*CW+:CW], track_cells[queue][entry],
                        track_first[queue][entry]);
          end
          assert (tracked_cells(queue) <= int'(occ_queue_elig[queue*NW+:NW]))
          else $error("queue %0d tracks %0d cells, eligible %0d", queue, tracked_cells(queue),
                      occ_queue_elig[queue*NW+:NW]);
        end

        // starts, from the bottom when the head is tracked
        for (int port = 0; port < 8; port++) begin
          automatic int queue = int'(occ_start_queue[port*6+:6]);
          in_list = 0;
          if (occ_start_valid[port]) begin
            in_list = track_cells[queue].size() > 0 &&
                tracked_cells(queue) == int'(occ_queue_elig[queue*NW+:NW]);
            assert (occ_start_window[port] == (in_list && track_cells[queue].size() <= 16))
            else $error("port %0d start of queue %0d: window flag %0d, head tracked %0d of %0d", port,
                        queue, occ_start_window[port], in_list, track_cells[queue].size());
            if (in_list) begin
              assert (int'(occ_start_cells[port*7+:7]) == track_cells[queue][$])
              else $error("port %0d starts %0d cells of queue %0d, the bottom tracked entry has %0d",
                          port, occ_start_cells[port*7+:7], queue, track_cells[queue][$]);
              void'(track_cells[queue].pop_back());
              void'(track_first[queue].pop_back());
            end
          end
        end

        // claims from the top, a new region takes the rest
        for (int queue = 0; queue < 64; queue++) begin
          for (int pop = 0; pop < int'(dec_window_pops[queue*5+:5]); pop++) begin
            void'(track_cells[queue].pop_front());
            void'(track_first[queue].pop_front());
          end
          if (dec_region_open[queue]) begin
            track_cells[queue].delete();
            track_first[queue].delete();
          end
        end

        // commits in pipe order, the bottom leaving at 33
        for (int lane = 0; lane < 4; lane++) begin
          if (commit_valid_reg[lane]) begin
            automatic int queue = int'(commit_queue_reg[lane*6+:6]);
            track_cells[queue].push_front(int'(commit_cells_reg[lane*7+:7]));
            track_first[queue].push_front(int'(commit_first_reg[lane*CW+:CW]));
            if (track_cells[queue].size() > 32) begin
              void'(track_cells[queue].pop_back());
              void'(track_first[queue].pop_back());
            end
          end
        end
      end
    end
  end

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
    .occ_start_window(occ_start_window),
    .occ_queue_len   (occ_queue_len),
    .occ_queue_elig  (occ_queue_elig),
    .occ_port_len    (occ_port_len),
    .occ_window_cells(occ_window_cells),
    .occ_window_first(occ_window_first),
    .track_count     (track_count),
    .occ_window_count(occ_window_count),
    .occ_beyond_open (beyond_open),
    .below_cells     (below_cells),
    .region_owed     (region_owed),
    .region_below    (region_below),
    .beyond_cells    (beyond_cells),
    .dec_window_pops (dec_window_pops),
    .dec_region_open (dec_region_open),
    .commit_valid_reg(commit_valid_reg),
    .commit_queue_reg(commit_queue_reg),
    .commit_cells_reg(commit_cells_reg),
    .commit_first_reg(commit_first_reg),
    .occ_resv_total  (occ_resv_total),
    .m_queue_nonempty(m_queue_nonempty),
    .report_valid_reg(report_valid_reg),
    .report_surplus_reg(report_surplus_reg),
    .lane_credit     (lane_credit)
);
