`include "sbm_defs.vh"

module sbm_top #(
    parameter PUSHOUT      = 1,
    parameter NUM_CELLS    = 65536,
    parameter READ_LATENCY = 4,
    parameter CELL_W       = $clog2(NUM_CELLS)
) (
    input wire clk,
    input wire rst_n,

    input  wire [ 3:0] s_desc_valid,
    output wire [ 3:0] s_desc_ready,
    input  wire [11:0] s_desc_port,
    input  wire [11:0] s_desc_class,
    input  wire [55:0] s_desc_length,

    output wire [ 3:0] m_verdict_valid,
    output wire [11:0] m_verdict_code,
    output wire [11:0] m_verdict_victim_port,
    output wire [11:0] m_verdict_victim_class,

    output wire [         3:0] m_wr_valid,
    input  wire [         3:0] m_wr_ready,
    output wire [         7:0] m_wr_count,
    output wire [4*CELL_W-1:0] m_wr_cell0,
    output wire [4*CELL_W-1:0] m_wr_cell1,
    output wire [         3:0] m_wr_last,

    input  wire [ 7:0] s_deq_valid,
    output wire [ 7:0] s_deq_ready,
    input  wire [23:0] s_deq_class,

    output wire [         7:0] m_deq_valid,
    input  wire [         7:0] m_deq_ready,
    output wire [8*CELL_W-1:0] m_deq_cell,
    output wire [         7:0] m_deq_first,
    output wire [         7:0] m_deq_last,
    output wire [       111:0] m_deq_length,
    output wire [         7:0] m_deq_empty,
    output wire [         7:0] m_deq_start,

    output wire [63:0] m_queue_nonempty,

    output wire [         3:0] m_evict_valid,
    output wire [        23:0] m_evict_queue,
    output wire [4*CELL_W-1:0] m_evict_cell,
    output wire [        27:0] m_evict_cells,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    output wire irq
);

  localparam COUNT_W = CELL_W + 1;
  localparam RUN_W = `SBM_RUN_W(CELL_W);
  localparam FREE_W = `SBM_FREE_W(CELL_W);

  // admission
  wire                                               init_done;
  wire                                               tree_afull;
  wire [                                        3:0] adm_valid;
  wire [                                       23:0] adm_queue;
  wire [                                       27:0] adm_cells;
  wire [                                       55:0] adm_length;
  wire [                                COUNT_W-1:0] dec_free;
  wire [                             64*COUNT_W-1:0] dec_queue_len;
  wire [                             64*COUNT_W-1:0] dec_queue_elig;
  wire [                              8*COUNT_W-1:0] dec_port_len;
  wire [                 64*`SBM_WINDOW_COUNT_W-1:0] dec_window_pops;
  wire [                                       63:0] dec_region_open;
  wire [                 64*`SBM_REGION_CELLS_W-1:0] dec_region_cells;
  wire [                                        3:0] adm_claim_valid;
  wire [                                       11:0] adm_claim_port;
  wire [                       4*8*`SBM_NAMED_W-1:0] adm_claim_named;
  wire [                      4*8*`SBM_BEYOND_W-1:0] adm_claim_beyond;
  wire [                             4*8*CELL_W-1:0] adm_claim_first;
  wire [                         4*8*`SBM_SEQ_W-1:0] adm_claim_seq;
  wire                                               po_claim_afull;
  wire [                                COUNT_W-1:0] adm_free_count;
  wire [                                        3:0] adm_stat_valid;
  wire [                                       23:0] adm_stat_queue;
  wire [                                       11:0] adm_stat_code;

  // occupancy
  wire [                             64*COUNT_W-1:0] occ_queue_len;
  wire [                             64*COUNT_W-1:0] occ_queue_elig;
  wire [                              8*COUNT_W-1:0] occ_port_len;
  wire [64*`SBM_WINDOW_PACKETS*`SBM_PKT_CELLS_W-1:0] occ_window_cells;
  wire [          64*`SBM_WINDOW_PACKETS*CELL_W-1:0] occ_window_first;
  wire [                 64*`SBM_WINDOW_COUNT_W-1:0] occ_window_count;
  wire [                         `SBM_SURPLUS_W+1:0] occ_report_credit;
  wire [                                        3:0] occ_credit_valid;
  wire [                                       23:0] occ_credit_queue;
  wire [                       4*`SBM_SURPLUS_W-1:0] occ_credit_cells;
  wire [                          64*`SBM_SEQ_W-1:0] occ_commit_seq;
  wire [                                COUNT_W-1:0] occ_resv_total;
  wire [                             64*COUNT_W-1:0] occ_resv_own;
  wire [                                        7:0] occ_start_grant;
  wire [                                        7:0] occ_start_empty;
  wire [                                        7:0] occ_start_valid;
  wire [                                       47:0] occ_start_queue;
  wire [                                       55:0] occ_start_cells;
  wire [                                        7:0] occ_start_window;

  // free cells and tree
  wire [                                        7:0] tr_alloc_count;
  wire [                                       23:0] tr_alloc_queue;
  wire [                                        7:0] fc_alloc_grant;
  wire [                                        7:0] fc_alloc_valid;
  wire [                               8*CELL_W-1:0] fc_alloc_cell;
  wire [                                        7:0] dq_free_valid;
  wire [                               8*FREE_W-1:0] dq_free_run;
  wire [                                        7:0] fc_dq_free_ready;
  wire                                               po_free_valid;
  wire [                                 FREE_W-1:0] po_free_run;
  wire                                               fc_po_free_ready;
  wire [                                COUNT_W-1:0] fc_free_cells;

  // link memory
  wire [                                        3:0] lm_append_ready;
  wire [                                        3:0] tr_append_valid;
  wire [                                        7:0] tr_append_count;
  wire [                               4*CELL_W-1:0] tr_append_cell0;
  wire [                               4*CELL_W-1:0] tr_append_cell1;
  wire [                                        3:0] tr_append_last;
  wire [                                       23:0] tr_append_queue;
  wire [                                       55:0] tr_append_length;
  wire [                                       63:0] lm_head_valid;
  wire [                                   64*7-1:0] lm_head_cells;
  wire [                              64*CELL_W-1:0] lm_head_first_cell;
  wire [                                  64*14-1:0] lm_head_length;
  wire [                                   64*2-1:0] lm_head_first_count;
  wire [                              64*CELL_W-1:0] lm_head_second_cell;
  wire [                              64*CELL_W-1:0] lm_head_last_cell;
  wire [                                   64*2-1:0] lm_head_last_count;
  wire [                                        7:0] dq_start_req;
  wire [                                       23:0] dq_start_class;
  wire [                                        7:0] dq_read_valid;
  wire [                               8*CELL_W-1:0] dq_read_addr;
  wire [                                        7:0] lm_read_ready;
  wire [                                        7:0] lm_read_valid;
  wire [                                8*RUN_W-1:0] lm_read_data;

  // push-out engine and its walks
  wire [                                       63:0] po_queue_busy;
  wire [                                        3:0] po_walk_valid;
  wire [                                        3:0] lm_walk_ready;
  wire [                                       23:0] po_walk_queue;
  wire [                         4*`SBM_NAMED_W-1:0] po_walk_named;
  wire [                        4*`SBM_BEYOND_W-1:0] po_walk_beyond;
  wire [                               4*CELL_W-1:0] po_walk_first;
  wire [                           4*`SBM_SEQ_W-1:0] po_walk_seq;
  wire [                                        3:0] lm_walk_done;
  wire [                                        3:0] lm_evict_run_valid;
  wire [                                        3:0] po_evict_run_ready;
  wire [                               4*FREE_W-1:0] lm_evict_run;
  wire [                                        3:0] lm_evict_packet_valid;
  wire [                               4*CELL_W-1:0] lm_evict_packet_cell;
  wire [                                       27:0] lm_evict_packet_cells;
  wire [                                        3:0] po_report_valid;
  wire [                                       23:0] po_report_queue;
  wire [                                        3:0] po_report_beyond;
  wire [                       4*`SBM_COVERED_W-1:0] po_report_covered;
  wire [                       4*`SBM_SURPLUS_W-1:0] po_report_surplus;

  // stream handshakes of the units, outside the reset gate
  wire [                                        3:0] adm_desc_ready;
  wire [                                        7:0] dq_deq_ready;
  wire [                                        3:0] adm_verdict_valid;
  wire [                                       11:0] adm_verdict_victim_port;
  wire [                                       11:0] adm_verdict_victim_class;
  wire [                                        3:0] tr_wr_valid;
  wire [                                        3:0] wr_ready;
  wire [                                        7:0] dq_deq_valid;
  wire [                                        7:0] deq_ready;
  wire [                                        7:0] dq_deq_start;
  wire [                                        3:0] po_evict_valid;

  // control
  wire [                          8*`SBM_RESV_W-1:0] csr_resv;
  wire [                         8*`SBM_ALPHA_W-1:0] csr_alpha;
  wire [                                        7:0] stats_read_addr;
  wire [                                       31:0] stats_read_data;

  // The valids and readies of the units are registers and keep their value through the cycle
  // that ends at the first reset edge. They are gated with rst_n, so that no transfer or event
  // shows at the ports, and no handshake completes, in a cycle that ends in a reset.
  assign s_desc_ready           = adm_desc_ready & {4{rst_n}};
  assign s_deq_ready            = dq_deq_ready & {8{rst_n}};
  assign m_verdict_valid        = adm_verdict_valid & {4{rst_n}};
  assign m_verdict_victim_port  = adm_verdict_victim_port & {12{rst_n}};
  assign m_verdict_victim_class = adm_verdict_victim_class & {12{rst_n}};
  assign m_wr_valid             = tr_wr_valid & {4{rst_n}};
  assign wr_ready               = m_wr_ready & {4{rst_n}};
  assign m_deq_valid            = dq_deq_valid & {8{rst_n}};
  assign deq_ready              = m_deq_ready & {8{rst_n}};
  assign m_deq_start            = dq_deq_start & {8{rst_n}};
  assign m_evict_valid          = po_evict_valid & {4{rst_n}};

  sbm_admit #(
      .NUM_CELLS   (NUM_CELLS),
      .PUSHOUT     (PUSHOUT),
      .READ_LATENCY(READ_LATENCY)
  ) admit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .s_desc_valid          (s_desc_valid),
      .s_desc_ready          (adm_desc_ready),
      .s_desc_port           (s_desc_port),
      .s_desc_class          (s_desc_class),
      .s_desc_length         (s_desc_length),
      .m_verdict_valid       (adm_verdict_valid),
      .m_verdict_code        (m_verdict_code),
      .m_verdict_victim_port (adm_verdict_victim_port),
      .m_verdict_victim_class(adm_verdict_victim_class),
      .occ_queue_len         (occ_queue_len),
      .occ_queue_elig        (occ_queue_elig),
      .occ_port_len          (occ_port_len),
      .occ_window_cells      (occ_window_cells),
      .occ_window_first      (occ_window_first),
      .occ_window_count      (occ_window_count),
      .occ_commit_seq        (occ_commit_seq),
      .occ_start_valid       (occ_start_valid),
      .occ_start_queue       (occ_start_queue),
      .occ_start_cells       (occ_start_cells),
      .occ_start_window      (occ_start_window),
      .occ_resv_total        (occ_resv_total),
      .occ_resv_own          (occ_resv_own),
      .csr_resv              (csr_resv),
      .csr_alpha             (csr_alpha),
      .m_deq_valid           (m_deq_valid),
      .m_deq_ready           (deq_ready),
      .m_deq_empty           (m_deq_empty),
      .po_report_valid       (po_report_valid),
      .po_report_beyond      (po_report_beyond),
      .occ_report_credit     (occ_report_credit),
      .po_report_surplus     (po_report_surplus),
      .tree_afull            (tree_afull),
      .po_claim_afull        (po_claim_afull),
      .dec_free              (dec_free),
      .dec_queue_len         (dec_queue_len),
      .dec_queue_elig        (dec_queue_elig),
      .dec_port_len          (dec_port_len),
      .dec_window_pops       (dec_window_pops),
      .dec_region_open       (dec_region_open),
      .dec_region_cells      (dec_region_cells),
      // verilator lint_off PINCONNECTEMPTY
      // decisions are observed only by the decision-path testbenches
      .dec_claim_valid       (),
      .dec_claim_port        (),
      .dec_claim_taken       (),
      // verilator lint_on PINCONNECTEMPTY
      .adm_valid             (adm_valid),
      .adm_queue             (adm_queue),
      .adm_cells             (adm_cells),
      .adm_length            (adm_length),
      .adm_claim_valid       (adm_claim_valid),
      .adm_claim_port        (adm_claim_port),
      .adm_claim_named       (adm_claim_named),
      .adm_claim_beyond      (adm_claim_beyond),
      .adm_claim_first       (adm_claim_first),
      .adm_claim_seq         (adm_claim_seq),
      .adm_free_count        (adm_free_count),
      .adm_stat_valid        (adm_stat_valid),
      .adm_stat_queue        (adm_stat_queue),
      .adm_stat_code         (adm_stat_code)
  );

  sbm_occupancy #(
      .NUM_CELLS(NUM_CELLS),
      .PUSHOUT  (PUSHOUT)
  ) occupancy (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_queue_len    (dec_queue_len),
      .dec_queue_elig   (dec_queue_elig),
      .dec_port_len     (dec_port_len),
      .dec_window_pops  (dec_window_pops),
      .dec_region_open  (dec_region_open),
      .dec_region_cells (dec_region_cells),
      .tr_append_valid  (tr_append_valid),
      .tr_append_last   (tr_append_last),
      .tr_append_queue  (tr_append_queue),
      .tr_append_length (tr_append_length),
      .tr_append_cell0  (tr_append_cell0),
      .po_report_valid  (po_report_valid),
      .po_report_queue  (po_report_queue),
      .po_report_beyond (po_report_beyond),
      .po_report_covered(po_report_covered),
      .po_report_surplus(po_report_surplus),
      .occ_report_credit(occ_report_credit),
      .occ_credit_valid (occ_credit_valid),
      .occ_credit_queue (occ_credit_queue),
      .occ_credit_cells (occ_credit_cells),
      .lm_head_valid    (lm_head_valid),
      .lm_head_cells    (lm_head_cells),
      .dq_start_req     (dq_start_req),
      .dq_start_class   (dq_start_class),
      .occ_start_grant  (occ_start_grant),
      .occ_start_empty  (occ_start_empty),
      .occ_start_valid  (occ_start_valid),
      .occ_start_queue  (occ_start_queue),
      .occ_start_cells  (occ_start_cells),
      .occ_start_window (occ_start_window),
      .csr_resv         (csr_resv),
      .occ_queue_len    (occ_queue_len),
      .occ_queue_elig   (occ_queue_elig),
      .occ_port_len     (occ_port_len),
      .occ_window_cells (occ_window_cells),
      .occ_window_first (occ_window_first),
      .occ_window_count (occ_window_count),
      .occ_commit_seq   (occ_commit_seq),
      .occ_resv_total   (occ_resv_total),
      .occ_resv_own     (occ_resv_own),
      .m_queue_nonempty (m_queue_nonempty)
  );

  sbm_free_cells #(
      .NUM_CELLS(NUM_CELLS)
  ) free_cells (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .tr_alloc_count  (tr_alloc_count),
      .tr_alloc_queue  (tr_alloc_queue),
      .fc_alloc_grant  (fc_alloc_grant),
      .fc_alloc_valid  (fc_alloc_valid),
      .fc_alloc_cell   (fc_alloc_cell),
      .dq_free_valid   (dq_free_valid),
      .dq_free_run     (dq_free_run),
      .fc_dq_free_ready(fc_dq_free_ready),
      .po_free_valid   (po_free_valid),
      .po_free_run     (po_free_run),
      .fc_po_free_ready(fc_po_free_ready),
      .fc_free_cells   (fc_free_cells)
  );

  sbm_addr_tree #(
      .NUM_CELLS(NUM_CELLS)
  ) addr_tree (
      .clk             (clk),
      .rst_n           (rst_n),
      .adm_valid       (adm_valid),
      .adm_queue       (adm_queue),
      .adm_cells       (adm_cells),
      .adm_length      (adm_length),
      .tree_afull      (tree_afull),
      .tr_alloc_count  (tr_alloc_count),
      .tr_alloc_queue  (tr_alloc_queue),
      .fc_alloc_grant  (fc_alloc_grant),
      .fc_alloc_valid  (fc_alloc_valid),
      .fc_alloc_cell   (fc_alloc_cell),
      .m_wr_valid      (tr_wr_valid),
      .m_wr_ready      (wr_ready),
      .m_wr_count      (m_wr_count),
      .m_wr_cell0      (m_wr_cell0),
      .m_wr_cell1      (m_wr_cell1),
      .m_wr_last       (m_wr_last),
      .lm_append_ready (lm_append_ready),
      .tr_append_valid (tr_append_valid),
      .tr_append_count (tr_append_count),
      .tr_append_cell0 (tr_append_cell0),
      .tr_append_cell1 (tr_append_cell1),
      .tr_append_last  (tr_append_last),
      .tr_append_queue (tr_append_queue),
      .tr_append_length(tr_append_length)
  );

  sbm_link_mem #(
      .NUM_CELLS(NUM_CELLS)
  ) link_mem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lm_append_ready      (lm_append_ready),
      .tr_append_valid      (tr_append_valid),
      .tr_append_count      (tr_append_count),
      .tr_append_cell0      (tr_append_cell0),
      .tr_append_cell1      (tr_append_cell1),
      .tr_append_last       (tr_append_last),
      .tr_append_queue      (tr_append_queue),
      .tr_append_length     (tr_append_length),
      .lm_head_valid        (lm_head_valid),
      .lm_head_cells        (lm_head_cells),
      .lm_head_first_cell   (lm_head_first_cell),
      .lm_head_length       (lm_head_length),
      .lm_head_first_count  (lm_head_first_count),
      .lm_head_second_cell  (lm_head_second_cell),
      .lm_head_last_cell    (lm_head_last_cell),
      .lm_head_last_count   (lm_head_last_count),
      .occ_start_valid      (occ_start_valid),
      .occ_start_queue      (occ_start_queue),
      .po_queue_busy        (po_queue_busy),
      .dq_read_valid        (dq_read_valid),
      .dq_read_addr         (dq_read_addr),
      .lm_read_ready        (lm_read_ready),
      .lm_read_valid        (lm_read_valid),
      .lm_read_data         (lm_read_data),
      .po_walk_valid        (po_walk_valid),
      .lm_walk_ready        (lm_walk_ready),
      .po_walk_queue        (po_walk_queue),
      .po_walk_named        (po_walk_named),
      .po_walk_beyond       (po_walk_beyond),
      .po_walk_first        (po_walk_first),
      .po_walk_seq          (po_walk_seq),
      .occ_commit_seq       (occ_commit_seq),
      .lm_walk_done         (lm_walk_done),
      .lm_evict_run_valid   (lm_evict_run_valid),
      .po_evict_run_ready   (po_evict_run_ready),
      .lm_evict_run         (lm_evict_run),
      .lm_evict_packet_valid(lm_evict_packet_valid),
      .lm_evict_packet_cell (lm_evict_packet_cell),
      .lm_evict_packet_cells(lm_evict_packet_cells)
  );

  sbm_dequeue #(
      .NUM_CELLS   (NUM_CELLS),
      .READ_LATENCY(READ_LATENCY)
  ) dequeue (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .s_deq_valid        (s_deq_valid),
      .s_deq_ready        (dq_deq_ready),
      .s_deq_class        (s_deq_class),
      .m_deq_valid        (dq_deq_valid),
      .m_deq_ready        (deq_ready),
      .m_deq_cell         (m_deq_cell),
      .m_deq_first        (m_deq_first),
      .m_deq_last         (m_deq_last),
      .m_deq_length       (m_deq_length),
      .m_deq_empty        (m_deq_empty),
      .m_deq_start        (dq_deq_start),
      .dq_start_req       (dq_start_req),
      .dq_start_class     (dq_start_class),
      .occ_start_grant    (occ_start_grant),
      .occ_start_empty    (occ_start_empty),
      .lm_head_first_cell (lm_head_first_cell),
      .lm_head_length     (lm_head_length),
      .lm_head_first_count(lm_head_first_count),
      .lm_head_second_cell(lm_head_second_cell),
      .lm_head_last_cell  (lm_head_last_cell),
      .lm_head_last_count (lm_head_last_count),
      .dq_read_valid      (dq_read_valid),
      .dq_read_addr       (dq_read_addr),
      .lm_read_ready      (lm_read_ready),
      .lm_read_valid      (lm_read_valid),
      .lm_read_data       (lm_read_data),
      .dq_free_valid      (dq_free_valid),
      .dq_free_run        (dq_free_run),
      .fc_dq_free_ready   (fc_dq_free_ready)
  );

  // build selection
  generate
    if (PUSHOUT != 0) begin : gen_pushout
      sbm_pushout #(
          .NUM_CELLS(NUM_CELLS)
      ) pushout (
          .clk                  (clk),
          .rst_n                (rst_n),
          .adm_claim_valid      (adm_claim_valid),
          .adm_claim_port       (adm_claim_port),
          .adm_claim_named      (adm_claim_named),
          .adm_claim_beyond     (adm_claim_beyond),
          .adm_claim_first      (adm_claim_first),
          .adm_claim_seq        (adm_claim_seq),
          .po_claim_afull       (po_claim_afull),
          .occ_credit_valid     (occ_credit_valid),
          .occ_credit_queue     (occ_credit_queue),
          .occ_credit_cells     (occ_credit_cells),
          .po_queue_busy        (po_queue_busy),
          .po_walk_valid        (po_walk_valid),
          .lm_walk_ready        (lm_walk_ready),
          .po_walk_queue        (po_walk_queue),
          .po_walk_named        (po_walk_named),
          .po_walk_beyond       (po_walk_beyond),
          .po_walk_first        (po_walk_first),
          .po_walk_seq          (po_walk_seq),
          .lm_walk_done         (lm_walk_done),
          .lm_evict_run_valid   (lm_evict_run_valid),
          .po_evict_run_ready   (po_evict_run_ready),
          .lm_evict_run         (lm_evict_run),
          .lm_evict_packet_valid(lm_evict_packet_valid),
          .lm_evict_packet_cell (lm_evict_packet_cell),
          .lm_evict_packet_cells(lm_evict_packet_cells),
          .m_evict_valid        (po_evict_valid),
          .m_evict_queue        (m_evict_queue),
          .m_evict_cell         (m_evict_cell),
          .m_evict_cells        (m_evict_cells),
          .po_report_valid      (po_report_valid),
          .po_report_queue      (po_report_queue),
          .po_report_beyond     (po_report_beyond),
          .po_report_covered    (po_report_covered),
          .po_report_surplus    (po_report_surplus),
          .po_free_valid        (po_free_valid),
          .po_free_run          (po_free_run),
          .fc_po_free_ready     (fc_po_free_ready)
      );
    end else begin : gen_no_pushout
      // drop-tail build: no claims are ever made, so nothing is evicted
      assign po_claim_afull     = 1'b0;
      assign po_queue_busy      = 64'd0;
      assign po_walk_valid      = 4'd0;
      assign po_walk_queue      = 24'd0;
      assign po_walk_named      = {4 * `SBM_NAMED_W{1'b0}};
      assign po_walk_beyond     = {4 * `SBM_BEYOND_W{1'b0}};
      assign po_walk_first      = {4 * CELL_W{1'b0}};
      assign po_walk_seq        = {4 * `SBM_SEQ_W{1'b0}};
      assign po_evict_run_ready = 4'hf;
      assign po_evict_valid     = 4'd0;
      assign m_evict_queue      = 24'd0;
      assign m_evict_cell       = {4 * CELL_W{1'b0}};
      assign m_evict_cells      = 28'd0;
      assign po_report_valid    = 4'd0;
      assign po_report_queue    = 24'd0;
      assign po_report_beyond   = 4'd0;
      assign po_report_covered  = {4 * `SBM_COVERED_W{1'b0}};
      assign po_report_surplus  = {4 * `SBM_SURPLUS_W{1'b0}};
      assign po_free_valid      = 1'b0;
      assign po_free_run        = {FREE_W{1'b0}};

      // claim and walk signals have no reader in this build
      wire unused_pushout_inputs = ^{adm_claim_valid,
                                     adm_claim_port,
                                     adm_claim_named,
                                     adm_claim_beyond,
                                     adm_claim_first,
                                     adm_claim_seq,
                                     fc_po_free_ready,
                                     lm_walk_ready,
                                     lm_walk_done,
                                     lm_evict_run_valid,
                                     lm_evict_run,
                                     lm_evict_packet_valid,
                                     lm_evict_packet_cell,
                                     lm_evict_packet_cells,
                                     occ_credit_valid,
                                     occ_credit_queue,
                                     occ_credit_cells};
    end
  endgenerate

  sbm_csr #(
      .NUM_CELLS   (NUM_CELLS),
      .PUSHOUT     (PUSHOUT),
      .READ_LATENCY(READ_LATENCY)
  ) csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_pready   (s_apb_pready),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq),
      .init_done      (init_done),
      .adm_free_count (adm_free_count),
      .occ_port_len   (occ_port_len),
      .occ_queue_len  (occ_queue_len),
      .adm_stat_valid (adm_stat_valid),
      .adm_stat_queue (adm_stat_queue),
      .adm_stat_code  (adm_stat_code),
      .csr_resv       (csr_resv),
      .csr_alpha      (csr_alpha),
      .stats_read_addr(stats_read_addr),
      .stats_read_data(stats_read_data)
  );

  sbm_stats #(
      .NUM_CELLS(NUM_CELLS)
  ) stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .adm_stat_valid (adm_stat_valid),
      .adm_stat_queue (adm_stat_queue),
      .adm_stat_code  (adm_stat_code),
      .m_evict_valid  (m_evict_valid),
      .m_evict_queue  (m_evict_queue),
      .stats_read_addr(stats_read_addr),
      .stats_read_data(stats_read_data)
  );

endmodule
