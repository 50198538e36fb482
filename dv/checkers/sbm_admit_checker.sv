`include "sbm_defs.vh"

module sbm_admit_checker #(
    parameter int NUM_CELLS = 65536,
    parameter int PUSHOUT   = 1,
    parameter int NW        = $clog2(NUM_CELLS) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [ 3:0] s_desc_valid,
    input logic [ 3:0] s_desc_ready,
    input logic [ 3:0] m_verdict_valid,
    input logic [11:0] m_verdict_code,
    input logic [11:0] m_verdict_victim_port,
    input logic [11:0] m_verdict_victim_class,

    input logic [ 3:0] po_report_valid,
    input logic [27:0] po_report_cells,

    input logic [3:0] adm_valid,
    input logic [3:0] adm_claim_valid,
    input logic [4*8*7-1:0] adm_claim_take,
    input logic [3:0] adm_surplus_valid,
    input logic [27:0] adm_surplus_cells,
    input logic [3:0] adm_stat_valid,
    input logic [11:0] adm_stat_code,
    input logic [63:0] adm_claim_pending,

    input logic [   NW-1:0] free_reg,
    input logic [   NW-1:0] free_last,
    input logic [64*NW-1:0] claim_reg
);

  localparam int PIPES = `SBM_PIPES;
  localparam int CODE_W = `SBM_VERDICT_W;
  localparam int TAKE_BITS = `SBM_CLASSES * `SBM_PKT_CELLS_W;

  // ready and verdicts quiet in reset
  assert property (@(posedge clk) !rst_n |=> s_desc_ready == '0)
  else $error("s_desc_ready high after a reset cycle");
  assert property (@(posedge clk) !rst_n |=> m_verdict_valid == '0)
  else $error("verdict valid after a reset cycle");
  assert property (@(posedge clk) disable iff (!rst_n) s_desc_ready == {PIPES{s_desc_ready[0]}})
  else $error("s_desc_ready differs between pipes");

  // free count bounds
  assert property (@(posedge clk) disable iff (!rst_n) free_reg <= NW'(NUM_CELLS))
  else $error("free count %0d above NUM_CELLS", $sampled(free_reg));
  assert property (@(posedge clk) disable iff (!rst_n) free_last <= free_reg)
  else $error("free count would underflow (%0d from %0d)", $sampled(free_last), $sampled(free_reg));

  // ledger flags
  for (genvar queue = 0; queue < 64; queue++) begin : g_queue
    assert property (@(posedge clk) disable iff (!rst_n)
                     adm_claim_pending[queue] == (claim_reg[queue*NW+:NW] != '0))
    else $error("claim pending flag of queue %0d disagrees with the ledger", queue);
  end

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
    wire [CODE_W-1:0] stat_code = adm_stat_code[pipe*CODE_W+:CODE_W];
    wire [CODE_W-1:0] verdict_code = m_verdict_code[pipe*CODE_W+:CODE_W];

    // one verdict two cycles after each handshake
    // The handshake is written out rather than held in a generate-local wire. Verilator gives
    // such a wire, sampled alone in a sequence or $past, the history of the first iteration.
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_desc_valid[pipe] && s_desc_ready[pipe] |=> adm_stat_valid[pipe] ##1
                     m_verdict_valid[pipe])
    else $error("pipe %0d handshake without a verdict two cycles later", pipe);
    assert property (@(posedge clk) disable iff (!rst_n) m_verdict_valid[pipe] |-> $past(
        s_desc_valid[pipe] && s_desc_ready[pipe], 2
    ))
    else $error("pipe %0d verdict without a handshake", pipe);

    // decision outputs agree with the code
    assert property (@(posedge clk) disable iff (!rst_n) adm_valid[pipe] |-> adm_stat_valid[pipe] &&
                     (stat_code == `SBM_VERDICT_ADMIT || stat_code == `SBM_VERDICT_ADMIT_PUSHOUT))
    else $error("pipe %0d admission without an admit code", pipe);
    assert property (@(posedge clk) disable iff (!rst_n)
                     adm_stat_valid[pipe] && stat_code <= `SBM_VERDICT_ADMIT_PUSHOUT |-> adm_valid[pipe])
    else $error("pipe %0d admit code without an admission", pipe);
    assert property (@(posedge clk) disable iff (!rst_n) adm_claim_valid[pipe] == (adm_stat_valid[pipe]
                     && stat_code == `SBM_VERDICT_ADMIT_PUSHOUT))
    else $error("pipe %0d claim does not match a push-out verdict", pipe);
    assert property (@(posedge clk) disable iff (!rst_n)
                     adm_claim_valid[pipe] |-> adm_claim_take[pipe*TAKE_BITS+:TAKE_BITS] != '0)
    else $error("pipe %0d push-out with nothing taken", pipe);
    assert property (@(posedge clk) disable iff (!rst_n)
                     adm_stat_valid[pipe] |-> stat_code <= `SBM_VERDICT_DROP_MALFORMED)
    else $error("pipe %0d unknown verdict code", pipe);
    if (PUSHOUT == 0) begin : g_threshold
      assert property (@(posedge clk) disable iff (!rst_n) adm_stat_valid[pipe] |->
                       stat_code != `SBM_VERDICT_ADMIT_PUSHOUT && stat_code != `SBM_VERDICT_DROP_POLICY)
      else $error("pipe %0d push-out code in the threshold build", pipe);
    end else begin : g_pushout
      assert property (@(posedge clk) disable iff (!rst_n)
                       adm_stat_valid[pipe] |-> stat_code != `SBM_VERDICT_DROP_THRESHOLD)
      else $error("pipe %0d threshold drop in the push-out build", pipe);
    end

    // victim fields only with a push-out
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_verdict_valid[pipe] && verdict_code != `SBM_VERDICT_ADMIT_PUSHOUT |->
                     m_verdict_victim_port[pipe*3+:3] == '0 && m_verdict_victim_class[pipe*3+:3] == '0)
    else $error("pipe %0d victim fields set without a push-out", pipe);

    // surplus never above the report
    assert property (@(posedge clk) disable iff (!rst_n) adm_surplus_valid[pipe] |->
                     po_report_valid[pipe] && adm_surplus_cells[pipe*7+:7] <= po_report_cells[pipe*7+:7])
    else $error("lane %0d surplus without a matching report", pipe);
  end

endmodule

bind sbm_admit sbm_admit_checker #(
    .NUM_CELLS(NUM_CELLS),
    .PUSHOUT  (PUSHOUT)
) u_admit_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_desc_valid          (s_desc_valid),
    .s_desc_ready          (s_desc_ready),
    .m_verdict_valid       (m_verdict_valid),
    .m_verdict_code        (m_verdict_code),
    .m_verdict_victim_port (m_verdict_victim_port),
    .m_verdict_victim_class(m_verdict_victim_class),
    .po_report_valid       (po_report_valid),
    .po_report_cells       (po_report_cells),
    .adm_valid             (adm_valid),
    .adm_claim_valid       (adm_claim_valid),
    .adm_claim_take        (adm_claim_take),
    .adm_surplus_valid     (adm_surplus_valid),
    .adm_surplus_cells     (adm_surplus_cells),
    .adm_stat_valid        (adm_stat_valid),
    .adm_stat_code         (adm_stat_code),
    .adm_claim_pending     (adm_claim_pending),
    .free_reg              (free_reg),
    .free_last             (g_arrival[3].free_out),
    .claim_reg             (claim_reg)
);
