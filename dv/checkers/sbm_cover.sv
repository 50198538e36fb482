module sbm_cover #(
    parameter PUSHOUT = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [ 3:0] s_desc_valid,
    input logic [ 3:0] s_desc_ready,
    input logic [11:0] s_desc_port,

    input logic [ 3:0] m_verdict_valid,
    input logic [11:0] m_verdict_code,
    input logic [11:0] m_verdict_victim_port,

    input logic [3:0] m_wr_valid,
    input logic [3:0] m_wr_ready,
    input logic [7:0] m_wr_count,

    input logic [7:0] s_deq_valid,
    input logic [7:0] s_deq_ready,

    input logic [  7:0] m_deq_valid,
    input logic [  7:0] m_deq_ready,
    input logic [  7:0] m_deq_first,
    input logic [  7:0] m_deq_last,
    input logic [111:0] m_deq_length,
    input logic [  7:0] m_deq_empty,

    input logic [ 3:0] m_evict_valid,
    input logic [27:0] m_evict_cells,

    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pslverr,

    input logic irq
);

  localparam int PIPES = 4;
  localparam int PORTS = 8;
  localparam int LANES = 4;
  localparam int PORT_W = 3;
  localparam int CODE_W = 3;
  localparam int COUNT_W = 2;
  localparam int LENGTH_W = 14;
  localparam int EVICT_CELLS_W = 7;

  // arrival ports of descriptors waiting for their verdict, a verdict comes
  // at most eight cycles after its handshake
  localparam int PENDING_DEPTH = 16;
  localparam int PENDING_W = $clog2(PENDING_DEPTH);

  localparam logic [CODE_W-1:0] ADMIT = 3'd0;
  localparam logic [CODE_W-1:0] ADMIT_PUSHOUT = 3'd1;
  localparam logic [CODE_W-1:0] DROP_POLICY = 3'd2;
  localparam logic [CODE_W-1:0] DROP_THRESHOLD = 3'd3;
  localparam logic [CODE_W-1:0] DROP_MALFORMED = 3'd4;

  // lengths of 72 cells
  localparam int CELL_BYTES = 128;
  localparam int MAX_CELLS = 72;
  localparam int MAX_CELLS_LENGTH_LOW = (MAX_CELLS - 1) * CELL_BYTES + 1;

  // hits per cover point, printed at the end of the run
  int unsigned hits[string];

  logic [PORT_W-1:0] pending_port[PIPES][PENDING_DEPTH];
  logic [PENDING_W-1:0] pending_write[PIPES];
  logic [PENDING_W-1:0] pending_read[PIPES];

  logic [PIPES-1:0] desc_handshake;
  logic [PIPES-1:0] pushout_own_port;
  logic [PIPES-1:0] pushout_other_port;
  logic [PIPES-1:0] pushout_meets_dequeue;
  logic [PIPES-1:0] verdict_admit;
  logic [PIPES-1:0] verdict_pushout;
  logic [PIPES-1:0] verdict_drop_policy;
  logic [PIPES-1:0] verdict_drop_threshold;
  logic [PIPES-1:0] verdict_drop_malformed;
  logic [PIPES-1:0] wr_two_cells;
  logic four_pushouts_one_victim;
  logic [LANES-1:0] evict_max_cells;
  logic [LANES-1:0] evict_one_cell;
  logic [PORTS-1:0] deq_handshake;
  logic [PORTS-1:0] deq_empty_response;
  logic [PORTS-1:0] deq_max_cells_response;
  logic [PORTS-1:0] deq_offered;
  logic [PORTS-1:0] deq_first_offer;
  logic [PIPES-1:0] pushout_meets_start;

  // arrival port per pipe
  always_ff @(posedge clk) begin
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (!rst_n) begin
        pending_write[pipe] <= '0;
        pending_read[pipe]  <= '0;
      end else begin
        if (desc_handshake[pipe]) begin
          pending_port[pipe][pending_write[pipe]] <= s_desc_port[pipe*PORT_W+:PORT_W];
          pending_write[pipe] <= pending_write[pipe] + 1'b1;
        end
        if (m_verdict_valid[pipe]) pending_read[pipe] <= pending_read[pipe] + 1'b1;
      end
    end
  end

  // verdict classes
  always_comb begin
    desc_handshake = s_desc_valid & s_desc_ready;
    deq_handshake  = s_deq_valid & s_deq_ready;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      logic [CODE_W-1:0] code;
      logic [PORT_W-1:0] victim;
      logic [PORT_W-1:0] arrival;
      code = m_verdict_code[pipe*CODE_W+:CODE_W];
      victim = m_verdict_victim_port[pipe*PORT_W+:PORT_W];
      arrival = pending_port[pipe][pending_read[pipe]];
      verdict_admit[pipe] = m_verdict_valid[pipe] && code == ADMIT;
      verdict_pushout[pipe] = m_verdict_valid[pipe] && code == ADMIT_PUSHOUT;
      verdict_drop_policy[pipe] = m_verdict_valid[pipe] && code == DROP_POLICY;
      verdict_drop_threshold[pipe] = m_verdict_valid[pipe] && code == DROP_THRESHOLD;
      verdict_drop_malformed[pipe] = m_verdict_valid[pipe] && code == DROP_MALFORMED;
      pushout_own_port[pipe] = verdict_pushout[pipe] && victim == arrival;
      pushout_other_port[pipe] = verdict_pushout[pipe] && victim != arrival;
      pushout_meets_dequeue[pipe] = verdict_pushout[pipe] && deq_handshake[victim];
      wr_two_cells[pipe] = m_wr_valid[pipe] && m_wr_ready[pipe] && m_wr_count[pipe*COUNT_W+:COUNT_W] == COUNT_W'(2);
    end
  end

  // first cycle of each response's first beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deq_offered <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (m_deq_valid[port] && m_deq_ready[port] && m_deq_last[port]) deq_offered[port] <= 1'b0;
        else if (m_deq_valid[port]) deq_offered[port] <= 1'b1;
      end
    end
  end

  // A verdict comes two cycles after its decision and a first beat two cycles
  // after its start, so a push-out verdict and a first beat of its victim port
  // in one cycle are a start and a claim decided in one cycle.
  always_comb begin
    deq_first_offer = m_deq_valid & m_deq_first & ~m_deq_empty & ~deq_offered;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      pushout_meets_start[pipe] = verdict_pushout[pipe] &&
          deq_first_offer[m_verdict_victim_port[pipe*PORT_W+:PORT_W]];
    end
  end

  // four push-outs, one victim port
  assign four_pushouts_one_victim = &verdict_pushout &&
      m_verdict_victim_port[0*PORT_W+:PORT_W] == m_verdict_victim_port[1*PORT_W+:PORT_W] &&
      m_verdict_victim_port[0*PORT_W+:PORT_W] == m_verdict_victim_port[2*PORT_W+:PORT_W] &&
      m_verdict_victim_port[0*PORT_W+:PORT_W] == m_verdict_victim_port[3*PORT_W+:PORT_W];

  // eviction sizes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [EVICT_CELLS_W-1:0] cells;
      cells = m_evict_cells[lane*EVICT_CELLS_W+:EVICT_CELLS_W];
      evict_max_cells[lane] = m_evict_valid[lane] && cells == EVICT_CELLS_W'(MAX_CELLS);
      evict_one_cell[lane] = m_evict_valid[lane] && cells == EVICT_CELLS_W'(1);
    end
  end

  // dequeue responses
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic beat;
      logic [LENGTH_W-1:0] length;
      beat = m_deq_valid[port] && m_deq_ready[port] && m_deq_last[port];
      length = m_deq_length[port*LENGTH_W+:LENGTH_W];
      deq_empty_response[port] = beat && m_deq_empty[port];
      deq_max_cells_response[port] = beat && !m_deq_empty[port] &&
          length >= LENGTH_W'(MAX_CELLS_LENGTH_LOW);
    end
  end

  initial begin
    string names[$];
    names = '{
        "four_descriptors",
        "verdict_admit",
        "verdict_drop_malformed",
        "wr_two_cells",
        "wr_backpressure_0",
        "wr_backpressure_1",
        "wr_backpressure_2",
        "wr_backpressure_3",
        "deq_backpressure_0",
        "deq_backpressure_1",
        "deq_backpressure_2",
        "deq_backpressure_3",
        "deq_backpressure_4",
        "deq_backpressure_5",
        "deq_backpressure_6",
        "deq_backpressure_7",
        "deq_empty",
        "deq_max_cells",
        "reset_during_transfer",
        "apb_error",
        "irq"
    };
    if (PUSHOUT != 0) begin
      names = {
        names,
        "verdict_pushout",
        "verdict_drop_policy",
        "pushout_other_port",
        "pushout_own_port",
        "four_pushouts_one_victim",
        "pushout_meets_dequeue",
        "evict_max_cells",
        "evict_one_cell",
        "evict_four_lanes",
        "pushout_meets_start"
      };
    end else begin
      names = {names, "verdict_drop_threshold"};
    end
    foreach (names[index]) hits[names[index]] = 0;
  end

  final begin
    foreach (hits[name]) $display("cover %s %0d", name, hits[name]);
  end

  // arrivals and verdicts
  cover_four_descriptors :
  cover property (@(posedge clk) disable iff (!rst_n) &desc_handshake) hits["four_descriptors"]++;
  cover_verdict_admit :
  cover property (@(posedge clk) disable iff (!rst_n) |verdict_admit) hits["verdict_admit"]++;
  cover_verdict_drop_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) |verdict_drop_malformed)
    hits["verdict_drop_malformed"]++;

  if (PUSHOUT != 0) begin : g_pushout
    cover_verdict_pushout :
    cover property (@(posedge clk) disable iff (!rst_n) |verdict_pushout) hits["verdict_pushout"]++;
    cover_verdict_drop_policy :
    cover property (@(posedge clk) disable iff (!rst_n) |verdict_drop_policy)
      hits["verdict_drop_policy"]++;
    cover_pushout_other_port :
    cover property (@(posedge clk) disable iff (!rst_n) |pushout_other_port)
      hits["pushout_other_port"]++;
    cover_pushout_own_port :
    cover property (@(posedge clk) disable iff (!rst_n) |pushout_own_port)
      hits["pushout_own_port"]++;
    cover_four_pushouts_one_victim :
    cover property (@(posedge clk) disable iff (!rst_n) four_pushouts_one_victim)
      hits["four_pushouts_one_victim"]++;
    cover_pushout_meets_dequeue :
    cover property (@(posedge clk) disable iff (!rst_n) |pushout_meets_dequeue)
      hits["pushout_meets_dequeue"]++;
    cover_evict_max_cells :
    cover property (@(posedge clk) disable iff (!rst_n) |evict_max_cells) hits["evict_max_cells"]++;
    cover_evict_one_cell :
    cover property (@(posedge clk) disable iff (!rst_n) |evict_one_cell) hits["evict_one_cell"]++;
    cover_evict_four_lanes :
    cover property (@(posedge clk) disable iff (!rst_n) &m_evict_valid) hits["evict_four_lanes"]++;
    cover_pushout_meets_start :
    cover property (@(posedge clk) disable iff (!rst_n) |pushout_meets_start)
      hits["pushout_meets_start"]++;
  end else begin : g_drop_tail
    cover_verdict_drop_threshold :
    cover property (@(posedge clk) disable iff (!rst_n) |verdict_drop_threshold)
      hits["verdict_drop_threshold"]++;
  end

  // write addresses
  cover_wr_two_cells :
  cover property (@(posedge clk) disable iff (!rst_n) |wr_two_cells) hits["wr_two_cells"]++;
  cover_wr_backpressure_0 :
  cover property (@(posedge clk) disable iff (!rst_n) m_wr_valid[0] && !m_wr_ready[0])
    hits["wr_backpressure_0"]++;
  cover_wr_backpressure_1 :
  cover property (@(posedge clk) disable iff (!rst_n) m_wr_valid[1] && !m_wr_ready[1])
    hits["wr_backpressure_1"]++;
  cover_wr_backpressure_2 :
  cover property (@(posedge clk) disable iff (!rst_n) m_wr_valid[2] && !m_wr_ready[2])
    hits["wr_backpressure_2"]++;
  cover_wr_backpressure_3 :
  cover property (@(posedge clk) disable iff (!rst_n) m_wr_valid[3] && !m_wr_ready[3])
    hits["wr_backpressure_3"]++;

  // dequeue
  cover_deq_backpressure_0 :
  cover property (@(posedge clk) disable iff (!rst_n) m_deq_valid[0] && !m_deq_ready[0])
    hits["deq_backpressure_0"]++;
  cover_deq_backpressure_1 :
  cover property (@(posedge clk) disable iff (!rst_n) m_deq_valid[1] && !m_deq_ready[1])
    hits["deq_backpressure_1"]++;
  cover_deq_backpressure_2 :
  cover property (@(posedge clk) disable iff (!rst_n) m_deq_valid[2] && !m_deq_ready[2])
    hits["deq_backpressure_2"]++;
  cover_deq_backpressure_3 :
  cover property (@(posedge clk) disable iff (!rst_n) m_deq_valid[3] && !m_deq_ready[3])
    hits["deq_backpressure_3"]++;
  cover_deq_backpressure_4 :
  cover property (@(posedge clk) disable iff (!rst_n) m_deq_valid[4] && !m_deq_ready[4])
    hits["deq_backpressure_4"]++;
  cover_deq_backpressure_5 :
  cover property (@(posedge clk) disable iff (!rst_n) m_deq_valid[5] && !m_deq_ready[5])
    hits["deq_backpressure_5"]++;
  cover_deq_backpressure_6 :
  cover property (@(posedge clk) disable iff (!rst_n) m_deq_valid[6] && !m_deq_ready[6])
    hits["deq_backpressure_6"]++;
  cover_deq_backpressure_7 :
  cover property (@(posedge clk) disable iff (!rst_n) m_deq_valid[7] && !m_deq_ready[7])
    hits["deq_backpressure_7"]++;
  cover_deq_empty :
  cover property (@(posedge clk) disable iff (!rst_n) |deq_empty_response) hits["deq_empty"]++;
  cover_deq_max_cells :
  cover property (@(posedge clk) disable iff (!rst_n) |deq_max_cells_response)
    hits["deq_max_cells"]++;

  // reset under traffic, no disable here because reset is the event
  cover_reset_during_transfer :
  cover property (@(posedge clk) rst_n && (|m_wr_valid || |m_evict_valid) ##1 !rst_n)
    hits["reset_during_transfer"]++;

  // control port
  cover_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && s_apb_pslverr)
    hits["apb_error"]++;
  cover_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq) hits["irq"]++;

endmodule

bind sbm_top sbm_cover #(.PUSHOUT(PUSHOUT)) cover_points (.*);

// decision-path cases that only the model sees, one-cycle flags from the testbench
module sbm_model_cover (
    input logic clk,
    input logic rst_n,
    input logic beyond_decision,
    input logic surplus_reuse,
    input logic start_claim_meeting,
    input logic refilled_claim
);

  int unsigned hits[string];

  initial begin
    hits["beyond_window_decision"] = 0;
    hits["surplus_same_cycle"] = 0;
    hits["start_claim_meeting"] = 0;
    hits["refilled_claim"] = 0;
  end

  final begin
    foreach (hits[name]) $display("cover %s %0d", name, hits[name]);
  end

  cover_beyond_window_decision :
  cover property (@(posedge clk) disable iff (!rst_n) beyond_decision)
    hits["beyond_window_decision"]++;
  cover_surplus_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) surplus_reuse) hits["surplus_same_cycle"]++;
  cover_start_claim_meeting :
  cover property (@(posedge clk) disable iff (!rst_n) start_claim_meeting)
    hits["start_claim_meeting"]++;
  cover_refilled_claim :
  cover property (@(posedge clk) disable iff (!rst_n) refilled_claim) hits["refilled_claim"]++;

endmodule
