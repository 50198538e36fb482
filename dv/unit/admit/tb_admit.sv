`include "sbm_defs.vh"

module tb_admit;

  localparam int NUM_CELLS = 1024;
  localparam int CW = $clog2(NUM_CELLS);
  localparam int NW = CW + 1;
  localparam int READ_LATENCY = 4;
  localparam int RING = 4096;

  localparam int ADMIT = `SBM_VERDICT_ADMIT;
  localparam int PUSHOUT = `SBM_VERDICT_ADMIT_PUSHOUT;
  localparam int DROP_POLICY = `SBM_VERDICT_DROP_POLICY;
  localparam int DROP_THRESHOLD = `SBM_VERDICT_DROP_THRESHOLD;
  localparam int MALFORMED = `SBM_VERDICT_DROP_MALFORMED;
  localparam int NONE = -1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;

  always #5 clk = ~clk;

  // stimulus, shared by both builds
  logic [3:0] desc_valid = '0;
  logic [11:0] desc_port = '0;
  logic [11:0] desc_class = '0;
  logic [55:0] desc_length = '0;
  logic [3:0] append_valid = '0;
  logic [3:0] append_last = '0;
  logic [23:0] append_queue = '0;
  logic [55:0] append_length = '0;
  logic [4*CW-1:0] append_cell0 = '0;
  logic [3:0] report_valid = '0;
  logic [23:0] report_queue = '0;
  logic [3:0] report_beyond = '0;
  logic [27:0] report_covered = '0;
  logic [27:0] report_surplus = '0;
  logic [63:0] head_valid = '0;
  logic [64*7-1:0] head_cells = '0;
  logic [7:0] start_req = '0;
  logic [23:0] start_class = '0;
  logic [7:0] deq_valid = '0;
  logic [7:0] deq_ready = '0;
  logic [7:0] deq_empty = '0;
  logic [8*17-1:0] csr_resv = '0;
  logic [8*4-1:0] csr_alpha = '0;
  logic tree_afull = 1'b0;
  logic claim_afull = 1'b0;

  // the threshold build sees commits and starts only in the directed tests
  logic dt_live = 1'b1;
  wire [3:0] dt_append_valid = append_valid & {4{dt_live}};
  wire [7:0] dt_start_req = start_req & {8{dt_live}};
  wire [7:0] dt_deq_valid = deq_valid & {8{dt_live}};

  // push-out build
  wire [3:0] desc_ready;
  wire [3:0] verdict_valid;
  wire [11:0] verdict_code;
  wire [11:0] verdict_port;
  wire [11:0] verdict_class;
  wire [3:0] adm_valid;
  wire [23:0] adm_queue;
  wire [27:0] adm_cells;
  wire [55:0] adm_length;
  wire [3:0] claim_valid;
  wire [11:0] claim_port;
  wire [4*8*5-1:0] claim_named;
  wire [4*8*7-1:0] claim_beyond;
  wire [4*8*CW-1:0] claim_first;
  wire [4*8*16-1:0] claim_seq;
  wire [NW-1:0] free_count;
  wire [3:0] stat_valid;
  wire [23:0] stat_queue;
  wire [11:0] stat_code;
  wire [7:0] start_grant;
  wire [7:0] start_empty;
  wire [63:0] queue_nonempty;

  wire [64*NW-1:0] queue_len;
  wire [64*NW-1:0] queue_elig;
  wire [8*NW-1:0] port_len;
  wire [64*16*7-1:0] window_cells;
  wire [64*16*CW-1:0] window_first;
  wire [64*5-1:0] window_count;
  wire [63:0] beyond_open = u_occupancy.beyond_open;
  wire [64*16-1:0] commit_seq;
  wire [8:0] report_credit;
  wire [3:0] carry_valid;
  wire [23:0] carry_queue;
  wire [27:0] carry_cells;
  wire [7:0] occ_start_valid;
  wire [47:0] occ_start_queue;
  wire [55:0] occ_start_cells;
  wire [7:0] occ_start_window;
  wire [NW-1:0] resv_total;
  wire [64*NW-1:0] resv_own;
  wire [NW-1:0] dec_free;
  wire [64*NW-1:0] dec_queue_len;
  wire [64*NW-1:0] dec_queue_elig;
  wire [8*NW-1:0] dec_port_len;
  wire [64*5-1:0] dec_window_pops;
  wire [63:0] dec_region_open;
  wire [64*9-1:0] dec_region_cells;
  wire [3:0] dec_claim_valid;
  wire [11:0] dec_claim_port;
  wire [4*8*8-1:0] dec_claim_taken;

  sbm_admit #(
      .NUM_CELLS   (NUM_CELLS),
      .PUSHOUT     (1),
      .READ_LATENCY(READ_LATENCY)
  ) u_admit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .s_desc_valid          (desc_valid),
      .s_desc_ready          (desc_ready),
      .s_desc_port           (desc_port),
      .s_desc_class          (desc_class),
      .s_desc_length         (desc_length),
      .m_verdict_valid       (verdict_valid),
      .m_verdict_code        (verdict_code),
      .m_verdict_victim_port (verdict_port),
      .m_verdict_victim_class(verdict_class),
      .occ_queue_len         (queue_len),
      .occ_queue_elig        (queue_elig),
      .occ_port_len          (port_len),
      .occ_window_cells      (window_cells),
      .occ_window_first      (window_first),
      .occ_window_count      (window_count),
      .occ_commit_seq        (commit_seq),
      .occ_start_valid       (occ_start_valid),
      .occ_start_queue       (occ_start_queue),
      .occ_start_cells       (occ_start_cells),
      .occ_start_window      (occ_start_window),
      .occ_resv_total        (resv_total),
      .occ_resv_own          (resv_own),
      .csr_resv              (csr_resv),
      .csr_alpha             (csr_alpha),
      .m_deq_valid           (deq_valid),
      .m_deq_ready           (deq_ready),
      .m_deq_empty           (deq_empty),
      .po_report_valid       (report_valid),
      .po_report_beyond      (report_beyond),
      .po_report_surplus     (report_surplus),
      .occ_report_credit     (report_credit),
      .tree_afull            (tree_afull),
      .po_claim_afull        (claim_afull),
      .dec_free              (dec_free),
      .dec_queue_len         (dec_queue_len),
      .dec_queue_elig        (dec_queue_elig),
      .dec_port_len          (dec_port_len),
      .dec_window_pops       (dec_window_pops),
      .dec_region_open       (dec_region_open),
      .dec_region_cells      (dec_region_cells),
      .dec_claim_valid       (dec_claim_valid),
      .dec_claim_port        (dec_claim_port),
      .dec_claim_taken       (dec_claim_taken),
      .adm_valid             (adm_valid),
      .adm_queue             (adm_queue),
      .adm_cells             (adm_cells),
      .adm_length            (adm_length),
      .adm_claim_valid       (claim_valid),
      .adm_claim_port        (claim_port),
      .adm_claim_named       (claim_named),
      .adm_claim_beyond      (claim_beyond),
      .adm_claim_first       (claim_first),
      .adm_claim_seq         (claim_seq),
      .adm_free_count        (free_count),
      .adm_stat_valid        (stat_valid),
      .adm_stat_queue        (stat_queue),
      .adm_stat_code         (stat_code)
  );

  sbm_occupancy #(
      .NUM_CELLS(NUM_CELLS),
      .PUSHOUT  (1)
  ) u_occupancy (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_queue_len    (dec_queue_len),
      .dec_queue_elig   (dec_queue_elig),
      .dec_port_len     (dec_port_len),
      .dec_window_pops  (dec_window_pops),
      .dec_region_open  (dec_region_open),
      .dec_region_cells (dec_region_cells),
      .tr_append_valid  (append_valid),
      .tr_append_last   (append_last),
      .tr_append_queue  (append_queue),
      .tr_append_length (append_length),
      .tr_append_cell0  (append_cell0),
      .po_report_valid  (report_valid),
      .po_report_queue  (report_queue),
      .po_report_beyond (report_beyond),
      .po_report_covered(report_covered),
      .po_report_surplus(report_surplus),
      .occ_report_credit(report_credit),
      .occ_credit_valid (carry_valid),
      .occ_credit_queue (carry_queue),
      .occ_credit_cells (carry_cells),
      .lm_head_valid    (head_valid),
      .lm_head_cells    (head_cells),
      .dq_start_req     (start_req),
      .dq_start_class   (start_class),
      .occ_start_grant  (start_grant),
      .occ_start_empty  (start_empty),
      .occ_start_valid  (occ_start_valid),
      .occ_start_queue  (occ_start_queue),
      .occ_start_cells  (occ_start_cells),
      .occ_start_window (occ_start_window),
      .csr_resv         (csr_resv),
      .occ_queue_len    (queue_len),
      .occ_queue_elig   (queue_elig),
      .occ_port_len     (port_len),
      .occ_window_cells (window_cells),
      .occ_window_first (window_first),
      .occ_window_count (window_count),
      .occ_commit_seq   (commit_seq),
      .occ_resv_total   (resv_total),
      .occ_resv_own     (resv_own),
      .m_queue_nonempty (queue_nonempty)
  );

  // threshold build, driven by the same stimulus
  wire [3:0] dt_desc_ready;
  wire [3:0] dt_verdict_valid;
  wire [11:0] dt_verdict_code;
  wire [11:0] dt_verdict_port;
  wire [11:0] dt_verdict_class;
  wire [3:0] dt_adm_valid;
  wire [23:0] dt_adm_queue;
  wire [27:0] dt_adm_cells;
  wire [55:0] dt_adm_length;
  wire [3:0] dt_claim_valid;
  wire [11:0] dt_claim_port;
  wire [4*8*5-1:0] dt_claim_named;
  wire [4*8*7-1:0] dt_claim_beyond;
  wire [4*8*CW-1:0] dt_claim_first;
  wire [4*8*16-1:0] dt_claim_seq;
  wire [NW-1:0] dt_free_count;
  wire [3:0] dt_stat_valid;
  wire [23:0] dt_stat_queue;
  wire [11:0] dt_stat_code;
  wire [7:0] dt_start_grant;
  wire [7:0] dt_start_empty;
  wire [63:0] dt_queue_nonempty;
  wire [64*NW-1:0] dt_queue_len;
  wire [64*NW-1:0] dt_queue_elig;
  wire [8*NW-1:0] dt_port_len;
  wire [64*16*7-1:0] dt_window_cells;
  wire [64*16*CW-1:0] dt_window_first;
  wire [64*5-1:0] dt_window_count;
  wire [63:0] dt_beyond_open = u_dt_occupancy.beyond_open;
  wire [64*16-1:0] dt_commit_seq;
  wire [8:0] dt_report_credit;
  wire [3:0] dt_carry_valid;
  wire [23:0] dt_carry_queue;
  wire [27:0] dt_carry_cells;
  wire [7:0] dt_occ_start_valid;
  wire [47:0] dt_occ_start_queue;
  wire [55:0] dt_occ_start_cells;
  wire [7:0] dt_occ_start_window;
  wire [NW-1:0] dt_resv_total;
  wire [64*NW-1:0] dt_resv_own;
  wire [NW-1:0] dt_dec_free;
  wire [64*NW-1:0] dt_dec_queue_len;
  wire [64*NW-1:0] dt_dec_queue_elig;
  wire [8*NW-1:0] dt_dec_port_len;
  wire [64*5-1:0] dt_dec_window_pops;
  wire [63:0] dt_dec_region_open;
  wire [64*9-1:0] dt_dec_region_cells;
  wire [3:0] dt_dec_claim_valid;
  wire [11:0] dt_dec_claim_port;
  wire [4*8*8-1:0] dt_dec_claim_taken;

  sbm_admit #(
      .NUM_CELLS   (NUM_CELLS),
      .PUSHOUT     (0),
      .READ_LATENCY(READ_LATENCY)
  ) u_dt_admit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .s_desc_valid          (desc_valid),
      .s_desc_ready          (dt_desc_ready),
      .s_desc_port           (desc_port),
      .s_desc_class          (desc_class),
      .s_desc_length         (desc_length),
      .m_verdict_valid       (dt_verdict_valid),
      .m_verdict_code        (dt_verdict_code),
      .m_verdict_victim_port (dt_verdict_port),
      .m_verdict_victim_class(dt_verdict_class),
      .occ_queue_len         (dt_queue_len),
      .occ_queue_elig        (dt_queue_elig),
      .occ_port_len          (dt_port_len),
      .occ_window_cells      (dt_window_cells),
      .occ_window_first      (dt_window_first),
      .occ_window_count      (dt_window_count),
      .occ_commit_seq        (dt_commit_seq),
      .occ_start_valid       (dt_occ_start_valid),
      .occ_start_queue       (dt_occ_start_queue),
      .occ_start_cells       (dt_occ_start_cells),
      .occ_start_window      (dt_occ_start_window),
      .occ_resv_total        (dt_resv_total),
      .occ_resv_own          (dt_resv_own),
      .csr_resv              (csr_resv),
      .csr_alpha             (csr_alpha),
      .m_deq_valid           (dt_deq_valid),
      .m_deq_ready           (deq_ready),
      .m_deq_empty           (deq_empty),
      .po_report_valid       (4'd0),
      .po_report_beyond      (4'd0),
      .po_report_surplus     (28'd0),
      .occ_report_credit     (dt_report_credit),
      .tree_afull            (tree_afull),
      .po_claim_afull        (1'b0),
      .dec_free              (dt_dec_free),
      .dec_queue_len         (dt_dec_queue_len),
      .dec_queue_elig        (dt_dec_queue_elig),
      .dec_port_len          (dt_dec_port_len),
      .dec_window_pops       (dt_dec_window_pops),
      .dec_region_open       (dt_dec_region_open),
      .dec_region_cells      (dt_dec_region_cells),
      .dec_claim_valid       (dt_dec_claim_valid),
      .dec_claim_port        (dt_dec_claim_port),
      .dec_claim_taken       (dt_dec_claim_taken),
      .adm_valid             (dt_adm_valid),
      .adm_queue             (dt_adm_queue),
      .adm_cells             (dt_adm_cells),
      .adm_length            (dt_adm_length),
      .adm_claim_valid       (dt_claim_valid),
      .adm_claim_port        (dt_claim_port),
      .adm_claim_named       (dt_claim_named),
      .adm_claim_beyond      (dt_claim_beyond),
      .adm_claim_first       (dt_claim_first),
      .adm_claim_seq         (dt_claim_seq),
      .adm_free_count        (dt_free_count),
      .adm_stat_valid        (dt_stat_valid),
      .adm_stat_queue        (dt_stat_queue),
      .adm_stat_code         (dt_stat_code)
  );

  sbm_occupancy #(
      .NUM_CELLS(NUM_CELLS),
      .PUSHOUT  (0)
  ) u_dt_occupancy (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_queue_len    (dt_dec_queue_len),
      .dec_queue_elig   (dt_dec_queue_elig),
      .dec_port_len     (dt_dec_port_len),
      .dec_window_pops  (dt_dec_window_pops),
      .dec_region_open  (dt_dec_region_open),
      .dec_region_cells (dt_dec_region_cells),
      .tr_append_valid  (dt_append_valid),
      .tr_append_last   (append_last),
      .tr_append_queue  (append_queue),
      .tr_append_length (append_length),
      .tr_append_cell0  (append_cell0),
      .po_report_valid  (4'd0),
      .po_report_queue  (24'd0),
      .po_report_beyond (4'd0),
      .po_report_covered(28'd0),
      .po_report_surplus(28'd0),
      .occ_report_credit(dt_report_credit),
      .occ_credit_valid (dt_carry_valid),
      .occ_credit_queue (dt_carry_queue),
      .occ_credit_cells (dt_carry_cells),
      .lm_head_valid    (head_valid),
      .lm_head_cells    (head_cells),
      .dq_start_req     (dt_start_req),
      .dq_start_class   (start_class),
      .occ_start_grant  (dt_start_grant),
      .occ_start_empty  (dt_start_empty),
      .occ_start_valid  (dt_occ_start_valid),
      .occ_start_queue  (dt_occ_start_queue),
      .occ_start_cells  (dt_occ_start_cells),
      .occ_start_window (dt_occ_start_window),
      .csr_resv         (csr_resv),
      .occ_queue_len    (dt_queue_len),
      .occ_queue_elig   (dt_queue_elig),
      .occ_port_len     (dt_port_len),
      .occ_window_cells (dt_window_cells),
      .occ_window_first (dt_window_first),
      .occ_window_count (dt_window_count),
      .occ_commit_seq   (dt_commit_seq),
      .occ_resv_total   (dt_resv_total),
      .occ_resv_own     (dt_resv_own),
      .m_queue_nonempty (dt_queue_nonempty)
  );

  // cycle k is the clock period that ends at the k-th rising edge
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic int now();
    return cycle + 1;
  endfunction

  task automatic go(input int target);
    if (now() > target) $fatal(1, "cycle %0d already passed (now %0d)", target, now());
    while (now() < target) @(negedge clk);
  endtask

  // results
  int failed = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failed++;
      $error("FAIL cycle %0d: %s", now(), what);
      if (failed >= 40) begin
        $display("%0d passed, %0d failed", checks - failed, failed);
        $fatal(1, "stopped after %0d failed checks", failed);
      end
    end
  endtask

  task automatic expect_int(input int seen, input int expected, input string what);
    check(seen == expected, $sformatf("%s: saw %0d, expected %0d", what, seen, expected));
  endtask

  // verdicts, claim records and start answers, by the cycle they were seen
  int ring_code[RING][4];
  int ring_port[RING][4];
  int ring_class[RING][4];
  int ring_claim[RING][4];
  int ring_named[RING][4][8];
  int ring_beyond[RING][4][8];
  int ring_first[RING][4][8];
  int ring_seq[RING][4][8];
  int ring_dt_code[RING][4];
  int ring_start[RING][8];

  always @(posedge clk) begin
    automatic int slot = (cycle + 1) % RING;
    for (int i = 0; i < 4; i++) begin
      ring_code[slot][i] = verdict_valid[i] ? int'(verdict_code[i*3+:3]) : NONE;
      ring_port[slot][i] = int'(verdict_port[i*3+:3]);
      ring_class[slot][i] = int'(verdict_class[i*3+:3]);
      ring_dt_code[slot][i] = dt_verdict_valid[i] ? int'(dt_verdict_code[i*3+:3]) : NONE;
      ring_claim[slot][i] = claim_valid[i] ? int'(claim_port[i*3+:3]) : NONE;
      for (int c = 0; c < 8; c++) begin
        ring_named[slot][i][c] = int'(claim_named[(i*8+c)*5+:5]);
        ring_beyond[slot][i][c] = int'(claim_beyond[(i*8+c)*7+:7]);
        ring_first[slot][i][c] = int'(claim_first[(i*8+c)*CW+:CW]);
        ring_seq[slot][i][c] = int'(claim_seq[(i*8+c)*16+:16]);
      end
    end
    for (int p = 0; p < 8; p++)
    ring_start[slot][p] = start_grant[p] ? 1 : (start_empty[p] ? 0 : NONE);
  end

  // victim fields are zero outside push-out verdicts, reset included
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  always @(negedge clk) begin
    if (reset_seen) begin
      for (int i = 0; i < 4; i++) begin
        if (!(rst_n && verdict_valid[i] && verdict_code[i*3+:3] == 3'(PUSHOUT)))
          check(verdict_port[i*3+:3] === 3'd0 && verdict_class[i*3+:3] === 3'd0, $sformatf(
                "victim fields zero without a push-out, pipe %0d", i));
        if (!(rst_n && dt_verdict_valid[i] && dt_verdict_code[i*3+:3] == 3'(PUSHOUT)))
          check(dt_verdict_port[i*3+:3] === 3'd0 && dt_verdict_class[i*3+:3] === 3'd0, $sformatf(
                "threshold build victim fields zero without a push-out, pipe %0d", i));
      end
    end
  end

  // the threshold build keeps no windows
  always @(negedge clk) begin
    if (reset_seen && rst_n)
      check(dt_window_count === '0 && dt_beyond_open === '0 && dt_commit_seq === '0,
            "threshold build window outputs zero");
  end

  task automatic expect_verdict(input int t, input int pipe, input int code, input int port,
                                input int class_index);
    automatic int slot = (t + `SBM_VERDICT_LATENCY) % RING;
    go(t + `SBM_VERDICT_LATENCY + 1);
    expect_int(ring_code[slot][pipe], code, $sformatf("verdict code, arrival of %0d pipe %0d", t, pipe));
    expect_int(ring_port[slot][pipe], port, $sformatf("victim port, arrival of %0d pipe %0d", t, pipe));
    expect_int(ring_class[slot][pipe], class_index, $sformatf("victim class, arrival of %0d pipe %0d", t,
                                                             pipe));
  endtask

  task automatic expect_dt_verdict(input int t, input int pipe, input int code);
    go(t + `SBM_VERDICT_LATENCY + 1);
    expect_int(ring_dt_code[(t+`SBM_VERDICT_LATENCY)%RING][pipe], code, $sformatf(
               "threshold build verdict, arrival of %0d pipe %0d", t, pipe));
  endtask

  task automatic expect_claim(input int t, input int pipe, input int port, input int class_index,
                              input int named, input int beyond, input int first, input int seq);
    automatic int slot = (t + `SBM_VERDICT_LATENCY) % RING;
    go(t + `SBM_VERDICT_LATENCY + 1);
    expect_int(ring_claim[slot][pipe], port, $sformatf("claim port, arrival of %0d pipe %0d", t, pipe));
    expect_int(ring_named[slot][pipe][class_index], named, $sformatf("claim named count class %0d",
                                                                     class_index));
    expect_int(ring_beyond[slot][pipe][class_index], beyond, $sformatf("claim beyond cells class %0d",
                                                                       class_index));
    if (named > 0)
      expect_int(ring_first[slot][pipe][class_index], first, $sformatf(
                 "claim first cell class %0d", class_index));
    expect_int(ring_seq[slot][pipe][class_index], seq, $sformatf("claim sequence class %0d",
                                                                 class_index));
  endtask

  // observed state
  function automatic int free_cells();
    return int'(free_count);
  endfunction

  function automatic int qlen(input int queue);
    return int'(queue_len[queue*NW+:NW]);
  endfunction

  function automatic int qelig(input int queue);
    return int'(queue_elig[queue*NW+:NW]);
  endfunction

  function automatic int plen(input int port);
    return int'(port_len[port*NW+:NW]);
  endfunction

  function automatic int wcount(input int queue);
    return int'(window_count[queue*5+:5]);
  endfunction

  // claimed regions of every queue
  wire [64*NW-1:0] peek_beyond;
  wire [64*NW-1:0] peek_below;
  for (genvar q = 0; q < 64; q++) begin : g_peek
    assign peek_beyond[q*NW+:NW] = u_occupancy.g_windows.g_queue[q].beyond_reg;
    assign peek_below[q*NW+:NW] = u_occupancy.g_windows.g_queue[q].below_reg;
  end

  function automatic int beyond_cells(input int queue);
    return int'(peek_beyond[queue*NW+:NW]);
  endfunction

  function automatic int below_cells(input int queue);
    return int'(peek_below[queue*NW+:NW]);
  endfunction

  // link memory heads, kept by the testbench from the commits it drives
  int head_first[64][$];
  int head_size[64][$];
  int next_cell = 0;

  task automatic refresh_heads();
    for (int q = 0; q < 64; q++) begin
      head_valid[q] = head_size[q].size() > 0;
      head_cells[q*7+:7] = head_size[q].size() > 0 ? 7'(head_size[q][0]) : 7'd0;
    end
  endtask

  // stimulus helpers; each drives one cycle from the falling edge before it
  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    desc_valid = '0;
    append_valid = '0;
    report_valid = '0;
    start_req = '0;
    deq_valid = '0;
    deq_ready = '0;
    deq_empty = '0;
    csr_resv = '0;
    csr_alpha = '0;
    tree_afull = 1'b0;
    claim_afull = 1'b0;
    for (int q = 0; q < 64; q++) begin
      head_first[q].delete();
      head_size[q].delete();
    end
    refresh_heads();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    init_done = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  typedef struct {
    int valid;
    int port;
    int class_index;
    int length;
  } arrival_t;

  arrival_t arrivals[4];

  task automatic clear_arrivals();
    for (int i = 0; i < 4; i++) arrivals[i] = '{0, 0, 0, 0};
  endtask

  task automatic stage(input int pipe, input int port, input int class_index, input int cells);
    arrivals[pipe] = '{1, port, class_index, cells * 128};
  endtask

  // send the staged arrivals in cycle t
  task automatic send(input int t);
    go(t);
    check(desc_ready == 4'hF, "descriptor ready");
    for (int i = 0; i < 4; i++) begin
      desc_valid[i] = arrivals[i].valid != 0;
      desc_port[i*3+:3] = 3'(arrivals[i].port);
      desc_class[i*3+:3] = 3'(arrivals[i].class_index);
      desc_length[i*14+:14] = 14'(arrivals[i].length);
    end
    @(negedge clk);
    desc_valid = '0;
    clear_arrivals();
  endtask

  // commit a packet on lane 0 in cycle c, one beat
  task automatic commit(input int c, input int queue, input int cells, output int first);
    go(c);
    first = next_cell;
    next_cell = (next_cell + 1) % NUM_CELLS;
    append_valid[0] = 1'b1;
    append_last[0] = 1'b1;
    append_queue[0+:6] = 6'(queue);
    append_length[0+:14] = 14'(cells * 128);
    append_cell0[0+:CW] = CW'(first);
    head_first[queue].push_back(first);
    head_size[queue].push_back(cells);
    refresh_heads();
    @(negedge clk);
    append_valid = '0;
    append_last = '0;
  endtask

  // admit a packet from free cells and commit it; returns its first cell
  task automatic fill(input int queue, input int cells, output int first);
    automatic int t = now();
    stage(0, queue / 8, queue % 8, cells);
    send(t);
    expect_verdict(t, 0, ADMIT, 0, 0);
    commit(now(), queue, cells, first);
  endtask

  task automatic set_resv(input int class_index, input int cells);
    @(negedge clk);
    csr_resv[class_index*17+:17] = 17'(cells);
    // the held-back total settles within the reservation lag
    repeat (`SBM_RESV_LAG + 2) @(negedge clk);
  endtask

  // a start request held in cycle g only
  task automatic request(input int g, input int port, input int class_index);
    go(g);
    start_req[port] = 1'b1;
    start_class[port*3+:3] = 3'(class_index);
    @(negedge clk);
    start_req[port] = 1'b0;
  endtask

  task automatic expect_start(input int g, input int port, input int answer, input string what);
    go(g + 1);
    expect_int(ring_start[g%RING][port], answer, what);
  endtask

  task automatic report(input int e, input int lane, input int queue, input int beyond, input int covered,
                        input int surplus);
    go(e);
    report_valid[lane] = 1'b1;
    report_queue[lane*6+:6] = 6'(queue);
    report_beyond[lane] = beyond != 0;
    report_covered[lane*7+:7] = 7'(covered);
    report_surplus[lane*7+:7] = 7'(surplus);
    @(negedge clk);
    report_valid = '0;
  endtask

  // settle: no event in flight
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // arrival 0 evicts a 72-cell packet; arrivals 1 to 3 fit in its surplus
  task automatic test_surplus_reuse();
    int first[3];
    int t;
    $display("test: surplus reuse within one cycle");
    reset_all();
    fill(8, 64, first[0]);
    fill(8, 72, first[1]);
    fill(8, 72, first[2]);
    set_resv(7, 100);
    idle(2);
    // F = 816, U = 800, vis = 16
    expect_int(free_cells(), 1024 - 208, "free cells before");
    expect_int(int'(resv_total), 800, "held-back total");
    stage(0, 0, 0, 72);
    stage(1, 2, 0, 5);
    stage(2, 3, 0, 5);
    stage(3, 4, 0, 5);
    t = now();
    send(t);
    expect_verdict(t, 0, PUSHOUT, 1, 0);
    expect_verdict(t, 1, ADMIT, 0, 0);
    expect_verdict(t, 2, ADMIT, 0, 0);
    expect_verdict(t, 3, ADMIT, 0, 0);
    expect_claim(t, 0, 1, 0, 1, 0, first[2], 3);
    // the 16 surplus cells replace the 16 visible ones that arrival 0 took
    expect_int(free_cells(), 1024 - 208 - 15, "free cells after");
    expect_int(qlen(8), 136, "victim queue length");
    expect_int(qelig(8), 136, "victim eligible cells");
    expect_int(wcount(8), 2, "victim window entries");
    expect_int(plen(1), 136, "victim port length");
    expect_int(plen(0), 72, "arrival port length");
  endtask

  // four arrivals against equal port lengths; ties go to the lower port
  task automatic test_equal_ports();
    int first[3][5];
    int t;
    $display("test: four arrivals, equal port lengths");
    reset_all();
    for (int k = 0; k < 5; k++) begin
      fill(8, 8, first[0][k]);
      fill(16, 8, first[1][k]);
      fill(24, 8, first[2][k]);
    end
    set_resv(7, 125);
    idle(2);
    // F = 904, U = 1000, vis = 0
    for (int i = 0; i < 4; i++) stage(i, 0, 0, 8);
    t = now();
    send(t);
    expect_verdict(t, 0, PUSHOUT, 1, 0);
    expect_verdict(t, 1, PUSHOUT, 2, 0);
    expect_verdict(t, 2, PUSHOUT, 3, 0);
    // port 0 then holds 32 cells, level with ports 1 to 3, and its own classes offer nothing
    expect_verdict(t, 3, DROP_POLICY, 0, 0);
    expect_claim(t, 0, 1, 0, 1, 0, first[0][4], 5);
    expect_claim(t, 1, 2, 0, 1, 0, first[1][4], 5);
    expect_claim(t, 2, 3, 0, 1, 0, first[2][4], 5);
    expect_int(ring_claim[(t+4)%RING][3], NONE, "no claim for the drop");
    expect_int(plen(0), 24, "arrival port length");
    expect_int(free_cells(), 1024 - 120, "free cells unchanged");
  endtask

  // a one-packet queue met by a start and a claim
  task automatic one_packet_queue(output int first);
    reset_all();
    fill(40, 10, first);
    set_resv(7, 125);
    idle(2);
    // F = 1014, U = 1000, vis = 14 for classes 0 to 6
  endtask

  task automatic test_start_and_claim();
    int first;
    int t;
    $display("test: start and claim on a one-packet queue");

    // claim alone
    one_packet_queue(first);
    stage(0, 5, 6, 24);
    t = now();
    send(t);
    expect_verdict(t, 0, PUSHOUT, 5, 0);
    expect_claim(t, 0, 5, 0, 1, 0, first, 1);

    // start in the decision cycle wins
    one_packet_queue(first);
    stage(0, 5, 6, 24);
    t = now();
    send(t);
    request(t + 2, 5, 0);
    expect_start(t + 2, 5, 1, "start granted in the decision cycle");
    expect_verdict(t, 0, DROP_POLICY, 0, 0);
    expect_int(qlen(40), 0, "started queue length");

    // start one cycle before the decision
    one_packet_queue(first);
    stage(0, 5, 6, 24);
    t = now();
    send(t);
    request(t + 1, 5, 0);
    expect_start(t + 1, 5, 1, "start granted before the decision");
    expect_verdict(t, 0, DROP_POLICY, 0, 0);

    // claim in the decision cycle, start in the next: the queue is empty
    one_packet_queue(first);
    stage(0, 5, 6, 24);
    t = now();
    send(t);
    request(t + 3, 5, 0);
    expect_start(t + 3, 5, 0, "start after the claim answers empty");
    expect_verdict(t, 0, PUSHOUT, 5, 0);
    expect_int(int'(queue_nonempty[40]), 0, "claimed queue not flagged");
  endtask

  // a jumbo arrival against one-cell packets above a 10-cell head
  task automatic test_beyond_window();
    int first;
    int one_cell[18];
    int t;
    $display("test: beyond-window claim and its straddler");
    reset_all();
    fill(8, 10, first);
    for (int k = 0; k < 18; k++) fill(8, 1, one_cell[k]);
    set_resv(7, 125);
    idle(2);
    expect_int(wcount(8), 16, "window full");
    // F = 996, vis = 0, d = 26: sixteen named cells, ten beyond, two cells left below
    stage(0, 0, 0, 26);
    t = now();
    send(t);
    expect_verdict(t, 0, PUSHOUT, 1, 0);
    expect_claim(t, 0, 1, 0, 16, 10, one_cell[17], 19);
    expect_int(beyond_cells(8), 10, "beyond cells outstanding");
    expect_int(below_cells(8), 2, "cells below the region");
    expect_int(qelig(8), 2, "eligible cells left");
    expect_int(wcount(8), 0, "window drained");

    // the head lies across the region, so a start answers empty
    request(now(), 1, 0);
    expect_start(now() - 1, 1, 0, "head across the region does not start");

    // reports: two one-cell packets, then the straddler with its surplus
    t = now();
    report(t, 0, 8, 1, 1, 0);
    report(t + 1, 0, 8, 1, 1, 0);
    report(t + 2, 1, 8, 1, 8, 2);
    go(t + 3);
    expect_int(beyond_cells(8), 8, "reports count from two cycles later");
    expect_int(free_cells(), 996, "free cells before the surplus");
    expect_int(qelig(8), 2, "eligible cells before the surplus");
    go(t + 4);
    expect_int(beyond_cells(8), 0, "region closed");
    expect_int(qelig(8), 0, "straddler surplus off the eligible cells");
    expect_int(qlen(8), 0, "straddler surplus off the length");
    expect_int(plen(1), 0, "straddler surplus off the port length");
    expect_int(free_cells(), 998, "straddler surplus in the free count");
  endtask

  // starts requested while the straddler rule of occupancy holds
  int straddler_starts = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 8; p++)
      if (start_req[p] && u_occupancy.straddler_report[p*8+int'(start_class[p*3+:3])])
        straddler_starts++;
    end
  end

  task automatic show_heads(input int queue, input int first[$], input int cells[$]);
    head_first[queue] = first;
    head_size[queue]  = cells;
    refresh_heads();
  endtask

  // The claim of test_beyond_window, with a one-cell packet committed above the region and, when
  // under is set, another one under the straddler. The link memory shows the head past the
  // straddler from the cycle its report is registered, one cycle before the report reaches the
  // counts, so a start waits in that cycle.
  task automatic straddler_case(input bit under);
    int low;
    int head;
    int one_cell[18];
    int above;
    int t;
    int e;
    int seen;
    reset_all();
    if (under) fill(8, 1, low);
    fill(8, 10, head);
    for (int k = 0; k < 18; k++) fill(8, 1, one_cell[k]);
    set_resv(7, 125);
    idle(2);
    stage(0, 0, 0, 26);
    t = now();
    send(t);
    expect_verdict(t, 0, PUSHOUT, 1, 0);
    expect_claim(t, 0, 1, 0, 16, 10, one_cell[17], under ? 20 : 19);
    expect_int(below_cells(8), under ? 3 : 2, "cells below the region");

    // admitted once the reservation is released
    set_resv(7, 0);
    fill(8, 1, above);
    idle(1);
    expect_int(qelig(8), under ? 4 : 3, "eligible cells with the packet above the region");

    // the walk: named packets, the beyond part from the top, the straddler last
    e = now();
    for (int k = 0; k < 16; k++) report(e + k, k % 4, 8, 0, 0, 0);
    report(e + 16, 0, 8, 1, 1, 0);
    report(e + 17, 0, 8, 1, 1, 0);
    e = e + 18;
    if (under) show_heads(8, {low, head, above}, {1, 10, 1});
    else show_heads(8, {head, above}, {10, 1});
    report(e, 1, 8, 1, 8, 2);
    if (under) show_heads(8, {low, above}, {1, 1});
    else show_heads(8, {above}, {1});

    // the straddler's report is registered: the start waits
    seen = straddler_starts;
    expect_int(beyond_cells(8), 8, "straddler report not yet in the counts");
    expect_int(below_cells(8), under ? 3 : 2, "cells below before the surplus");
    request(e + 1, 1, 0);
    expect_start(e + 1, 1, NONE, "start waits while a straddler's report is registered");
    expect_int(straddler_starts, seen + 1, "straddler hold reached");

    // the region has closed, and the oldest packet left starts
    expect_int(beyond_cells(8), 0, "region closed");
    expect_int(qelig(8), under ? 2 : 1, "eligible cells after the surplus");
    e = e + 2;
    if (under) begin
      request(e, 1, 0);
      expect_start(e, 1, 1, "packet under the straddler starts");
      show_heads(8, {above}, {1});
      e = e + 1;
    end
    request(e, 1, 0);
    expect_start(e, 1, 1, "packet above the region starts");
    expect_int(qelig(8), 0, "queue drained");
    expect_int(qlen(8), 0, "queue length drained");
  endtask

  // 200 one-cell packets on queue 0 and no visible free cell: a 20-cell arrival names the window
  // and claims 4 cells beyond it, and a one-cell arrival to the same victim port, in the same
  // cycle or a few cycles later, claims one more cell of queue 0
  task automatic outstanding_claim_case(input int apart);
    int first[200];
    int t;
    reset_all();
    for (int k = 0; k < 200; k++) fill(0, 1, first[k]);
    set_resv(7, 103);
    idle(2);
    stage(0, 1, 0, 20);
    if (apart == 0) stage(1, 1, 0, 1);
    t = now();
    send(t);
    if (apart > 0) begin
      stage(1, 1, 0, 1);
      send(t + apart);
    end
    expect_verdict(t, 0, PUSHOUT, 0, 0);
    expect_claim(t, 0, 0, 0, 16, 4, first[199], 200);
    expect_verdict(t + apart, 1, PUSHOUT, 0, 0);
    expect_claim(t + apart, 1, 0, 0, 0, 1, 0, 200);
    expect_int(beyond_cells(0), 5, $sformatf("beyond cells of both claims, %0d apart", apart));
    expect_int(below_cells(0), 179, "cells below both claims");
    expect_int(qelig(0), 179, "eligible cells left");

    // the walks: sixteen named packets, four beyond, then the second claim's packet
    t = now();
    for (int k = 0; k < 16; k++) report(t + k, 0, 0, 0, 0, 0);
    for (int k = 0; k < 5; k++) report(t + 16 + k, 1, 0, 1, 1, 0);
    go(t + 23);
    expect_int(beyond_cells(0), 0, "both claims covered");
    expect_int(qelig(0), 179, "eligible cells after the walks");
    expect_int(free_cells(), 824, "no surplus from whole one-cell packets");
  endtask

  task automatic test_outstanding_claims();
    $display("test: claims on a queue with a beyond-window claim outstanding");
    for (int apart = 0; apart <= 3; apart++) outstanding_claim_case(apart);
  endtask

  // A second claim meets the straddler of the first before its report: the straddler's
  // uncovered cells cover the second claim, and only the rest is surplus.
  task automatic test_straddler_credit();
    int head;
    int one_cell[18];
    int t;
    $display("test: straddler cells credited to a later claim");
    reset_all();
    fill(8, 10, head);
    for (int k = 0; k < 18; k++) fill(8, 1, one_cell[k]);
    set_resv(7, 125);
    idle(2);
    stage(0, 1, 1, 26);
    t = now();
    send(t);
    stage(0, 1, 1, 1);
    send(t + 1);
    expect_verdict(t, 0, PUSHOUT, 1, 0);
    expect_claim(t, 0, 1, 0, 16, 10, one_cell[17], 19);
    expect_verdict(t + 1, 0, PUSHOUT, 1, 0);
    expect_claim(t + 1, 0, 1, 0, 0, 1, 0, 19);
    expect_int(beyond_cells(8), 11, "beyond cells of both claims");
    expect_int(below_cells(8), 1, "cells below both claims");
    expect_int(free_cells(), 996, "free cells before the reports");

    // the first walk: two one-cell packets, then the straddler with two uncovered cells
    t = now();
    report(t, 0, 8, 1, 1, 0);
    report(t + 1, 0, 8, 1, 1, 0);
    report(t + 2, 1, 8, 1, 8, 2);
    go(t + 3);
    expect_int(beyond_cells(8), 9, "straddler report not yet in the counts");
    expect_int(int'(report_credit), 1, "credit of the straddler");
    go(t + 4);
    expect_int(int'(carry_valid), 4'b0010, "credit to the push-out engine on the straddler's lane");
    expect_int(int'(carry_cells[7+:7]), 1, "credited cells to the engine");
    expect_int(int'(carry_queue[6+:6]), 8, "credited queue to the engine");
    expect_int(beyond_cells(8), 0, "second claim covered by the straddler");
    expect_int(qelig(8), 0, "surplus off the eligible cells");
    expect_int(qlen(8), 0, "surplus off the length");
    expect_int(free_cells(), 997, "only the uncredited cell is surplus");
  endtask

  task automatic test_straddler_start();
    int seen = straddler_starts;
    $display("test: starts in the cycle a straddler's report is registered");
    straddler_case(1'b0);
    straddler_case(1'b1);
    check(straddler_starts > seen, "a start met the straddler rule");
    $display("straddler: %0d starts met the straddler rule", straddler_starts - seen);
  endtask

  // a commit counts from the second cycle after it
  task automatic test_commit_timing();
    int first;
    int t;
    int c;
    $display("test: commit and free timing");
    reset_all();
    stage(0, 2, 3, 3);
    t = now();
    send(t);
    expect_verdict(t, 0, ADMIT, 0, 0);
    c = now();
    commit(c, 19, 3, first);
    request(c + 1, 2, 3);
    expect_start(c + 1, 2, 0, "start one cycle after the commit is empty");
    request(c + 2, 2, 3);
    expect_start(c + 2, 2, 1, "start two cycles after the commit");
    expect_int(qlen(19), 0, "started");
    expect_int(free_cells(), 1024 - 3, "free cells before the dequeue");

    // three non-empty beats in h count from h + READ_LATENCY + 2
    go(now() + 1);
    t = now();
    deq_valid = 8'h07;
    deq_ready = 8'h0F;
    @(negedge clk);
    deq_valid = '0;
    go(t + READ_LATENCY + 1);
    expect_int(free_cells(), 1024 - 3, "free count before the credit");
    go(t + READ_LATENCY + 2);
    expect_int(free_cells(), 1024, "free count with the credit");
  endtask

  // threshold build: length after admission against alpha times the free count
  task automatic test_threshold();
    int t;
    $display("test: threshold build");
    reset_all();
    @(negedge clk);
    csr_alpha[0+:4] = 4'hC;  // 2^-4: 64 cells of 1024
    idle(3);
    stage(0, 1, 0, 60);
    t = now();
    send(t);
    expect_dt_verdict(t, 0, ADMIT);
    stage(0, 1, 0, 8);
    t = now();
    send(t);
    expect_dt_verdict(t, 0, DROP_THRESHOLD);
    stage(0, 1, 0, 0);
    t = now();
    send(t);
    expect_dt_verdict(t, 0, MALFORMED);
  endtask


  // random traffic; every decision cycle is compared with the model's decision function on the
  // state held in the registers, with the starts of the cycle applied by the rule of the contract
  localparam int QUEUE_INTS = 4 + 2 * 16 + 3;
  localparam int STATE_HEAD = 2 + 3 * 8;
  localparam int STATE_INTS = STATE_HEAD + 64 * QUEUE_INTS;
  localparam int RESULT_HEAD = 8;
  localparam int CLAIM_INTS = 6;
  localparam int RESULT_INTS = RESULT_HEAD + 8 * CLAIM_INTS + STATE_INTS;

  import "DPI-C" function int tb_decide(
    input int state_flat[STATE_INTS],
    input int chain,
    input int port,
    input int cls,
    input int length
  );
  import "DPI-C" function int tb_result(input int index);
  import "DPI-C" function string tb_decide_error();

  typedef struct {
    int first;
    int cells;
    int committed;
    int state;  // 0 eligible, 1 named, 2 started, 3 in a claimed region
    int uncovered;  // cells left eligible by a beyond part
    int reported;  // cycle of its eviction report, -1 before
    int tracked;  // in the reference tracked list
    int credit;  // uncovered cells not yet credited to a later claim
    int claim;  // decision order of the claim that took it
  } packet_t;

  typedef struct {
    int due;
    int queue;
    int beyond;
    int covered;
    int surplus;
    int first;
  } report_t;

  typedef struct {
    int queue;
    int length;
  } pending_t;

  bit random_on = 0;
  packet_t packets[64][$];
  report_t reports[$];
  pending_t pending[4][$];
  bit cell_used[NUM_CELLS];
  int cell_next = 0;
  int sent_valid[RING][4];
  int sent_port[RING][4];
  int sent_class[RING][4];
  int sent_length[RING][4];
  int len_history[8][64];
  int resv_history[8][8];
  int start_pending[8];
  int start_class_of[8];
  int credit_cells[8];
  int decided = 0;
  int pushouts = 0;
  int beyond_decisions = 0;
  int multi_class = 0;
  int starts_granted = 0;
  int starts_empty = 0;
  int reports_sent = 0;
  int named_reports = 0;
  int named_head_waits = 0;
  int straddler_empty = 0;
  int credited_cells = 0;
  int claims_taken = 0;
  int tracked_starts = 0;
  int tracked_below = 0;
  int tracked_falloffs = 0;

  function automatic int new_cell();
    while (cell_used[cell_next]) cell_next = (cell_next + 1) % NUM_CELLS;
    cell_used[cell_next] = 1'b1;
    return cell_next;
  endfunction

  function automatic int find_packet(input int queue, input int first);
    for (int k = 0; k < packets[queue].size(); k++)
    if (packets[queue][k].first == first && packets[queue][k].state != 2) return k;
    return -1;
  endfunction

  task automatic drop_packet(input int queue, input int k);
    cell_used[packets[queue][k].first] = 1'b0;
    packets[queue].delete(k);
  endtask

  // the oldest packet still linked; a named packet stays linked until its report
  function automatic int head_index(input int queue);
    for (int k = 0; k < packets[queue].size(); k++) if (packets[queue][k].reported < 0) return k;
    return -1;
  endfunction

  task automatic drive_heads();
    for (int q = 0; q < 64; q++) begin
      automatic int k = head_index(q);
      head_valid[q] = k >= 0;
      head_cells[q*7+:7] = k >= 0 ? 7'(packets[q][k].cells) : 7'd0;
    end
  endtask

  // The head counts as named while a named packet is outstanding and no eligible cell lies
  // below the oldest one. A report counts from the state after the cycle it is seen in, so
  // reported packets stay in the lists until then.
  function automatic bit head_named(input int queue);
    automatic int below = 0;
    for (int k = 0; k < packets[queue].size(); k++) begin
      if (packets[queue][k].state == 1) return below == 0;
      if (packets[queue][k].state == 0) below += packets[queue][k].cells;
      if (packets[queue][k].state == 3) below += packets[queue][k].uncovered;
    end
    return 1'b0;
  endfunction

  // A start waits in the cycle a straddler's report of its queue is registered, because the link
  // memory may show the head past the straddler a cycle before the counts drop it.
  function automatic bit straddler_reported(input int queue, input int x);
    foreach (packets[queue][k])
    if (packets[queue][k].state == 3 && packets[queue][k].uncovered > 0 &&
        packets[queue][k].reported == x - 1)
      return 1'b1;
    return 1'b0;
  endfunction

  // reference tracked lists, in commit order like the packet lists
  function automatic int tracked_count(input int queue);
    automatic int count = 0;
    foreach (packets[queue][k]) if (packets[queue][k].tracked) count++;
    return count;
  endfunction

  function automatic int tracked_bottom(input int queue);
    foreach (packets[queue][k]) if (packets[queue][k].tracked) return k;
    return -1;
  endfunction

  task automatic retire_reported(input int x);
    for (int q = 0; q < 64; q++) begin
      for (int k = packets[q].size() - 1; k >= 0; k--)
      if (packets[q][k].reported >= 0 && packets[q][k].reported <= x - 2) drop_packet(q, k);
    end
  endtask

  function automatic int signed_alpha(input int bits);
    return bits >= 8 ? bits - 16 : bits;
  endfunction

  // compare one decision cycle with the model
  task automatic compare_cycle(input int x);
    int state[STATE_INTS];
    int result[RESULT_HEAD+8*CLAIM_INTS];
    int chain = 0;
    int t = x - 2;
    int pops[64];
    int count_after_start[64];
    int beyond_before[64];

    state[0] = 1;
    state[1] = int'(u_admit.free_reg);
    for (int c = 0; c < 8; c++) begin
      state[2+c] = int'(u_admit.resv_reg[c*17+:17]);
      state[10+c] = resv_history[(x-4)%8][c];
      state[18+c] = signed_alpha(int'(u_admit.alpha_reg[c*4+:4]));
    end
    for (int q = 0; q < 64; q++) begin
      automatic int base = STATE_HEAD + q * QUEUE_INTS;
      automatic int count = wcount(q);
      state[base+0] = qlen(q);
      state[base+1] = qelig(q);
      state[base+2] = count;
      state[base+3] = int'(peek_beyond[q*NW+:NW]);
      for (int e = 0; e < 16; e++) begin
        automatic int entry = count - 1 - e;
        state[base+4+2*e] = (e < count) ? int'(window_first[(q*16+entry)*CW+:CW]) : 0;
        state[base+5+2*e] = (e < count) ? int'(window_cells[(q*16+entry)*7+:7]) : 0;
      end
      state[base+36] = state[base+3] > 0 ? int'(peek_below[q*NW+:NW]) : 0;
      state[base+37] = int'(commit_seq[q*16+:16]);
      state[base+38] = len_history[(x-3)%8][q];
      beyond_before[q] = state[base+3];
    end

    // windows against the top of the reference tracked lists
    for (int q = 0; q < 64; q++) begin
      automatic int count = tracked_count(q);
      automatic int entry = 0;
      automatic bit same = wcount(q) == (count < `SBM_WINDOW_PACKETS ? count : `SBM_WINDOW_PACKETS);
      for (int k = packets[q].size() - 1; k >= 0 && entry < wcount(q); k--) begin
        if (!packets[q][k].tracked) continue;
        if (int'(window_first[(q*16+entry)*CW+:CW]) != packets[q][k].first ||
            int'(window_cells[(q*16+entry)*7+:7]) != packets[q][k].cells)
          same = 1'b0;
        entry++;
      end
      check(same, $sformatf(
            "cycle %0d queue %0d window is the top of its %0d tracked packets", x, q, count));
    end

    // starts of the cycle, by the contract
    for (int p = 0; p < 8; p++) begin
      automatic int q = p * 8 + int'(start_class[p*3+:3]);
      automatic int base = STATE_HEAD + q * QUEUE_INTS;
      automatic int head = int'(head_cells[q*7+:7]);
      automatic bit shown = head_valid[q] && !head_named(q);
      automatic bit below = state[base+3] == 0 || head <= state[base+36];
      automatic bit straddler = straddler_reported(q, x);
      automatic bit may = state[base+1] > 0 && shown && below && !straddler;
      automatic bit none = state[base+1] == 0 || (shown && !below && !straddler);
      if (start_req[p]) begin
        expect_int(int'(start_grant[p]), int'(may), $sformatf("start grant port %0d", p));
        expect_int(int'(start_empty[p]), int'(none), $sformatf("start empty port %0d", p));
        if (state[base+1] > 0 && head_valid[q] && !shown) named_head_waits++;
        if (straddler) straddler_empty++;
      end
      if (start_req[p] && may) begin
        // a tracked packet leaves from the bottom of its list, and from the window when the list
        // is no longer than the window
        automatic int k = head_index(q);
        automatic bit tracked = k >= 0 && packets[q][k].tracked != 0;
        automatic bit in_window = tracked && tracked_count(q) <= `SBM_WINDOW_PACKETS;
        expect_int(int'(occ_start_window[p]), int'(in_window), $sformatf(
                   "cycle %0d port %0d start of the bottom window entry", x, p));
        if (tracked) begin
          check(tracked_bottom(q) == k, $sformatf(
                "cycle %0d queue %0d started packet is the bottom tracked entry", x, q));
          packets[q][k].tracked = 0;
          tracked_starts++;
          if (!in_window) tracked_below++;
        end
        state[base+0] -= head;
        state[base+1] -= head;
        if (state[base+3] > 0) state[base+36] -= head;
        if (in_window) begin
          for (int e = 0; e < 15; e++) begin
            state[base+4+2*e] = state[base+6+2*e];
            state[base+5+2*e] = state[base+7+2*e];
          end
          state[base+2] -= 1;
        end
      end
    end
    for (int q = 0; q < 64; q++) begin
      count_after_start[q] = state[STATE_HEAD+q*QUEUE_INTS+2];
      pops[q] = 0;
    end

    for (int i = 0; i < 4; i++) begin
      automatic int slot = t % RING;
      automatic int code;
      automatic string what;
      if (!sent_valid[slot][i]) continue;
      code = tb_decide(state, chain, sent_port[slot][i], sent_class[slot][i], sent_length[slot][i]);
      chain = 1;
      for (int k = 0; k < RESULT_HEAD + 8 * CLAIM_INTS; k++) result[k] = tb_result(k);
      if (code < 0) begin
        check(0, $sformatf("model refused the state of cycle %0d: %s", x, tb_decide_error()));
        return;
      end
      decided++;
      what = $sformatf("cycle %0d pipe %0d", x, i);
      expect_int(int'(u_admit.loop_code[i*3+:3]), code, {what, " code"});
      if (code == PUSHOUT) begin
        automatic int classes = 0;
        // reports come after the verdict of x + 2
        automatic int due = x + 3 + $urandom_range(0, 3);
        pushouts++;
        if (result[7] != 0) beyond_decisions++;
        expect_int(int'(u_admit.loop_port[i*3+:3]), result[1], {what, " victim port"});
        expect_int(int'(u_admit.loop_class[i*3+:3]), result[2], {what, " victim class"});
        for (int c = 0; c < 8; c++) begin
          automatic int claim = RESULT_HEAD + c * CLAIM_INTS;
          automatic int q = result[1] * 8 + c;
          if (result[claim] > 0) classes++;
          expect_int(int'(dec_claim_taken[(i*8+c)*8+:8]), result[claim], $sformatf(
                     "%s class %0d taken", what, c));
          expect_int(int'(u_admit.loop_named[(i*8+c)*5+:5]), result[claim+1], $sformatf(
                     "%s class %0d named", what, c));
          expect_int(int'(u_admit.loop_beyond[(i*8+c)*7+:7]), result[claim+2], $sformatf(
                     "%s class %0d beyond", what, c));
          if (result[claim+1] > 0) begin
            expect_int(int'(u_admit.loop_first[(i*8+c)*CW+:CW]), result[claim+3], $sformatf(
                       "%s class %0d first cell", what, c));
            expect_int(int'(u_admit.loop_seq[(i*8+c)*16+:16]), result[claim+5], $sformatf(
                       "%s class %0d sequence", what, c));
            // named packets stay linked until their reports
            for (int e = pops[q]; e < pops[q] + result[claim+1]; e++) begin
              automatic int k = find_packet(q, int'(window_first[(q*16+e)*CW+:CW]));
              check(k >= 0 && packets[q][k].state == 0, $sformatf(
                    "%s class %0d named packet %0d is eligible", what, c, e));
              if (k >= 0) begin
                packets[q][k].state   = 1;
                packets[q][k].tracked = 0;
                reports.push_back('{due, q, 0, 0, 0, packets[q][k].first});
                due++;
              end
            end
            pops[q] += result[claim+1];
          end
          if (result[claim+2] > 0) begin
            automatic int rest = result[claim+2];
            // the tracked list empties, its packets lie in or under the new region
            foreach (packets[q][k]) packets[q][k].tracked = 0;
            // the uncovered cells of straddlers whose reports are not yet in the state come
            // first, straddler by straddler in the decision order of their claims
            while (rest > 0) begin
              automatic int pick = -1;
              foreach (packets[q][k])
              if (packets[q][k].state == 3 && packets[q][k].credit > 0 &&
                  (packets[q][k].reported < 0 || packets[q][k].reported >= x - 1) &&
                  (pick < 0 || packets[q][k].claim < packets[q][pick].claim))
                pick = k;
              if (pick < 0) break;
              begin
                automatic int used = packets[q][pick].credit < rest ? packets[q][pick].credit : rest;
                packets[q][pick].credit -= used;
                rest -= used;
                credited_cells += used;
              end
            end
            // then whole packets from the newest eligible one down
            claims_taken++;
            for (int k = packets[q].size() - 1; k >= 0 && rest > 0; k--) begin
              if (packets[q][k].state == 0 && packets[q][k].committed <= x - 2) begin
                automatic int covered = packets[q][k].cells < rest ? packets[q][k].cells : rest;
                rest -= covered;
                packets[q][k].state = 3;
                packets[q][k].uncovered = packets[q][k].cells - covered;
                packets[q][k].credit = packets[q][k].cells - covered;
                packets[q][k].claim = claims_taken;
                reports.push_back('{due, q, 1, covered, packets[q][k].cells - covered,
                                    packets[q][k].first});
                due++;
              end
            end
            check(rest == 0, $sformatf("%s class %0d beyond part is covered by packets", what, c));
          end
        end
        if (classes > 1) multi_class++;
      end else begin
        expect_int(int'(u_admit.loop_claimed[i]), 0, {what, " no claim"});
      end
    end

    // state left by the loop
    if (chain) begin
      for (int k = 0; k < STATE_INTS; k++) state[k] = tb_result(RESULT_HEAD + 8 * CLAIM_INTS + k);
    end
    expect_int(int'(dec_free), state[1], $sformatf("cycle %0d free cells after the loop", x));
    for (int p = 0; p < 8; p++) begin
      automatic int sum = 0;
      for (int c = 0; c < 8; c++) sum += state[STATE_HEAD+(p*8+c)*QUEUE_INTS];
      expect_int(int'(dec_port_len[p*NW+:NW]), sum, $sformatf("cycle %0d port %0d length", x, p));
    end
    for (int q = 0; q < 64; q++) begin
      automatic int base = STATE_HEAD + q * QUEUE_INTS;
      automatic string what = $sformatf("cycle %0d queue %0d", x, q);
      expect_int(int'(dec_queue_len[q*NW+:NW]), state[base+0], {what, " length"});
      expect_int(int'(dec_queue_elig[q*NW+:NW]), state[base+1], {what, " eligible"});
      expect_int(count_after_start[q] - int'(dec_window_pops[q*5+:5]), state[base+2], {what,
                                                                                       " window"});
      expect_int(int'(dec_region_cells[q*9+:9]), state[base+3] - beyond_before[q], {what,
                                                                                   " beyond cells"});
      expect_int(int'(dec_region_open[q]), int'(state[base+3] != beyond_before[q]), {what,
                                                                                   " region claim"});
      if (dec_region_open[q] && beyond_before[q] == 0)
        expect_int(int'(dec_queue_elig[q*NW+:NW]), state[base+36], {what, " cells below"});
    end

    // the commits of cycle x - 1 go on top, and a full list drops its bottom entries
    for (int q = 0; q < 64; q++) begin
      automatic int count = 0;
      foreach (packets[q][k]) begin
        if (packets[q][k].committed == x - 1) packets[q][k].tracked = 1;
        if (packets[q][k].tracked) count++;
      end
      foreach (packets[q][k]) begin
        if (count > `SBM_WINDOW_TRACK && packets[q][k].tracked) begin
          packets[q][k].tracked = 0;
          count--;
          tracked_falloffs++;
        end
      end
    end
  endtask

  // one cycle of random traffic, driven from the falling edge
  task automatic random_cycle();
    int x = now();
    int slot = x % RING;

    // clear last cycle's one-cycle events
    append_valid = '0;
    append_last = '0;
    report_valid = '0;
    deq_valid = '0;
    deq_ready = '0;

    // registered views of this cycle
    for (int q = 0; q < 64; q++) len_history[x%8][q] = qlen(q);
    for (int c = 0; c < 8; c++) resv_history[x%8][c] = int'(u_admit.resv_reg[c*17+:17]);

    retire_reported(x);

    // admissions seen now go to their pipe, in order
    for (int i = 0; i < 4; i++)
    if (adm_valid[i]) pending[i].push_back('{int'(adm_queue[i*6+:6]), int'(adm_length[i*14+:14])});

    // starts requested in earlier cycles are answered now
    for (int p = 0; p < 8; p++) begin
      start_req[p] = start_pending[p] != 0;
      start_class[p*3+:3] = 3'(start_class_of[p]);
    end
    drive_heads();
    #1;
    if (x >= 8) compare_cycle(x);
    for (int p = 0; p < 8; p++) begin
      if (start_req[p] && start_grant[p]) begin
        automatic int q = p * 8 + start_class_of[p];
        automatic int k = head_index(q);
        check(k >= 0, $sformatf("start without a head, port %0d", p));
        if (k >= 0) begin
          credit_cells[p] += packets[q][k].cells;
          check(packets[q][k].state == 0, $sformatf(
                "start of a packet in state %0d, port %0d", packets[q][k].state, p));
          drop_packet(q, k);
        end
        starts_granted++;
        start_pending[p] = 0;
      end else if (start_req[p] && start_empty[p]) begin
        starts_empty++;
        start_pending[p] = 0;
      end
      if (!start_pending[p] && $urandom_range(0, 3) == 0) begin
        start_pending[p] = 1;
        start_class_of[p] = $urandom_range(0, 7);
      end
    end

    // commits, one beat each, in pipe order
    for (int i = 0; i < 4; i++) begin
      if (pending[i].size() > 0 && $urandom_range(0, 1) == 0) begin
        automatic pending_t packet = pending[i].pop_front();
        automatic int first = new_cell();
        automatic int cells = (packet.length + 127) / 128;
        append_valid[i] = 1'b1;
        append_last[i] = 1'b1;
        append_queue[i*6+:6] = 6'(packet.queue);
        append_length[i*14+:14] = 14'(packet.length);
        append_cell0[i*CW+:CW] = CW'(first);
        packets[packet.queue].push_back('{first, cells, x, 0, cells, -1, 0, 0, 0});
      end
    end

    // eviction reports in decision order per queue, one per queue and lane a cycle
    begin
      automatic bit busy[64];
      automatic int lane = 0;
      for (int r = 0; r < reports.size() && lane < 4; r++) begin
        automatic report_t item = reports[r];
        automatic int k;
        if (busy[item.queue]) continue;
        busy[item.queue] = 1'b1;
        if (item.due > x) continue;
        k = find_packet(item.queue, item.first);
        check(k >= 0 && packets[item.queue][k].reported < 0, $sformatf(
              "reported packet of queue %0d is known", item.queue));
        report_valid[lane] = 1'b1;
        report_queue[lane*6+:6] = 6'(item.queue);
        report_beyond[lane] = item.beyond != 0;
        report_covered[lane*7+:7] = 7'(item.covered);
        report_surplus[lane*7+:7] = 7'(item.surplus);
        if (k >= 0) packets[item.queue][k].reported = x;
        if (item.beyond == 0) named_reports++;
        reports_sent++;
        reports.delete(r);
        r--;
        lane++;
      end
    end

    // dequeue beats of started packets
    for (int p = 0; p < 8; p++) begin
      if (credit_cells[p] > 0) begin
        deq_valid[p] = 1'b1;
        deq_ready[p] = 1'b1;
        credit_cells[p]--;
      end
    end

    // new descriptors
    for (int i = 0; i < 4; i++) begin
      automatic int pick = $urandom_range(0, 99);
      automatic int cells;
      sent_valid[slot][i] = $urandom_range(0, 9) < 7;
      sent_port[slot][i] = $urandom_range(0, 3) == 0 ? $urandom_range(0, 7) : $urandom_range(0, 2);
      sent_class[slot][i] = $urandom_range(0, 7);
      cells = pick < 55 ? 1 : (pick < 70 ? $urandom_range(2, 3) :
                               (pick < 80 ? $urandom_range(4, 20) : $urandom_range(21, 72)));
      sent_length[slot][i] = cells * 128 - $urandom_range(0, 127);
      if (pick == 99) sent_length[slot][i] = $urandom_range(0, 1) ? 0 : 9217;
      desc_valid[i] = sent_valid[slot][i] != 0;
      desc_port[i*3+:3] = 3'(sent_port[slot][i]);
      desc_class[i*3+:3] = 3'(sent_class[slot][i]);
      desc_length[i*14+:14] = 14'(sent_length[slot][i]);
    end
    check(desc_ready == 4'hF, "descriptor ready in random traffic");
    @(negedge clk);
  endtask

  task automatic test_random(input int cycles);
    $display("test: random traffic against the decision function, %0d cycles", cycles);
    reset_all();
    dt_live = 1'b0;
    for (int q = 0; q < 64; q++) packets[q].delete();
    reports.delete();
    for (int i = 0; i < 4; i++) pending[i].delete();
    for (int c = 0; c < NUM_CELLS; c++) cell_used[c] = 1'b0;
    for (int p = 0; p < 8; p++) begin
      start_pending[p] = 0;
      credit_cells[p] = 0;
    end
    for (int r = 0; r < RING; r++) for (int i = 0; i < 4; i++) sent_valid[r][i] = 0;
    @(negedge clk);
    csr_resv[0*17+:17] = 17'd4;
    csr_resv[3*17+:17] = 17'd6;
    csr_resv[6*17+:17] = 17'd2;
    for (int k = 0; k < cycles; k++) begin
      if (k == cycles / 2) begin
        csr_resv[3*17+:17] = 17'd0;
        csr_resv[5*17+:17] = 17'd8;
      end
      random_cycle();
    end
    desc_valid = '0;
    append_valid = '0;
    report_valid = '0;
    start_req = '0;
    deq_valid = '0;
    $display("random: %0d decisions, %0d push-outs, %0d beyond, %0d from two classes or more",
             decided, pushouts, beyond_decisions, multi_class);
    $display(
        "random: %0d starts, %0d empty answers, %0d reports (%0d named), %0d waits on a named head",
        starts_granted, starts_empty, reports_sent, named_reports, named_head_waits);
    $display("random: %0d starts of tracked packets (%0d below the window), %0d fall-offs, %0d %s",
             tracked_starts, tracked_below, tracked_falloffs, straddler_empty,
             "starts held by a straddler's report");
    $display("random: %0d straddler cells credited to later claims", credited_cells);
    check(decided > 1000 && pushouts > 100 && beyond_decisions > 0,
          "random traffic reaches push-outs and beyond claims");
    check(named_reports > 100 && named_head_waits > 0,
          "random traffic reaches named reports and named heads");
    check(tracked_below > 0 && tracked_falloffs > 0,
          "random traffic reaches starts below the window and fall-offs from the tracked lists");
  endtask

  initial begin
    clear_arrivals();
    test_surplus_reuse();
    test_equal_ports();
    test_start_and_claim();
    test_beyond_window();
    test_straddler_start();
    test_outstanding_claims();
    test_straddler_credit();
    test_commit_timing();
    test_threshold();
    test_random(3000);
    idle(4);
    $display("%0d passed, %0d failed", checks - failed, failed);
    $finish;
  end

endmodule
