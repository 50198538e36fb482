module sbm_admit_sva #(
    parameter int NUM_CELLS = 65536,
    parameter int NW = $clog2(NUM_CELLS) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [3:0] s_desc_valid,
    input logic [3:0] s_desc_ready,
    input logic [3:0] m_verdict_valid,
    input logic [3:0] adm_stat_valid,

    input logic [64*NW-1:0] occ_queue_len,
    input logic [64*NW-1:0] occ_queue_elig,
    input logic [      7:0] occ_start_valid,
    input logic [     47:0] occ_start_queue,
    input logic [     55:0] occ_start_cells,

    input logic [ 3:0] po_report_valid,
    input logic [23:0] po_report_queue,
    input logic [27:0] po_report_cells,
    input logic [ 4:0] fc_credit_dequeue,
    input logic [ 4:0] fc_credit_evict,

    input logic [      3:0] adm_claim_valid,
    input logic [     11:0] adm_claim_port,
    input logic [4*8*7-1:0] adm_claim_take,
    input logic [      3:0] adm_surplus_valid,
    input logic [     27:0] adm_surplus_cells,
    input logic [     63:0] adm_claim_pending,
    input logic [   NW-1:0] adm_free_count,

    input logic [64*NW-1:0] claim_reg,
    input logic [   NW-1:0] pending_claimed_reg
);

  localparam int QUEUES = 64;
  localparam int LANES = 4;
  localparam int SUM_W = NW + 8;

  // cells started or evicted and not yet credited back
  logic [SUM_W-1:0] dequeue_out;
  logic [SUM_W-1:0] evict_out;
  logic [SUM_W-1:0] started;
  logic [      6:0] report_started;

  wire  [      5:0] report_queue = po_report_queue[5:0];
  wire  [      6:0] report_cells = po_report_cells[6:0];
  wire  [   NW-1:0] report_claim = claim_reg[report_queue*NW+:NW];
  wire  [   NW-1:0] report_elig = occ_queue_elig[report_queue*NW+:NW];

  always_comb begin
    started = '0;
    report_started = '0;
    for (int port = 0; port < 8; port++) begin
      if (occ_start_valid[port]) begin
        started = started + SUM_W'(occ_start_cells[port*7+:7]);
        if (occ_start_queue[port*6+:6] == report_queue) report_started = occ_start_cells[port*7+:7];
      end
    end
  end

  // claim ledger as the interface defines it
  logic [NW-1:0] ledger[QUEUES];
  wire [NW-1:0] report_ledger = ledger[report_queue];
  wire [NW-1:0] report_use = (NW'(report_cells) < report_ledger) ? NW'(report_cells) :
      report_ledger;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dequeue_out <= '0;
      evict_out   <= '0;
      for (int queue = 0; queue < QUEUES; queue++) ledger[queue] <= '0;
    end else begin
      dequeue_out <= dequeue_out + started - SUM_W'(fc_credit_dequeue);
      evict_out <= evict_out + (po_report_valid[0] ? SUM_W'(report_cells) : '0) -
          SUM_W'(fc_credit_evict);
      for (int queue = 0; queue < QUEUES; queue++) begin
        logic [NW-1:0] value;
        value = ledger[queue];
        for (int lane = 0; lane < LANES; lane++) begin
          if (adm_claim_valid[lane] && adm_claim_port[lane*3+:3] == queue[5:3])
            value = value + NW'(adm_claim_take[lane*56+queue[2:0]*7+:7]);
        end
        if (po_report_valid[0] && report_queue == queue[5:0]) value = value - report_use;
        ledger[queue] <= value;
      end
    end
  end

  logic [SUM_W-1:0] len_total;

  always_comb begin
    len_total = '0;
    for (int queue = 0; queue < QUEUES; queue++)
    len_total = len_total + SUM_W'(occ_queue_len[queue*NW+:NW]);
  end

  wire [SUM_W-1:0] accounted = SUM_W'(adm_free_count) + len_total + dequeue_out + evict_out;

  // legal environment
  m_report_lane :
  assume property (@(posedge clk) disable iff (!rst_n) po_report_valid[3:1] == '0);

  m_report_legal :
  assume property (@(posedge clk) disable iff (!rst_n)
      po_report_valid[0] |-> adm_claim_pending[report_queue] && report_cells != '0 &&
      SUM_W'(report_cells) + SUM_W'(report_started) <= SUM_W'(report_claim) + SUM_W'(report_elig));

  m_credit_legal :
  assume property (@(posedge clk) disable iff (!rst_n)
      SUM_W'(fc_credit_dequeue) <= dequeue_out && SUM_W'(fc_credit_evict) <= evict_out);

  // free count and conservation of cells
  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) adm_free_count <= NUM_CELLS);

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      accounted == SUM_W'(NUM_CELLS) + SUM_W'(pending_claimed_reg));

  // per-queue counts and the ledger
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    a_elig_in_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        occ_queue_elig[queue*NW+:NW] <= occ_queue_len[queue*NW+:NW] &&
        occ_queue_len[queue*NW+:NW] <= NUM_CELLS);

    a_ledger :
    assert property (@(posedge clk) disable iff (!rst_n) claim_reg[queue*NW+:NW] == ledger[queue]);
  end

  // the surplus of a report is what the ledger does not cover
  a_surplus :
  assert property (@(posedge clk) disable iff (!rst_n)
      po_report_valid[0] |-> adm_surplus_valid[0] == (NW'(report_cells) > report_ledger) &&
      (!adm_surplus_valid[0] || NW'(adm_surplus_cells[6:0]) == NW'(report_cells) - report_use));

  a_surplus_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) adm_surplus_valid[3:1] == '0);

  // a verdict two cycles after each accepted descriptor, and only then
  a_decided :
  assert property (@(posedge clk) disable iff (!rst_n) adm_stat_valid == $past(
      s_desc_valid & s_desc_ready
  ));

  a_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) m_verdict_valid == $past(
      s_desc_valid & s_desc_ready, 2
  ));

endmodule

bind sbm_admit sbm_admit_sva #(
    .NUM_CELLS(NUM_CELLS)
) u_admit_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_desc_valid       (s_desc_valid),
    .s_desc_ready       (s_desc_ready),
    .m_verdict_valid    (m_verdict_valid),
    .adm_stat_valid     (adm_stat_valid),
    .occ_queue_len      (occ_queue_len),
    .occ_queue_elig     (occ_queue_elig),
    .occ_start_valid    (occ_start_valid),
    .occ_start_queue    (occ_start_queue),
    .occ_start_cells    (occ_start_cells),
    .po_report_valid    (po_report_valid),
    .po_report_queue    (po_report_queue),
    .po_report_cells    (po_report_cells),
    .fc_credit_dequeue  (fc_credit_dequeue),
    .fc_credit_evict    (fc_credit_evict),
    .adm_claim_valid    (adm_claim_valid),
    .adm_claim_port     (adm_claim_port),
    .adm_claim_take     (adm_claim_take),
    .adm_surplus_valid  (adm_surplus_valid),
    .adm_surplus_cells  (adm_surplus_cells),
    .adm_claim_pending  (adm_claim_pending),
    .adm_free_count     (adm_free_count),
    .claim_reg          (claim_reg),
    .pending_claimed_reg(pending_claimed_reg)
);
