`include "sbm_defs.vh"

module sbm_admit_checker #(
    parameter int NUM_CELLS = 65536,
    parameter int PUSHOUT   = 1,
    parameter int CW        = $clog2(NUM_CELLS),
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

    input logic [         3:0] adm_valid,
    input logic [         3:0] adm_claim_valid,
    input logic [ 4*8*5-1:0] adm_claim_named,
    input logic [ 4*8*7-1:0] adm_claim_beyond,
    input logic [         3:0] adm_stat_valid,
    input logic [        11:0] adm_stat_code,
    input logic [      NW-1:0] free_reg,
    input logic [      NW-1:0] loop_free,

    input logic [          3:0] loop_claimed,
    input logic [         11:0] loop_port,
    input logic [  4*8*5-1:0] loop_named,
    input logic [  4*8*5-1:0] loop_offset,
    input logic [64*16*CW-1:0] occ_window_first,
    input logic [    64*5-1:0] occ_window_count,
    input logic [   64*16-1:0] occ_commit_seq,
    input logic [`SBM_SURPLUS_W+1:0] report_reg,
    input logic [`SBM_SURPLUS_W+1:0] occ_report_credit
);

  localparam int PIPES = `SBM_PIPES;
  localparam int CODE_W = `SBM_VERDICT_W;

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
  assert property (@(posedge clk) disable iff (!rst_n) loop_free <= NW'(NUM_CELLS))
  else $error("free count after the decisions %0d wrapped or above NUM_CELLS", $sampled(loop_free));

  // the straddler credit comes out of the uncovered cells reported
  assert property (@(posedge clk) disable iff (!rst_n) occ_report_credit <= report_reg)
  else $error("straddler credit %0d above the %0d uncovered cells reported", $sampled(
              occ_report_credit), $sampled(report_reg));

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
    wire [CODE_W-1:0] stat_code = adm_stat_code[pipe*CODE_W+:CODE_W];
    wire [CODE_W-1:0] verdict_code = m_verdict_code[pipe*CODE_W+:CODE_W];

    // one verdict exactly four cycles after each handshake
    // The handshake is written out rather than held in a generate-local wire. Verilator gives
    // such a wire, sampled alone in a sequence or $past, the history of the first iteration.
    // A reset edge in between drops the descriptor, and after a reset of one cycle disable iff
    // no longer holds when the verdict is due, so rst_n must be sampled high at every edge.
    assert property (@(posedge clk) disable iff (!rst_n)
                     rst_n && s_desc_valid[pipe] && s_desc_ready[pipe] ##1
                     rst_n [* `SBM_VERDICT_LATENCY - 1] |=> m_verdict_valid[pipe])
    else $error("pipe %0d handshake without a verdict four cycles later", pipe);
    assert property (@(posedge clk) disable iff (!rst_n) m_verdict_valid[pipe] |-> $past(
        s_desc_valid[pipe] && s_desc_ready[pipe], `SBM_VERDICT_LATENCY
    ))
    else $error("pipe %0d verdict without a handshake", pipe);

    // admissions and statistics agree with the code
    assert property (@(posedge clk) disable iff (!rst_n) adm_valid[pipe] |-> adm_stat_valid[pipe] &&
                     (stat_code == `SBM_VERDICT_ADMIT || stat_code == `SBM_VERDICT_ADMIT_PUSHOUT))
    else $error("pipe %0d admission without an admit code", pipe);
    assert property (@(posedge clk) disable iff (!rst_n)
                     adm_stat_valid[pipe] && stat_code <= `SBM_VERDICT_ADMIT_PUSHOUT |-> adm_valid[pipe])
    else $error("pipe %0d admit code without an admission", pipe);
    assert property (@(posedge clk) disable iff (!rst_n)
                     adm_stat_valid[pipe] |-> stat_code <= `SBM_VERDICT_DROP_MALFORMED)
    else $error("pipe %0d unknown verdict code", pipe);

    // claim records come with push-out verdicts and take something
    assert property (@(posedge clk) disable iff (!rst_n) adm_claim_valid[pipe] == (m_verdict_valid[pipe]
                     && verdict_code == `SBM_VERDICT_ADMIT_PUSHOUT))
    else $error("pipe %0d claim record does not match a push-out verdict", pipe);
    assert property (@(posedge clk) disable iff (!rst_n) adm_claim_valid[pipe] |->
                     (adm_claim_named[pipe*40+:40] != '0 || adm_claim_beyond[pipe*56+:56] != '0))
    else $error("pipe %0d claim record takes nothing", pipe);

    if (PUSHOUT == 0) begin : g_threshold
      assert property (@(posedge clk) disable iff (!rst_n) adm_stat_valid[pipe] |->
                       stat_code != `SBM_VERDICT_ADMIT_PUSHOUT && stat_code != `SBM_VERDICT_DROP_POLICY)
      else $error("pipe %0d push-out code in the threshold build", pipe);
      assert property (@(posedge clk) disable iff (!rst_n) !adm_claim_valid[pipe])
      else $error("pipe %0d claim record in the threshold build", pipe);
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
  end

  // no window packet is named twice: a first cell named by a claim stays named until a
  // packet with that first cell commits again
  logic [NUM_CELLS-1:0] named_cells;
  logic [64*16-1:0] seq_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      named_cells <= '0;
      seq_last <= '0;
    end else begin
      automatic logic [NUM_CELLS-1:0] named = named_cells;
      automatic int pops[64];
      for (int queue = 0; queue < 64; queue++) begin
        automatic int fresh = int'(16'(occ_commit_seq[queue*16+:16] - seq_last[queue*16+:16]));
        pops[queue] = 0;
        for (int entry = 0; entry < 16; entry++)
        if (entry < fresh) named[occ_window_first[(queue*16+entry)*CW+:CW]] = 1'b0;
      end
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        if (loop_claimed[pipe]) begin
          for (int class_index = 0; class_index < 8; class_index++) begin
            automatic int queue = int'(loop_port[pipe*3+:3]) * 8 + class_index;
            automatic int count = int'(loop_named[(pipe*8+class_index)*5+:5]);
            automatic int offset = int'(loop_offset[(pipe*8+class_index)*5+:5]);
            if (count > 0) begin
              assert (offset == pops[queue])
              else $error("pipe %0d claim on queue %0d starts at window entry %0d, not %0d", pipe,
                          queue, offset, pops[queue]);
              assert (offset + count <= int'(occ_window_count[queue*5+:5]))
              else $error("pipe %0d claim on queue %0d names %0d packets past the window", pipe,
                          queue, count);
              for (int entry = 0; entry < 16; entry++) begin
                if (entry >= offset && entry < offset + count) begin
                  automatic int named_cell = int'(occ_window_first[(queue*16+entry)*CW+:CW]);
                  assert (!named[named_cell])
                  else $error("pipe %0d names the packet at cell %0d of queue %0d a second time", pipe,
                              named_cell, queue);
                  named[named_cell] = 1'b1;
                end
              end
              pops[queue] += count;
            end
          end
        end
      end
      named_cells <= named;
      seq_last <= occ_commit_seq;
    end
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
    .adm_valid             (adm_valid),
    .adm_claim_valid       (adm_claim_valid),
    .adm_claim_named       (adm_claim_named),
    .adm_claim_beyond      (adm_claim_beyond),
    .adm_stat_valid        (adm_stat_valid),
    .adm_stat_code         (adm_stat_code),
    .free_reg              (free_reg),
    .loop_free             (loop_free),
    .loop_claimed          (loop_claimed),
    .loop_port             (loop_port),
    .loop_named            (loop_named),
    .loop_offset           (loop_offset),
    .occ_window_first      (occ_window_first),
    .occ_window_count      (occ_window_count),
    .occ_commit_seq        (occ_commit_seq),
    .report_reg            (report_reg),
    .occ_report_credit     (occ_report_credit)
);
