module sbm_top_checker #(
    parameter int PUSHOUT   = 1,
    parameter int NUM_CELLS = 65536,
    parameter int CELL_W    = $clog2(NUM_CELLS)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] s_desc_valid,
    input logic [         3:0] s_desc_ready,
    input logic [        11:0] s_desc_port,
    input logic [        11:0] s_desc_class,
    input logic [        55:0] s_desc_length,
    input logic [         3:0] m_verdict_valid,
    input logic [        11:0] m_verdict_code,
    input logic [        11:0] m_verdict_victim_port,
    input logic [        11:0] m_verdict_victim_class,
    input logic [         3:0] m_wr_valid,
    input logic [         3:0] m_wr_ready,
    input logic [         7:0] m_wr_count,
    input logic [4*CELL_W-1:0] m_wr_cell0,
    input logic [4*CELL_W-1:0] m_wr_cell1,
    input logic [         3:0] m_wr_last,
    input logic [         7:0] s_deq_valid,
    input logic [         7:0] s_deq_ready,
    input logic [        23:0] s_deq_class,
    input logic [         7:0] m_deq_valid,
    input logic [         7:0] m_deq_ready,
    input logic [8*CELL_W-1:0] m_deq_cell,
    input logic [         7:0] m_deq_first,
    input logic [         7:0] m_deq_last,
    input logic [       111:0] m_deq_length,
    input logic [         7:0] m_deq_empty,
    input logic [         7:0] m_deq_start,
    input logic [         3:0] m_evict_valid,
    input logic [        23:0] m_evict_queue,
    input logic [4*CELL_W-1:0] m_evict_cell,
    input logic [        27:0] m_evict_cells,
    input logic                s_apb_pready
);

  localparam int VERDICT_LATENCY = 4;
  localparam int START_WINDOW = 2048;

  // readies and valids low in every cycle with rst_n low, valids until the readies rise
  logic swept = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) swept <= 1'b0;
    else if (s_desc_ready != 0 || s_deq_ready != 0) swept <= 1'b1;
  end

  assert property (@(posedge clk) !rst_n |-> s_desc_ready == 0 && s_deq_ready == 0 && !s_apb_pready)
  else $error("ready output high with rst_n low");
  assert property (@(posedge clk)
      !rst_n |-> m_verdict_valid == 0 && m_wr_valid == 0 && m_deq_valid == 0 &&
      m_deq_start == 0 && m_evict_valid == 0)
  else $error("valid output high with rst_n low");
  assert property (@(posedge clk)
      !rst_n |-> m_verdict_victim_port == 0 && m_verdict_victim_class == 0)
  else $error("victim fields set with rst_n low");
  assert property (@(posedge clk)
      rst_n && !swept && s_desc_ready == 0 && s_deq_ready == 0 |->
      m_verdict_valid == 0 && m_wr_valid == 0 && m_deq_valid == 0 && m_deq_start == 0 &&
      m_evict_valid == 0)
  else $error("valid output high after a reset before the readies rose");

  // Properties that look across an edge need rst_n sampled high at the edges in between. After
  // a reset of one cycle rst_n is high again at the next edge, so disable iff alone would check
  // a transfer that the reset dropped.

  assert property (@(posedge clk) disable iff (!rst_n) s_desc_ready == 0 || s_desc_ready == 4'hF)
  else $error("descriptor ready differs between pipes");

  genvar pipe;
  generate
    for (pipe = 0; pipe < 4; pipe++) begin : g_pipe
      // descriptor stream held until taken
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && s_desc_valid[pipe] && !s_desc_ready[pipe] |=>
          s_desc_valid[pipe] && $stable(s_desc_port[pipe*3+:3]) &&
          $stable(s_desc_class[pipe*3+:3]) && $stable(s_desc_length[pipe*14+:14]))
      else $error("pipe %0d descriptor dropped or changed before its handshake", pipe);

      // verdict in exactly VERDICT_LATENCY cycles
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && s_desc_valid[pipe] && s_desc_ready[pipe] ##1 rst_n [* VERDICT_LATENCY - 1] |=>
          m_verdict_valid[pipe])
      else $error("pipe %0d verdict missing %0d cycles after its descriptor", pipe, VERDICT_LATENCY);
      assert property (@(posedge clk) disable iff (!rst_n)
          m_verdict_valid[pipe] |-> $past(s_desc_valid[pipe] && s_desc_ready[pipe], VERDICT_LATENCY))
      else $error("pipe %0d verdict without a descriptor %0d cycles before", pipe, VERDICT_LATENCY);

      // verdict fields
      assert property (@(posedge clk) disable iff (!rst_n)
          m_verdict_valid[pipe] |-> m_verdict_code[pipe*3+:3] <= 4)
      else $error("pipe %0d verdict code out of range", pipe);
      assert property (@(posedge clk) disable iff (!rst_n)
          m_verdict_valid[pipe] && PUSHOUT != 0 |-> m_verdict_code[pipe*3+:3] != 3)
      else $error("pipe %0d threshold drop in the push-out build", pipe);
      assert property (@(posedge clk) disable iff (!rst_n)
          m_verdict_valid[pipe] && PUSHOUT == 0 |->
          m_verdict_code[pipe*3+:3] != 1 && m_verdict_code[pipe*3+:3] != 2)
      else $error("pipe %0d push-out code in the drop-tail build", pipe);
      assert property (@(posedge clk) disable iff (!rst_n)
          m_verdict_valid[pipe] && m_verdict_code[pipe*3+:3] != 1 |->
          m_verdict_victim_port[pipe*3+:3] == 0 && m_verdict_victim_class[pipe*3+:3] == 0)
      else $error("pipe %0d victim fields set without push-out", pipe);

      // write address stream
      assert property (@(posedge clk) disable iff (!rst_n)
          m_wr_valid[pipe] |-> m_wr_count[pipe*2+:2] == 1 || m_wr_count[pipe*2+:2] == 2)
      else $error("pipe %0d write beat count out of range", pipe);
      assert property (@(posedge clk) disable iff (!rst_n)
          m_wr_valid[pipe] && m_wr_count[pipe*2+:2] == 2 |->
          m_wr_cell0[pipe*CELL_W+:CELL_W] != m_wr_cell1[pipe*CELL_W+:CELL_W])
      else $error("pipe %0d write beat repeats an address", pipe);
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && m_wr_valid[pipe] && !m_wr_ready[pipe] |=>
          m_wr_valid[pipe] && $stable(m_wr_count[pipe*2+:2]) &&
          $stable(m_wr_cell0[pipe*CELL_W+:CELL_W]) && $stable(m_wr_last[pipe]) &&
          (m_wr_count[pipe*2+:2] != 2 || $stable(m_wr_cell1[pipe*CELL_W+:CELL_W])))
      else $error("pipe %0d write beat dropped or changed before its handshake", pipe);

      // eviction lane
      assert property (@(posedge clk) disable iff (!rst_n)
          m_evict_valid[pipe] |-> m_evict_cells[pipe*7+:7] >= 1 && m_evict_cells[pipe*7+:7] <= 72)
      else $error("lane %0d eviction size out of range", pipe);
      if (PUSHOUT == 0) begin : gen_drop_tail
        assert property (@(posedge clk) disable iff (!rst_n) !m_evict_valid[pipe])
        else $error("lane %0d eviction in the drop-tail build", pipe);
      end
    end
  endgenerate

  // dequeue ports hold requests from handshake to last beat handshake
  localparam int DEQ_REQUESTS = 4;
  longint cycle;
  logic initialized;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      initialized <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (s_desc_ready != 0 || s_deq_ready != 0) initialized <= 1'b1;
    end
  end

  genvar port;
  generate
    for (port = 0; port < 8; port++) begin : g_port
      wire request_handshake = s_deq_valid[port] && s_deq_ready[port];
      wire beat_handshake = m_deq_valid[port] && m_deq_ready[port];
      wire response_done = beat_handshake && m_deq_last[port];
      int held;
      longint requested[$];
      longint started[$];
      longint done_cycle;
      longint last_start;
      logic in_response;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          held <= 0;
          requested.delete();
          started.delete();
          done_cycle <= -8;
          last_start <= -8;
          in_response <= 1'b0;
        end else begin
          held <= held + (request_handshake ? 1 : 0) - (response_done ? 1 : 0);
          if (m_deq_start[port] && requested.size() > 0) void'(requested.pop_front());
          if (request_handshake) requested.push_back(cycle);
          if (m_deq_valid[port] && m_deq_first[port] && !in_response && started.size() > 0)
            void'(started.pop_front());
          if (m_deq_start[port]) started.push_back(cycle - 1);
          if (m_deq_start[port]) last_start <= cycle - 1;
          if (m_deq_valid[port] && m_deq_first[port]) in_response <= !response_done;
          else if (response_done) in_response <= 1'b0;
          if (response_done) done_cycle <= cycle;
        end
      end

      logic request_waiting;
      longint request_cycle;
      longint request_turn;
      logic start_waiting;
      longint first_due;

      always_comb begin
        request_waiting = (requested.size() > 0);
        request_cycle = request_waiting ? requested[0] : 0;
        request_turn = (last_start + 1 > request_cycle + 2) ? last_start + 1 : request_cycle + 2;
        start_waiting = (started.size() > 0);
        first_due = 0;
        if (start_waiting)
          first_due = (done_cycle + 1 > started[0] + 2) ? done_cycle + 1 : started[0] + 2;
      end

      // ready is the count held at the end of the cycle before, once initialized
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && $past(rst_n) && (initialized || s_desc_ready != 0) |->
          s_deq_ready[port] == (held < DEQ_REQUESTS))
      else $error("port %0d ready %0b with %0d requests held", port, s_deq_ready[port], held);
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && !initialized && s_desc_ready == 0 |-> !s_deq_ready[port])
      else $error("port %0d ready before initialization", port);

      // dequeue request held until taken
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && s_deq_valid[port] && !s_deq_ready[port] |=>
          s_deq_valid[port] && $stable(s_deq_class[port*3+:3]))
      else $error("port %0d dequeue request dropped or changed before its handshake", port);

      // starts in request order, in s + 2 to the turn + START_WINDOW, shown in the cycle after
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && m_deq_start[port] |-> request_waiting && cycle - 1 >= request_cycle + 2)
      else $error("port %0d start with no request waiting or earlier than two cycles after it",
                  port);
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && request_waiting |-> cycle <= request_turn + START_WINDOW + 1)
      else $error("port %0d request not started within %0d cycles of its turn", port, START_WINDOW);

      // first beat in max(g + 2, previous last handshake + 1)
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && !in_response && (!start_waiting || cycle < first_due) |-> !m_deq_valid[port])
      else $error("port %0d beat before its response's first cycle", port);
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && !in_response && start_waiting && cycle == first_due |->
          m_deq_valid[port] && m_deq_first[port])
      else $error("port %0d first beat not valid in cycle %0d", port, first_due);

      // dequeue beat held until taken
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && m_deq_valid[port] && !m_deq_ready[port] |=>
          m_deq_valid[port] && $stable(m_deq_cell[port*CELL_W+:CELL_W]) &&
          $stable(m_deq_first[port]) && $stable(m_deq_last[port]) &&
          $stable(m_deq_length[port*14+:14]) && $stable(m_deq_empty[port]))
      else $error("port %0d dequeue beat dropped or changed before its handshake", port);

      // empty response shape
      assert property (@(posedge clk) disable iff (!rst_n)
          m_deq_valid[port] && m_deq_empty[port] |->
          m_deq_first[port] && m_deq_last[port] && m_deq_cell[port*CELL_W+:CELL_W] == 0 &&
          m_deq_length[port*14+:14] == 0)
      else $error("port %0d empty response malformed", port);
      assert property (@(posedge clk) disable iff (!rst_n)
          m_deq_valid[port] && !m_deq_empty[port] |->
          m_deq_length[port*14+:14] >= 1 && m_deq_length[port*14+:14] <= 9216)
      else $error("port %0d dequeue length out of range", port);

    end
  endgenerate

endmodule

bind sbm_top sbm_top_checker #(
    .PUSHOUT  (PUSHOUT),
    .NUM_CELLS(NUM_CELLS),
    .CELL_W   (CELL_W)
) u_sbm_top_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_desc_valid          (s_desc_valid),
    .s_desc_ready          (s_desc_ready),
    .s_desc_port           (s_desc_port),
    .s_desc_class          (s_desc_class),
    .s_desc_length         (s_desc_length),
    .m_verdict_valid       (m_verdict_valid),
    .m_verdict_code        (m_verdict_code),
    .m_verdict_victim_port (m_verdict_victim_port),
    .m_verdict_victim_class(m_verdict_victim_class),
    .m_wr_valid            (m_wr_valid),
    .m_wr_ready            (m_wr_ready),
    .m_wr_count            (m_wr_count),
    .m_wr_cell0            (m_wr_cell0),
    .m_wr_cell1            (m_wr_cell1),
    .m_wr_last             (m_wr_last),
    .s_deq_valid           (s_deq_valid),
    .s_deq_ready           (s_deq_ready),
    .s_deq_class           (s_deq_class),
    .m_deq_valid           (m_deq_valid),
    .m_deq_ready           (m_deq_ready),
    .m_deq_cell            (m_deq_cell),
    .m_deq_first           (m_deq_first),
    .m_deq_last            (m_deq_last),
    .m_deq_length          (m_deq_length),
    .m_deq_empty           (m_deq_empty),
    .m_deq_start           (m_deq_start),
    .m_evict_valid         (m_evict_valid),
    .m_evict_queue         (m_evict_queue),
    .m_evict_cell          (m_evict_cell),
    .m_evict_cells         (m_evict_cells),
    .s_apb_pready          (s_apb_pready)
);
