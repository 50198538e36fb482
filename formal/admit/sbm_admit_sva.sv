`include "sbm_defs.vh"

module sbm_admit_sva #(
    parameter int NUM_CELLS = 256,
    parameter int PORTS_USED = 4,
    parameter int CLASSES_USED = 8,
    parameter int CW = $clog2(NUM_CELLS),
    parameter int NW = CW + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [3:0] s_desc_valid,
    input logic [3:0] s_desc_ready,
    input logic [3:0] m_verdict_valid,
    input logic [3:0] adm_stat_valid,

    input logic [ 3:0] adm_valid,
    input logic [23:0] adm_queue,
    input logic [27:0] adm_cells,

    input logic [     3:0] tr_append_valid,
    input logic [     3:0] tr_append_last,
    input logic [    23:0] tr_append_queue,
    input logic [    55:0] tr_append_length,
    input logic [4*CW-1:0] tr_append_cell0,

    input logic [ 7:0] occ_start_valid,
    input logic [47:0] occ_start_queue,
    input logic [55:0] occ_start_cells,
    input logic [ 7:0] occ_start_window,
    input logic [ 7:0] occ_start_empty,

    input logic [7:0] m_deq_valid,
    input logic [7:0] m_deq_ready,
    input logic [7:0] m_deq_empty,

    input logic [ 3:0] po_report_valid,
    input logic [23:0] po_report_queue,
    input logic [ 3:0] po_report_beyond,
    input logic [27:0] po_report_covered,
    input logic [27:0] po_report_surplus,

    input logic [63:0] lm_head_valid,
    input logic [64*7-1:0] lm_head_cells,
    input logic [7:0] dq_start_req,
    input logic [23:0] dq_start_class,

    input logic [    63:0] dec_region_open,
    input logic [64*9-1:0] dec_region_cells,
    input logic [  NW-1:0] dec_free,

    input logic [   64*NW-1:0] occ_queue_len,
    input logic [   64*NW-1:0] occ_queue_elig,
    input logic [    8*NW-1:0] occ_port_len,
    input logic [ 64*16*7-1:0] occ_window_cells,
    input logic [64*16*CW-1:0] occ_window_first,
    input logic [    64*5-1:0] occ_window_count,
    input logic [        63:0] occ_beyond_open,
    input logic [      NW-1:0] adm_free_count,

    input logic [      3:0] adm_claim_valid,
    input logic [     11:0] adm_claim_port,
    input logic [    159:0] adm_claim_named,
    input logic [32*CW-1:0] adm_claim_first
);

  localparam int LANES = 4;
  localparam int LEN_W = `SBM_LEN_W;

  logic [3:0] first_beat;
  logic [64*NW-1:0] waiting;
  logic [64*NW-1:0] outside;
  logic [64*7-1:0] bottom_cells;
  logic [63:0] head_in_window;
  logic [64*NW-1:0] beyond_left;
  logic [64*NW-1:0] below_left;
  logic [63:0] region_young;
  logic [63:0] surplus_last;
  logic [64*5-1:0] named_left;
  logic [8*NW-1:0] started_left;
  logic [7:0] start_pending;
  logic [23:0] start_pending_class;
  logic free_ok;
  logic conserved_ok;
  logic counts_ok;
  logic stat_ok;
  logic verdict_ok;
  logic named_ok;
  logic start_ok;
  logic region_ok;
  logic [3:0] claim_count;
  logic [3:0] named_count;
  logic region_count;
  logic [3:0] report_count;
  logic surplus_count;

  sbm_admit_track #(
      .NUM_CELLS   (NUM_CELLS),
      .PORTS_USED  (PORTS_USED),
      .CLASSES_USED(CLASSES_USED)
  ) u_track (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_desc_valid       (s_desc_valid),
      .s_desc_ready       (s_desc_ready),
      .m_verdict_valid    (m_verdict_valid),
      .adm_stat_valid     (adm_stat_valid),
      .adm_valid          (adm_valid),
      .adm_queue          (adm_queue),
      .adm_cells          (adm_cells),
      .tr_append_valid    (tr_append_valid),
      .tr_append_last     (tr_append_last),
      .tr_append_queue    (tr_append_queue),
      .tr_append_length   (tr_append_length),
      .tr_append_cell0    (tr_append_cell0),
      .occ_start_valid    (occ_start_valid),
      .occ_start_queue    (occ_start_queue),
      .occ_start_cells    (occ_start_cells),
      .occ_start_window   (occ_start_window),
      .m_deq_valid        (m_deq_valid),
      .m_deq_ready        (m_deq_ready),
      .m_deq_empty        (m_deq_empty),
      .po_report_valid    (po_report_valid),
      .po_report_queue    (po_report_queue),
      .po_report_beyond   (po_report_beyond),
      .po_report_covered  (po_report_covered),
      .po_report_surplus  (po_report_surplus),
      .dec_region_open    (dec_region_open),
      .dec_region_cells   (dec_region_cells),
      .dec_free           (dec_free),
      .occ_queue_len      (occ_queue_len),
      .occ_queue_elig     (occ_queue_elig),
      .occ_port_len       (occ_port_len),
      .occ_window_cells   (occ_window_cells),
      .occ_window_first   (occ_window_first),
      .occ_window_count   (occ_window_count),
      .occ_beyond_open    (occ_beyond_open),
      .adm_free_count     (adm_free_count),
      .adm_claim_valid    (adm_claim_valid),
      .adm_claim_port     (adm_claim_port),
      .adm_claim_named    (adm_claim_named),
      .adm_claim_first    (adm_claim_first),
      .dq_start_req       (dq_start_req),
      .dq_start_class     (dq_start_class),
      .occ_start_empty    (occ_start_empty),
      .first_beat         (first_beat),
      .waiting            (waiting),
      .outside            (outside),
      .bottom_cells       (bottom_cells),
      .head_in_window     (head_in_window),
      .beyond_left        (beyond_left),
      .below_left         (below_left),
      .region_young       (region_young),
      .surplus_last       (surplus_last),
      .named_left         (named_left),
      .started_left       (started_left),
      .start_pending      (start_pending),
      .start_pending_class(start_pending_class),
      .free_ok            (free_ok),
      .conserved_ok       (conserved_ok),
      .counts_ok          (counts_ok),
      .stat_ok            (stat_ok),
      .verdict_ok         (verdict_ok),
      .named_ok           (named_ok),
      .start_ok           (start_ok),
      .region_ok          (region_ok),
      .claim_count        (claim_count),
      .named_count        (named_count),
      .region_count       (region_count),
      .report_count       (report_count),
      .surplus_count      (surplus_count)
  );

  // legal environment, as the formal harness assumes it
  logic commit_legal;
  logic report_legal;
  logic head_legal;
  logic start_legal;
  logic read_legal;

  always_comb begin
    logic [NW-1:0] committed[64];
    logic [  63:0] reported;
    for (int queue = 0; queue < 64; queue++) committed[queue] = '0;
    reported = '0;
    commit_legal = 1'b1;
    report_legal = 1'b1;
    head_legal = 1'b1;
    start_legal = 1'b1;
    read_legal = 1'b1;

    for (int lane = 0; lane < LANES; lane++) begin
      logic [5:0] queue;
      logic [LEN_W-1:0] length;
      queue  = tr_append_queue[lane*6+:6];
      length = tr_append_length[lane*LEN_W+:LEN_W];
      if (tr_append_valid[lane] && tr_append_last[lane]) begin
        if (length == '0 || length > `SBM_MAX_LEN) commit_legal = 1'b0;
        committed[queue] = committed[queue]
            + NW'(length[LEN_W-1:`SBM_CELL_SHIFT]) + NW'(length[`SBM_CELL_SHIFT-1:0] != '0);
        if (committed[queue] > waiting[queue*NW+:NW]) commit_legal = 1'b0;
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      logic [5:0] queue;
      logic [6:0] covered;
      logic [6:0] surplus;
      logic [NW-1:0] left;
      queue   = po_report_queue[lane*6+:6];
      covered = po_report_covered[lane*7+:7];
      surplus = po_report_surplus[lane*7+:7];
      left    = beyond_left[queue*NW+:NW];
      if (po_report_valid[lane]) begin
        if (reported[queue]) report_legal = 1'b0;
        reported[queue] = 1'b1;
        // a straddler's uncovered cells are eligible or credited to later claims
        if (po_report_beyond[lane]) begin
          if (region_young[queue] || covered == '0 || NW'(covered) > left) report_legal = 1'b0;
          if (surplus > 7'd71 || 8'(covered) + 8'(surplus) > 8'd72 ||
              NW'(surplus) > below_left[queue*NW+:NW] + left - NW'(covered))
            report_legal = 1'b0;
        end else if (named_left[queue*5+:5] == '0 || covered != '0 || surplus != '0)
          report_legal = 1'b0;
      end
    end

    for (int queue = 0; queue < 64; queue++) begin
      logic [6:0] cells;
      cells = lm_head_cells[queue*7+:7];
      if (lm_head_valid[queue]) begin
        if (named_left[queue*5+:5] != '0 || surplus_last[queue] || cells == '0 || cells > 7'd72)
          head_legal = 1'b0;
        if (head_in_window[queue] ? cells != bottom_cells[queue*7+:7] :
            NW'(cells) > outside[queue*NW+:NW])
          head_legal = 1'b0;
      end
    end

    for (int port = 0; port < 8; port++) begin
      if (start_pending[port] &&
          (!dq_start_req[port] || dq_start_class[port*3+:3] != start_pending_class[port*3+:3]))
        start_legal = 1'b0;
      if (m_deq_valid[port] && m_deq_ready[port] && !m_deq_empty[port] &&
          started_left[port*NW+:NW] == '0)
        read_legal = 1'b0;
    end
  end

  m_commit :
  assume property (@(posedge clk) disable iff (!rst_n) commit_legal);

  m_report :
  assume property (@(posedge clk) disable iff (!rst_n) report_legal);

  m_head :
  assume property (@(posedge clk) disable iff (!rst_n) head_legal);

  m_start :
  assume property (@(posedge clk) disable iff (!rst_n) start_legal);

  m_read :
  assume property (@(posedge clk) disable iff (!rst_n) read_legal);

  // free budget
  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_ok);

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) conserved_ok);

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok);

  // verdicts exactly four cycles after each accepted descriptor
  a_decided :
  assert property (@(posedge clk) disable iff (!rst_n) adm_stat_valid == $past(
      s_desc_valid & s_desc_ready, 3
  ));

  a_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) m_verdict_valid == $past(
      s_desc_valid & s_desc_ready, 4
  ));

  // claims and regions
  a_named_once :
  assert property (@(posedge clk) disable iff (!rst_n) named_ok);

  a_start_below :
  assert property (@(posedge clk) disable iff (!rst_n) start_ok);

  a_region :
  assert property (@(posedge clk) disable iff (!rst_n) region_ok);

endmodule
