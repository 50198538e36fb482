module tb_admit_sva;

  localparam int NUM_CELLS = 256;
  localparam int NW = $clog2(NUM_CELLS) + 1;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n;
  logic init_done;

  always #1 clk = ~clk;

  logic [3:0] s_desc_valid;
  logic [3:0] s_desc_ready;
  logic [11:0] s_desc_port;
  logic [11:0] s_desc_class;
  logic [55:0] s_desc_length;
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
  logic [8*17-1:0] csr_resv;
  logic [8*4-1:0] csr_alpha;
  logic [3:0] po_report_valid;
  logic [23:0] po_report_queue;
  logic [27:0] po_report_cells;
  logic [4:0] fc_credit_dequeue;
  logic [4:0] fc_credit_evict;
  logic tree_afull;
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
  logic [3:0] lm_commit_valid;
  logic [23:0] lm_commit_queue;
  logic [27:0] lm_commit_cells;
  logic [63:0] lm_head_valid;
  logic [64*7-1:0] lm_head_cells;
  logic [7:0] dq_start_req;
  logic [23:0] dq_start_class;
  logic [63:0] m_queue_nonempty;

  sbm_admit #(
      .NUM_CELLS(NUM_CELLS),
      .PUSHOUT  (1)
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

  // cells the environment may hand back
  int dequeue_out;
  int evict_out;
  int claims_seen = 0;
  int reports_seen = 0;
  int surplus_seen = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dequeue_out <= 0;
      evict_out   <= 0;
    end else begin
      int started;
      started = 0;
      for (int port = 0; port < 8; port++)
      if (occ_start_valid[port]) started += occ_start_cells[port*7+:7];
      dequeue_out <= dequeue_out + started - fc_credit_dequeue;
      evict_out   <= evict_out + (po_report_valid[0] ? po_report_cells[6:0] : 0) - fc_credit_evict;
      if (adm_claim_valid != '0) claims_seen <= claims_seen + 1;
      if (po_report_valid[0]) reports_seen <= reports_seen + 1;
      if (adm_surplus_valid[0]) surplus_seen <= surplus_seen + 1;
    end
  end

  function automatic int queue_len(int queue);
    return occ_queue_len[queue*NW+:NW];
  endfunction

  function automatic int queue_elig(int queue);
    return occ_queue_elig[queue*NW+:NW];
  endfunction

  // one cycle of legal random stimulus, from registered state only
  task automatic drive();
    int report_queue;
    int limit;
    logic [63:0] used;

    for (int pipe = 0; pipe < 4; pipe++) begin
      int length;
      case ($urandom_range(
          19
      ))
        0: length = 0;
        1: length = 9217 + $urandom_range(100);
        2, 3: length = 1 + $urandom_range(9215);
        default: length = 1 + $urandom_range(1500);
      endcase
      s_desc_valid[pipe] = ($urandom_range(2) != 0);
      s_desc_port[pipe*3+:3] = 3'($urandom_range(3));
      s_desc_class[pipe*3+:3] = 3'($urandom);
      s_desc_length[pipe*14+:14] = 14'(length);
    end
    tree_afull = ($urandom_range(15) == 0);

    // an eviction report on a queue with claims
    po_report_valid = '0;
    po_report_queue = '0;
    po_report_cells = '0;
    report_queue = -1;
    if (adm_claim_pending != '0 && $urandom_range(3) == 0) begin
      int first;
      first = $urandom_range(63);
      for (int step = 0; step < 64 && report_queue < 0; step++)
      if (adm_claim_pending[(first+step)%64]) report_queue = (first + step) % 64;
      limit = u_admit.claim_reg[report_queue*NW+:NW] + queue_elig(report_queue);
      if (limit > 72) limit = 72;
      po_report_valid[0]   = 1'b1;
      po_report_queue[5:0] = 6'(report_queue);
      po_report_cells[6:0] = 7'(1 + $urandom_range(limit - 1));
    end

    // starts, none on the reported queue
    lm_head_valid = {$urandom, $urandom};
    for (int queue = 0; queue < 64; queue++) lm_head_cells[queue*7+:7] = 7'(1 + $urandom_range(7));
    for (int port = 0; port < 8; port++) begin
      dq_start_class[port*3+:3] = 3'($urandom);
      dq_start_req[port] = ($urandom_range(3) == 0) &&
          !(report_queue == port * 8 + dq_start_class[port*3+:3]);
    end

    // commits of admitted cells, one lane a queue
    used = '0;
    for (int lane = 0; lane < 4; lane++) begin
      int queue;
      int waiting;
      queue = $urandom_range(31);
      waiting = queue_len(queue) - queue_elig(queue);
      lm_commit_valid[lane] = 1'b0;
      lm_commit_queue[lane*6+:6] = 6'(queue);
      lm_commit_cells[lane*7+:7] = '0;
      if (!used[queue] && waiting > 0 && $urandom_range(1)) begin
        lm_commit_valid[lane] = 1'b1;
        lm_commit_cells[lane*7+:7] = 7'(1 + $urandom_range((waiting > 72 ? 72 : waiting) - 1));
        used[queue] = 1'b1;
      end
    end

    // frees, one run a cycle
    fc_credit_dequeue = '0;
    fc_credit_evict   = '0;
    if ($urandom_range(1) && dequeue_out > 0)
      fc_credit_dequeue = 5'(1 + $urandom_range((dequeue_out > 4 ? 4 : dequeue_out) - 1));
    else if (evict_out > 0)
      fc_credit_evict = 5'(1 + $urandom_range((evict_out > 4 ? 4 : evict_out) - 1));
  endtask

  initial begin
    rst_n = 1'b0;
    init_done = 1'b0;
    s_desc_valid = '0;
    {s_desc_port, s_desc_class, s_desc_length} = '0;
    {po_report_valid, po_report_queue, po_report_cells} = '0;
    {fc_credit_dequeue, fc_credit_evict, tree_afull} = '0;
    {lm_commit_valid, lm_commit_queue, lm_commit_cells} = '0;
    {lm_head_valid, lm_head_cells, dq_start_req, dq_start_class} = '0;
    for (int class_index = 0; class_index < 8; class_index++) begin
      csr_resv[class_index*17+:17] = 17'($urandom_range(3) == 0 ? 0 : $urandom_range(12));
      csr_alpha[class_index*4+:4]  = 4'($urandom_range(4) - 2);
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);
    init_done <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    s_desc_valid = '0;

    // the run must have reached claims, reports and surplus
    if (claims_seen < 50 || reports_seen < 50 || surplus_seen < 5)
      $error(
          "admission stimulus too weak: %0d claims, %0d reports, %0d surplus",
          claims_seen,
          reports_seen,
          surplus_seen
      );
    else
      $display(
          "admission: %0d claims, %0d reports, %0d surplus", claims_seen, reports_seen, surplus_seen
      );
    $finish;
  end

endmodule
