`include "sbm_defs.vh"

module sbm_admit_formal #(
    parameter int NUM_CELLS = 256,
    parameter int PUSHOUT = 1,
    parameter int NW = $clog2(NUM_CELLS) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [ 3:0] s_desc_valid,
    input logic [ 3:0] s_desc_port_low,
    input logic [ 3:0] s_desc_class_low,
    input logic [55:0] s_desc_length,

    input logic [8*17-1:0] csr_resv,
    input logic [ 8*4-1:0] csr_alpha,

    input logic [ 3:0] po_report_valid,
    input logic [23:0] po_report_queue,
    input logic [27:0] po_report_cells,

    input logic [4:0] fc_credit_dequeue,
    input logic [4:0] fc_credit_evict,
    input logic       tree_afull,

    input logic [3:0] lm_commit_valid,
    input logic [23:0] lm_commit_queue,
    input logic [27:0] lm_commit_cells,
    input logic [63:0] lm_head_valid,
    input logic [64*7-1:0] lm_head_cells,
    input logic [7:0] dq_start_req,
    input logic [23:0] dq_start_class
);

  localparam int QUEUES = 64;
  localparam int LANES = 4;
  localparam int SUM_W = NW + 8;

  logic [3:0] s_desc_ready;
  logic [11:0] s_desc_port;
  logic [11:0] s_desc_class;
  logic [3:0] m_verdict_valid;
  logic [11:0] m_verdict_code;
  logic [11:0] m_verdict_victim_port;
  logic [11:0] m_verdict_victim_class;
  logic [64*NW-1:0] occ_queue_len;
  logic [64*NW-1:0] occ_queue_elig;
  logic [8*NW-1:0] occ_port_len;
  logic [NW-1:0] occ_resv_unused;
  logic [7:0] occ_start_valid;
  logic [47:0] occ_start_queue;
  logic [55:0] occ_start_cells;
  logic [7:0] occ_start_grant;
  logic [3:0] adm_valid;
  logic [23:0] adm_queue;
  logic [27:0] adm_cells;
  logic [55:0] adm_length;
  logic [3:0] adm_claim_valid;
  logic [11:0] adm_claim_port;
  logic [4*8*7-1:0] adm_claim_take;
  logic [3:0] adm_surplus_valid;
  logic [23:0] adm_surplus_queue;
  logic [27:0] adm_surplus_cells;
  logic [63:0] adm_claim_pending;
  logic [NW-1:0] adm_free_count;
  logic [3:0] adm_stat_valid;
  logic [23:0] adm_stat_queue;
  logic [11:0] adm_stat_code;
  logic [63:0] m_queue_nonempty;

  sbm_admit #(
      .NUM_CELLS(NUM_CELLS),
      .PUSHOUT  (PUSHOUT)
  ) u_admit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .s_desc_valid          (s_desc_valid),
      .s_desc_ready          (s_desc_ready),
      .s_desc_port           (s_desc_port),
      .s_desc_class          (s_desc_class),
      .s_desc_length         (s_desc_length),
      .m_verdict_valid       (m_verdict_valid),
      .m_verdict_code        (m_verdict_code),
      .m_verdict_victim_port (m_verdict_victim_port),
      .m_verdict_victim_class(m_verdict_victim_class),
      .occ_queue_len         (occ_queue_len),
      .occ_queue_elig        (occ_queue_elig),
      .occ_port_len          (occ_port_len),
      .occ_resv_unused       (occ_resv_unused),
      .occ_start_valid       (occ_start_valid),
      .occ_start_queue       (occ_start_queue),
      .occ_start_cells       (occ_start_cells),
      .csr_resv              (csr_resv),
      .csr_alpha             (csr_alpha),
      .po_report_valid       (po_report_valid),
      .po_report_queue       (po_report_queue),
      .po_report_cells       (po_report_cells),
      .fc_credit_dequeue     (fc_credit_dequeue),
      .fc_credit_evict       (fc_credit_evict),
      .tree_afull            (tree_afull),
      .adm_valid             (adm_valid),
      .adm_queue             (adm_queue),
      .adm_cells             (adm_cells),
      .adm_length            (adm_length),
      .adm_claim_valid       (adm_claim_valid),
      .adm_claim_port        (adm_claim_port),
      .adm_claim_take        (adm_claim_take),
      .adm_surplus_valid     (adm_surplus_valid),
      .adm_surplus_queue     (adm_surplus_queue),
      .adm_surplus_cells     (adm_surplus_cells),
      .adm_claim_pending     (adm_claim_pending),
      .adm_free_count        (adm_free_count),
      .adm_stat_valid        (adm_stat_valid),
      .adm_stat_queue        (adm_stat_queue),
      .adm_stat_code         (adm_stat_code)
  );

  sbm_occupancy #(
      .NUM_CELLS(NUM_CELLS)
  ) u_occupancy (
      .clk              (clk),
      .rst_n            (rst_n),
      .adm_valid        (adm_valid),
      .adm_queue        (adm_queue),
      .adm_cells        (adm_cells),
      .adm_claim_valid  (adm_claim_valid),
      .adm_claim_port   (adm_claim_port),
      .adm_claim_take   (adm_claim_take),
      .adm_surplus_valid(adm_surplus_valid),
      .adm_surplus_queue(adm_surplus_queue),
      .adm_surplus_cells(adm_surplus_cells),
      .lm_commit_valid  (lm_commit_valid),
      .lm_commit_queue  (lm_commit_queue),
      .lm_commit_cells  (lm_commit_cells),
      .lm_head_valid    (lm_head_valid),
      .lm_head_cells    (lm_head_cells),
      .dq_start_req     (dq_start_req),
      .dq_start_class   (dq_start_class),
      .occ_start_grant  (occ_start_grant),
      .occ_start_valid  (occ_start_valid),
      .occ_start_queue  (occ_start_queue),
      .occ_start_cells  (occ_start_cells),
      .csr_resv         (csr_resv),
      .occ_queue_len    (occ_queue_len),
      .occ_queue_elig   (occ_queue_elig),
      .occ_port_len     (occ_port_len),
      .occ_resv_unused  (occ_resv_unused),
      .m_queue_nonempty (m_queue_nonempty)
  );

  // reduced environment: ports 0 and 1, classes 0 and 1 (queues 0, 1, 8 and 9)
  localparam logic [63:0] ACTIVE_QUEUES = 64'h0303;

  always @* begin
    for (int pipe = 0; pipe < 4; pipe++) begin
      s_desc_port[pipe*3+:3]  = {2'b00, s_desc_port_low[pipe]};
      s_desc_class[pipe*3+:3] = {2'b00, s_desc_class_low[pipe]};
    end
  end

  always @* begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lm_commit_valid[lane]) assume (ACTIVE_QUEUES[lm_commit_queue[lane*6+:6]]);
    end
    for (int port = 0; port < 8; port++) begin
      if (dq_start_req[port]) assume (port < 2 && dq_start_class[port*3+:3] < 3'd2);
    end
  end

  // one reset at the start, then the sweep may end at any time
  logic init_reg = 1'b1;
  logic init_done_seen;

  always @(posedge clk) init_reg <= 1'b0;

  always @(posedge clk) begin
    if (!rst_n) init_done_seen <= 1'b0;
    else if (init_done) init_done_seen <= 1'b1;
  end

  always @* begin
    if (init_reg)
      assume (!rst_n);
      else assume (rst_n);
    if (init_done_seen) assume (init_done);
  end

  // cells started or evicted and not yet credited back
  logic [SUM_W-1:0] dequeue_out;
  logic [SUM_W-1:0] evict_out;
  logic [SUM_W-1:0] started;

  always @* begin
    started = '0;
    for (int port = 0; port < 8; port++) begin
      if (occ_start_valid[port]) started = started + SUM_W'(occ_start_cells[port*7+:7]);
    end
  end

  wire [NW-1:0] report_claim = u_admit.claim_reg[po_report_queue[5:0]*NW+:NW];
  wire [NW-1:0] report_elig = occ_queue_elig[po_report_queue[5:0]*NW+:NW];
  wire [6:0] report_cells = po_report_cells[6:0];
  wire [5:0] report_queue = po_report_queue[5:0];

  logic [6:0] report_started;

  always @* begin
    report_started = '0;
    for (int port = 0; port < 8; port++) begin
      if (occ_start_valid[port] && occ_start_queue[port*6+:6] == report_queue)
        report_started = occ_start_cells[port*7+:7];
    end
  end

  // legal environment
  always @* begin
    // one report lane, as the push-out engine drives it, on a queue with claims
    assume (po_report_valid[3:1] == '0);
    if (po_report_valid[0]) begin
      assume (adm_claim_pending[report_queue]);
      assume (report_cells != '0);
      assume (SUM_W'(report_cells) + SUM_W'(report_started) <=
              SUM_W'(report_claim) + SUM_W'(report_elig));
    end

    // frees return cells that left the queues, one run a cycle
    assume (fc_credit_dequeue <= 5'd4 && fc_credit_evict <= 5'd4);
    assume (fc_credit_dequeue == '0 || fc_credit_evict == '0);
    assume (SUM_W'(fc_credit_dequeue) <= dequeue_out);
    assume (SUM_W'(fc_credit_evict) <= evict_out);

    // commits splice admitted cells, one lane a queue
    for (int lane = 0; lane < LANES; lane++) begin
      logic [5:0] queue;
      logic [NW-1:0] len;
      logic [NW-1:0] elig;
      queue = lm_commit_queue[lane*6+:6];
      len   = occ_queue_len[queue*NW+:NW];
      elig  = occ_queue_elig[queue*NW+:NW];
      if (lm_commit_valid[lane]) begin
        assume (lm_commit_cells[lane*7+:7] != '0);
        assume ((NW + 1)'(lm_commit_cells[lane*7+:7]) + (NW + 1)'(elig) <= (NW + 1)'(len));
        for (int other = 0; other < lane; other++) begin
          if (lm_commit_valid[other]) assume (lm_commit_queue[other*6+:6] != queue);
        end
      end
    end
  end

  // claim ledger as the interface defines it
  logic [NW-1:0] ledger[QUEUES];
  logic [QUEUES*NW-1:0] ledger_next;
  wire [NW-1:0] report_ledger = ledger[report_queue];
  wire [NW-1:0] report_use = (NW'(report_cells) < report_ledger) ? NW'(report_cells) :
      report_ledger;

  always @* begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      logic [NW-1:0] value;
      value = ledger[queue];
      for (int lane = 0; lane < LANES; lane++) begin
        if (adm_claim_valid[lane] && adm_claim_port[lane*3+:3] == queue[5:3])
          value = value + NW'(adm_claim_take[lane*56+queue[2:0]*7+:7]);
      end
      if (po_report_valid[0] && report_queue == queue[5:0]) value = value - report_use;
      ledger_next[queue*NW+:NW] = value;
    end
  end

  // accepted descriptors and their verdicts
  logic [3:0] accepted_1;
  logic [3:0] accepted_2;

  always @(posedge clk) begin
    if (!rst_n) begin
      dequeue_out <= '0;
      evict_out   <= '0;
      accepted_1  <= '0;
      accepted_2  <= '0;
      for (int queue = 0; queue < QUEUES; queue++) ledger[queue] <= '0;
    end else begin
      dequeue_out <= dequeue_out + started - SUM_W'(fc_credit_dequeue);
      evict_out <= evict_out + (po_report_valid[0] ? SUM_W'(report_cells) : '0) -
          SUM_W'(fc_credit_evict);
      accepted_1 <= s_desc_valid & s_desc_ready;
      accepted_2 <= accepted_1;
      for (int queue = 0; queue < QUEUES; queue++) ledger[queue] <= ledger_next[queue*NW+:NW];
    end
  end

  // lengths summed over the queues
  logic [SUM_W-1:0] len_total;

  always @* begin
    len_total = '0;
    for (int queue = 0; queue < QUEUES; queue++)
    len_total = len_total + SUM_W'(occ_queue_len[queue*NW+:NW]);
  end

  wire [SUM_W-1:0] accounted = SUM_W'(adm_free_count) + len_total + dequeue_out + evict_out;
  wire [SUM_W-1:0] expected = SUM_W'(NUM_CELLS) + SUM_W'(u_admit.pending_claimed_reg);

  always @(posedge clk) begin
    if (!init_reg) begin
      // free count and conservation of cells
      assert (adm_free_count <= NUM_CELLS);
      assert (accounted == expected);

      // per-queue counts and the ledger
      for (int queue = 0; queue < QUEUES; queue++) begin
        assert (occ_queue_elig[queue*NW+:NW] <= occ_queue_len[queue*NW+:NW]);
        assert (occ_queue_len[queue*NW+:NW] <= NUM_CELLS);
        assert (u_admit.claim_reg[queue*NW+:NW] == ledger[queue]);
      end

      // the surplus of a report is what the ledger does not cover
      if (po_report_valid[0]) begin
        assert (adm_surplus_valid[0] == (NW'(report_cells) > report_ledger));
        if (adm_surplus_valid[0])
          assert (NW'(adm_surplus_cells[6:0]) == NW'(report_cells) - report_use);
      end
      assert (adm_surplus_valid[3:1] == '0);

      // a verdict two cycles after each accepted descriptor, and only then
      assert (adm_stat_valid == accepted_1);
      assert (m_verdict_valid == accepted_2);
    end
  end

endmodule
