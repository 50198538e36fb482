`include "sbm_defs.vh"

module tb_admit;

  localparam int NUM_CELLS = 1024;
  localparam int NW = $clog2(NUM_CELLS) + 1;

  localparam int ADMIT = `SBM_VERDICT_ADMIT;
  localparam int PUSHOUT = `SBM_VERDICT_ADMIT_PUSHOUT;
  localparam int DROP_POLICY = `SBM_VERDICT_DROP_POLICY;
  localparam int DROP_THRESHOLD = `SBM_VERDICT_DROP_THRESHOLD;
  localparam int MALFORMED = `SBM_VERDICT_DROP_MALFORMED;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  logic tree_afull = 1'b0;
  logic threshold_mode = 1'b0;

  always #5 clk = ~clk;

  // stimulus shared by both builds
  logic [3:0] desc_valid = '0;
  logic [11:0] desc_port = '0;
  logic [11:0] desc_class = '0;
  logic [55:0] desc_length = '0;
  logic [3:0] report_valid = '0;
  logic [23:0] report_queue = '0;
  logic [27:0] report_cells = '0;
  logic [4:0] credit_dequeue = '0;
  logic [4:0] credit_evict = '0;
  logic [3:0] commit_valid = '0;
  logic [23:0] commit_queue = '0;
  logic [27:0] commit_cells = '0;
  logic [63:0] head_valid = '0;
  logic [64*7-1:0] head_cells = '0;
  logic [7:0] start_req = '0;
  logic [23:0] start_class = '0;
  logic [8*17-1:0] csr_resv = '0;
  logic [8*4-1:0] csr_alpha = '0;

  // one harness per build, the idle one sees no events
  typedef struct packed {
    logic [3:0]  desc_valid;
    logic [3:0]  report_valid;
    logic [4:0]  credit_dequeue;
    logic [4:0]  credit_evict;
    logic [3:0]  commit_valid;
    logic [63:0] head_valid;
    logic [7:0]  start_req;
  } events_t;

  events_t live;
  events_t idle;
  assign live = '{
          desc_valid,
          report_valid,
          credit_dequeue,
          credit_evict,
          commit_valid,
          head_valid,
          start_req
      };
  assign idle = '0;

  // push-out build
  wire [3:0] po_desc_ready;
  wire [3:0] po_verdict_valid;
  wire [11:0] po_verdict_code;
  wire [11:0] po_verdict_port;
  wire [11:0] po_verdict_class;
  wire [3:0] po_adm_valid;
  wire [23:0] po_adm_queue;
  wire [27:0] po_adm_cells;
  wire [55:0] po_adm_length;
  wire [3:0] po_claim_valid;
  wire [11:0] po_claim_port;
  wire [4*8*7-1:0] po_claim_take;
  wire [3:0] po_surplus_valid;
  wire [23:0] po_surplus_queue;
  wire [27:0] po_surplus_cells;
  wire [63:0] po_claim_pending;
  wire [NW-1:0] po_free_count;
  wire [3:0] po_stat_valid;
  wire [23:0] po_stat_queue;
  wire [11:0] po_stat_code;
  wire [7:0] po_start_grant;
  wire [7:0] po_start_valid;
  wire [47:0] po_start_queue;
  wire [55:0] po_start_cells;
  wire [64*NW-1:0] po_queue_len;
  wire [64*NW-1:0] po_queue_elig;
  wire [8*NW-1:0] po_port_len;
  wire [NW-1:0] po_resv_unused;
  wire [63:0] po_nonempty;
  events_t po_in;
  assign po_in = threshold_mode ? idle : live;

  sbm_admit #(
      .NUM_CELLS(NUM_CELLS),
      .PUSHOUT  (1)
  ) u_admit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .s_desc_valid          (po_in.desc_valid),
      .s_desc_ready          (po_desc_ready),
      .s_desc_port           (desc_port),
      .s_desc_class          (desc_class),
      .s_desc_length         (desc_length),
      .m_verdict_valid       (po_verdict_valid),
      .m_verdict_code        (po_verdict_code),
      .m_verdict_victim_port (po_verdict_port),
      .m_verdict_victim_class(po_verdict_class),
      .occ_queue_len         (po_queue_len),
      .occ_queue_elig        (po_queue_elig),
      .occ_port_len          (po_port_len),
      .occ_resv_unused       (po_resv_unused),
      .occ_start_valid       (po_start_valid),
      .occ_start_queue       (po_start_queue),
      .occ_start_cells       (po_start_cells),
      .csr_resv              (csr_resv),
      .csr_alpha             (csr_alpha),
      .po_report_valid       (po_in.report_valid),
      .po_report_queue       (report_queue),
      .po_report_cells       (report_cells),
      .fc_credit_dequeue     (po_in.credit_dequeue),
      .fc_credit_evict       (po_in.credit_evict),
      .tree_afull            (tree_afull),
      .adm_valid             (po_adm_valid),
      .adm_queue             (po_adm_queue),
      .adm_cells             (po_adm_cells),
      .adm_length            (po_adm_length),
      .adm_claim_valid       (po_claim_valid),
      .adm_claim_port        (po_claim_port),
      .adm_claim_take        (po_claim_take),
      .adm_surplus_valid     (po_surplus_valid),
      .adm_surplus_queue     (po_surplus_queue),
      .adm_surplus_cells     (po_surplus_cells),
      .adm_claim_pending     (po_claim_pending),
      .adm_free_count        (po_free_count),
      .adm_stat_valid        (po_stat_valid),
      .adm_stat_queue        (po_stat_queue),
      .adm_stat_code         (po_stat_code)
  );

  sbm_occupancy #(
      .NUM_CELLS(NUM_CELLS)
  ) u_occupancy (
      .clk              (clk),
      .rst_n            (rst_n),
      .adm_valid        (po_adm_valid),
      .adm_queue        (po_adm_queue),
      .adm_cells        (po_adm_cells),
      .adm_claim_valid  (po_claim_valid),
      .adm_claim_port   (po_claim_port),
      .adm_claim_take   (po_claim_take),
      .adm_surplus_valid(po_surplus_valid),
      .adm_surplus_queue(po_surplus_queue),
      .adm_surplus_cells(po_surplus_cells),
      .lm_commit_valid  (po_in.commit_valid),
      .lm_commit_queue  (commit_queue),
      .lm_commit_cells  (commit_cells),
      .lm_head_valid    (po_in.head_valid),
      .lm_head_cells    (head_cells),
      .dq_start_req     (po_in.start_req),
      .dq_start_class   (start_class),
      .occ_start_grant  (po_start_grant),
      .occ_start_valid  (po_start_valid),
      .occ_start_queue  (po_start_queue),
      .occ_start_cells  (po_start_cells),
      .csr_resv         (csr_resv),
      .occ_queue_len    (po_queue_len),
      .occ_queue_elig   (po_queue_elig),
      .occ_port_len     (po_port_len),
      .occ_resv_unused  (po_resv_unused),
      .m_queue_nonempty (po_nonempty)
  );

  // threshold build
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
  wire [4*8*7-1:0] dt_claim_take;
  wire [3:0] dt_surplus_valid;
  wire [23:0] dt_surplus_queue;
  wire [27:0] dt_surplus_cells;
  wire [63:0] dt_claim_pending;
  wire [NW-1:0] dt_free_count;
  wire [3:0] dt_stat_valid;
  wire [23:0] dt_stat_queue;
  wire [11:0] dt_stat_code;
  wire [7:0] dt_start_grant;
  wire [7:0] dt_start_valid;
  wire [47:0] dt_start_queue;
  wire [55:0] dt_start_cells;
  wire [64*NW-1:0] dt_queue_len;
  wire [64*NW-1:0] dt_queue_elig;
  wire [8*NW-1:0] dt_port_len;
  wire [NW-1:0] dt_resv_unused;
  wire [63:0] dt_nonempty;
  events_t dt_in;
  assign dt_in = threshold_mode ? live : idle;

  sbm_admit #(
      .NUM_CELLS(NUM_CELLS),
      .PUSHOUT  (0)
  ) u_admit_dt (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .s_desc_valid          (dt_in.desc_valid),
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
      .occ_resv_unused       (dt_resv_unused),
      .occ_start_valid       (dt_start_valid),
      .occ_start_queue       (dt_start_queue),
      .occ_start_cells       (dt_start_cells),
      .csr_resv              (csr_resv),
      .csr_alpha             (csr_alpha),
      .po_report_valid       (dt_in.report_valid),
      .po_report_queue       (report_queue),
      .po_report_cells       (report_cells),
      .fc_credit_dequeue     (dt_in.credit_dequeue),
      .fc_credit_evict       (dt_in.credit_evict),
      .tree_afull            (tree_afull),
      .adm_valid             (dt_adm_valid),
      .adm_queue             (dt_adm_queue),
      .adm_cells             (dt_adm_cells),
      .adm_length            (dt_adm_length),
      .adm_claim_valid       (dt_claim_valid),
      .adm_claim_port        (dt_claim_port),
      .adm_claim_take        (dt_claim_take),
      .adm_surplus_valid     (dt_surplus_valid),
      .adm_surplus_queue     (dt_surplus_queue),
      .adm_surplus_cells     (dt_surplus_cells),
      .adm_claim_pending     (dt_claim_pending),
      .adm_free_count        (dt_free_count),
      .adm_stat_valid        (dt_stat_valid),
      .adm_stat_queue        (dt_stat_queue),
      .adm_stat_code         (dt_stat_code)
  );

  sbm_occupancy #(
      .NUM_CELLS(NUM_CELLS)
  ) u_occupancy_dt (
      .clk              (clk),
      .rst_n            (rst_n),
      .adm_valid        (dt_adm_valid),
      .adm_queue        (dt_adm_queue),
      .adm_cells        (dt_adm_cells),
      .adm_claim_valid  (dt_claim_valid),
      .adm_claim_port   (dt_claim_port),
      .adm_claim_take   (dt_claim_take),
      .adm_surplus_valid(dt_surplus_valid),
      .adm_surplus_queue(dt_surplus_queue),
      .adm_surplus_cells(dt_surplus_cells),
      .lm_commit_valid  (dt_in.commit_valid),
      .lm_commit_queue  (commit_queue),
      .lm_commit_cells  (commit_cells),
      .lm_head_valid    (dt_in.head_valid),
      .lm_head_cells    (head_cells),
      .dq_start_req     (dt_in.start_req),
      .dq_start_class   (start_class),
      .occ_start_grant  (dt_start_grant),
      .occ_start_valid  (dt_start_valid),
      .occ_start_queue  (dt_start_queue),
      .occ_start_cells  (dt_start_cells),
      .csr_resv         (csr_resv),
      .occ_queue_len    (dt_queue_len),
      .occ_queue_elig   (dt_queue_elig),
      .occ_port_len     (dt_port_len),
      .occ_resv_unused  (dt_resv_unused),
      .m_queue_nonempty (dt_nonempty)
  );

  // results
  int passed = 0;
  int failed = 0;

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  task automatic expect_int(input int seen, input int expected, input string what);
    check(seen == expected, $sformatf("%s: saw %0d, expected %0d", what, seen, expected));
  endtask

  // victim fields outside a push-out, on every cycle and in both builds
  always @(negedge clk) begin
    for (int i = 0; i < 4; i++) begin
      if (po_verdict_code[i*3+:3] != PUSHOUT)
        check(po_verdict_port[i*3+:3] == 0 && po_verdict_class[i*3+:3] == 0, $sformatf(
              "victim fields zero with code %0d on pipe %0d", po_verdict_code[i*3+:3], i));
      if (dt_verdict_code[i*3+:3] != PUSHOUT)
        check(dt_verdict_port[i*3+:3] == 0 && dt_verdict_class[i*3+:3] == 0, $sformatf(
              "threshold build victim fields zero with code %0d on pipe %0d",
              dt_verdict_code[i*3+:3],
              i
              ));
    end
  end

  // observed state of the active build
  function automatic int free_count();
    return threshold_mode ? int'(dt_free_count) : int'(po_free_count);
  endfunction

  function automatic int queue_len(input int queue);
    return threshold_mode ? int'(dt_queue_len[queue*NW+:NW]) : int'(po_queue_len[queue*NW+:NW]);
  endfunction

  function automatic int queue_elig(input int queue);
    return threshold_mode ? int'(dt_queue_elig[queue*NW+:NW]) : int'(po_queue_elig[queue*NW+:NW]);
  endfunction

  function automatic int port_len(input int port);
    return threshold_mode ? int'(dt_port_len[port*NW+:NW]) : int'(po_port_len[port*NW+:NW]);
  endfunction

  function automatic int claim(input int queue);
    return int'(u_admit.claim_reg[queue*NW+:NW]);
  endfunction

  // staged arrivals and decision-cycle events
  logic [3:0] stage_valid;
  int stage_port[4];
  int stage_class[4];
  int stage_length[4];
  logic [7:0] stage_start_req;
  int stage_start_class[8];
  logic [3:0] stage_report;
  int stage_report_queue[4];
  int stage_report_cells[4];

  // seen at the decision and verdict
  int seen_code[4];
  int seen_port[4];
  int seen_class[4];
  logic [3:0] seen_admit;
  logic [3:0] seen_claim;
  int seen_claim_port[4];
  int seen_stat_code[4];
  int seen_take[4][8];
  logic [3:0] seen_surplus;
  int seen_surplus_cells[4];
  logic [7:0] seen_grant;

  task automatic clear_stage();
    stage_valid = '0;
    stage_start_req = '0;
    stage_report = '0;
    for (int i = 0; i < 8; i++) stage_start_class[i] = 0;
    for (int i = 0; i < 4; i++) begin
      stage_port[i] = 0;
      stage_class[i] = 0;
      stage_length[i] = 0;
      stage_report_queue[i] = 0;
      stage_report_cells[i] = 0;
    end
  endtask

  task automatic stage(input int pipe, input int port, input int class_index, input int length);
    stage_valid[pipe]  = 1'b1;
    stage_port[pipe]   = port;
    stage_class[pipe]  = class_index;
    stage_length[pipe] = length;
  endtask

  task automatic apply_decision_events();
    start_req = stage_start_req;
    for (int i = 0; i < 8; i++) start_class[i*3+:3] = 3'(stage_start_class[i]);
    report_valid = stage_report;
    for (int i = 0; i < 4; i++) begin
      report_queue[i*6+:6] = 6'(stage_report_queue[i]);
      report_cells[i*7+:7] = 7'(stage_report_cells[i]);
    end
  endtask

  task automatic clear_decision_events();
    start_req = '0;
    report_valid = '0;
  endtask

  // run the staged arrivals through handshake, decision and verdict
  task automatic arrive();
    @(negedge clk);
    desc_valid = stage_valid;
    for (int i = 0; i < 4; i++) begin
      desc_port[i*3+:3] = 3'(stage_port[i]);
      desc_class[i*3+:3] = 3'(stage_class[i]);
      desc_length[i*14+:14] = 14'(stage_length[i]);
    end
    check((threshold_mode ? dt_desc_ready : po_desc_ready) == 4'hF, "descriptor ready");
    @(posedge clk);
    @(negedge clk);
    desc_valid = '0;
    apply_decision_events();
    #1;
    seen_admit   = threshold_mode ? dt_adm_valid : po_adm_valid;
    seen_claim   = threshold_mode ? dt_claim_valid : po_claim_valid;
    seen_surplus = po_surplus_valid;
    seen_grant   = threshold_mode ? dt_start_grant : po_start_grant;
    check((threshold_mode ? dt_stat_valid : po_stat_valid) == stage_valid, "statistics valid");
    for (int i = 0; i < 4; i++)
      seen_stat_code[i] = threshold_mode ? dt_stat_code[i*3+:3] : po_stat_code[i*3+:3];
    for (int i = 0; i < 4; i++) begin
      seen_claim_port[i] = po_claim_port[i*3+:3];
      seen_surplus_cells[i] = po_surplus_cells[i*7+:7];
      for (int c = 0; c < 8; c++) seen_take[i][c] = po_claim_take[(i*8+c)*7+:7];
    end
    @(posedge clk);
    @(negedge clk);
    clear_decision_events();
    for (int i = 0; i < 4; i++) begin
      check((threshold_mode ? dt_verdict_valid[i] : po_verdict_valid[i]) == stage_valid[i],
            $sformatf("verdict valid on pipe %0d", i));
      seen_code[i]  = threshold_mode ? dt_verdict_code[i*3+:3] : po_verdict_code[i*3+:3];
      seen_port[i]  = threshold_mode ? dt_verdict_port[i*3+:3] : po_verdict_port[i*3+:3];
      seen_class[i] = threshold_mode ? dt_verdict_class[i*3+:3] : po_verdict_class[i*3+:3];
      if (stage_valid[i]) begin
        expect_int(seen_stat_code[i], seen_code[i], $sformatf("statistics code on pipe %0d", i));
        check(seen_admit[i] == (seen_code[i] <= PUSHOUT), $sformatf("admission on pipe %0d", i));
        check(seen_claim[i] == (seen_code[i] == PUSHOUT), $sformatf("claim on pipe %0d", i));
        if (seen_claim[i])
          expect_int(seen_claim_port[i], seen_port[i], $sformatf("claim port on pipe %0d", i));
      end
    end
    @(negedge clk);
    clear_stage();
  endtask

  // one arrival on pipe 0 with its expected verdict
  task automatic single(input int port, input int class_index, input int length, input int code,
                        input string what);
    clear_stage();
    stage(0, port, class_index, length);
    arrive();
    expect_int(seen_code[0], code, {what, " verdict"});
  endtask

  // admit and commit a packet of the given cells
  task automatic fill(input int port, input int class_index, input int cells);
    single(port, class_index, cells * 128, ADMIT, $sformatf("fill %0d/%0d", port, class_index));
    @(negedge clk);
    commit_valid = 4'b0001;
    commit_queue[5:0] = 6'(port * 8 + class_index);
    commit_cells[6:0] = 7'(cells);
    @(negedge clk);
    commit_valid = '0;
  endtask

  // fill one queue with whole packets
  task automatic fill_queue(input int port, input int class_index, input int cells);
    int rest = cells;
    while (rest > 0) begin
      fill(port, class_index, rest > 72 ? 72 : rest);
      rest -= 72;
    end
  endtask

  task automatic settle();
    repeat (6) @(negedge clk);
  endtask

  task automatic reset_block(input bit threshold);
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    threshold_mode = threshold;
    csr_resv = '0;
    csr_alpha = '0;
    head_valid = '0;
    head_cells = '0;
    clear_stage();
    clear_decision_events();
    repeat (3) @(negedge clk);
    check(po_desc_ready == 4'h0 && dt_desc_ready == 4'h0, "ready low in reset");
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check(po_desc_ready == 4'h0, "ready low before initialization ends");
    init_done = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic expect_take(input int pipe, input int takes[8], input string what);
    for (int c = 0; c < 8; c++)
      expect_int(seen_take[pipe][c], takes[c], $sformatf("%s take class %0d", what, c));
  endtask

  // tests
  task automatic test_plain();
    reset_block(0);
    expect_int(free_count(), NUM_CELLS, "free count after reset");
    single(2, 3, 1000, ADMIT, "plain admit");
    check(seen_admit == 4'b0001 && seen_claim == 4'b0000, "plain admit outputs");
    expect_int(free_count(), NUM_CELLS - 8, "free count after plain admit");
    expect_int(queue_len(19), 8, "queue length after plain admit");
    expect_int(port_len(2), 8, "port length after plain admit");
    expect_int(queue_elig(19), 0, "uncommitted cells not eligible");
    expect_int(seen_port[0] + seen_class[0], 0, "victim fields of an admit");

    // an uncommitted packet never starts
    head_valid[19] = 1'b1;
    head_cells[19*7+:7] = 7'd8;
    settle();
    check(!po_nonempty[19], "uncommitted head not flagged");
    clear_stage();
    stage_start_req[2]   = 1'b1;
    stage_start_class[2] = 3;
    arrive();
    check(seen_grant == 8'h00, "uncommitted head not started");

    // committed, it starts and leaves the counts
    @(negedge clk);
    commit_valid = 4'b0100;
    commit_queue[2*6+:6] = 6'd19;
    commit_cells[2*7+:7] = 7'd8;
    @(negedge clk);
    commit_valid = '0;
    expect_int(queue_elig(19), 8, "commit makes cells eligible");
    settle();
    check(po_nonempty[19], "committed head flagged");
    clear_stage();
    stage_start_req[2]   = 1'b1;
    stage_start_class[2] = 3;
    arrive();
    check(seen_grant == 8'h04, "committed head started");
    expect_int(queue_len(19), 0, "start empties the queue");
    expect_int(port_len(2), 0, "start empties the port");
    head_valid[19] = 1'b0;
  endtask

  task automatic test_malformed();
    reset_block(0);
    single(1, 1, 0, MALFORMED, "length 0");
    single(1, 1, 9217, MALFORMED, "length 9217");
    expect_int(free_count(), NUM_CELLS, "malformed takes no cells");
    expect_int(queue_len(9), 0, "malformed leaves the queue");
    single(1, 1, 9216, ADMIT, "length 9216");
    expect_int(free_count(), NUM_CELLS - 72, "9216 bytes take 72 cells");
    single(1, 1, 129, ADMIT, "length 129");
    expect_int(queue_len(9), 74, "129 bytes take 2 cells");
  endtask

  task automatic test_ready();
    reset_block(0);
    @(negedge clk);
    tree_afull = 1'b1;
    @(negedge clk);
    expect_int(po_desc_ready, 0, "ready falls after tree_afull");
    tree_afull = 1'b0;
    @(negedge clk);
    expect_int(po_desc_ready, 4'hF, "ready returns");
  endtask

  task automatic test_longest_port();
    int takes[8];
    reset_block(0);
    fill_queue(1, 0, 216);
    fill_queue(1, 1, 216);
    fill_queue(2, 0, 360);
    fill_queue(3, 0, 232);
    settle();
    expect_int(free_count(), 0, "buffer full");
    expect_int(queue_elig(8), 216, "committed cells eligible");

    single(0, 5, 1280, PUSHOUT, "full buffer push-out");
    expect_int(seen_port[0], 1, "victim is the longest port");
    expect_int(seen_class[0], 0, "victim class is the lowest");
    takes = '{10, 0, 0, 0, 0, 0, 0, 0};
    expect_take(0, takes, "full buffer push-out");
    expect_int(claim(8), 10, "claim recorded");
    check(po_claim_pending[8] && !po_claim_pending[9], "claim pending flags");
    expect_int(queue_len(8), 206, "claimed cells leave the victim length");
    expect_int(queue_elig(8), 206, "claimed cells leave the victim eligible");
    expect_int(port_len(1), 422, "victim port length");
    expect_int(queue_len(5), 10, "arrival length");
    expect_int(free_count(), 0, "free count after a push-out from zero");

    // own port with no lower class
    single(1, 0, 128, DROP_POLICY, "own port with class 0");
    expect_int(port_len(1), 422, "drop changes nothing");
    single(1, 1, 128, PUSHOUT, "own port with a lower class");
    expect_int(seen_port[0], 1, "own port victim");
    expect_int(seen_class[0], 0, "own port victim class");
    expect_int(claim(8), 11, "claim grows");
    expect_int(queue_len(9), 217, "arrival counted on its own port");

    // surplus of reports, two in one cycle on the same queue
    clear_stage();
    stage_report = 4'b0011;
    stage_report_queue[0] = 8;
    stage_report_cells[0] = 6;
    stage_report_queue[1] = 8;
    stage_report_cells[1] = 72;
    arrive();
    check(seen_surplus == 4'b0010, "surplus only on the lane that overshoots");
    expect_int(seen_surplus_cells[1], 67, "surplus of the second report");
    expect_int(claim(8), 0, "claim covered");
    check(!po_claim_pending[8], "claim pending clears");
    expect_int(queue_len(8), 205 - 67, "surplus leaves the length");
    expect_int(queue_elig(8), 205 - 67, "surplus leaves the eligible cells");
    expect_int(port_len(1), 422 - 67, "surplus leaves the port length");
    expect_int(int'(u_admit.pending_claimed_reg), 11, "claimed cells wait for their frees");

    // eviction frees pay the claims first
    @(negedge clk);
    credit_evict = 5'd8;
    @(negedge clk);
    expect_int(free_count(), 0, "first frees pay the claims");
    credit_evict   = 5'd16;
    credit_dequeue = 5'd3;
    @(negedge clk);
    expect_int(free_count(), 16 - 3 + 3, "rest of the frees reach the free count");
    credit_evict   = 5'd0;
    credit_dequeue = 5'd0;
    @(negedge clk);
    expect_int(int'(u_admit.pending_claimed_reg), 0, "claims paid");
  endtask

  task automatic test_ties();
    reset_block(0);
    fill_queue(2, 0, 328);
    fill_queue(5, 0, 328);
    fill_queue(6, 0, 328);
    fill_queue(0, 0, 40);
    settle();
    expect_int(free_count(), 0, "buffer full");
    single(3, 0, 100, PUSHOUT, "three ports tied");
    expect_int(seen_port[0], 2, "tie goes to the lower index");
    single(5, 4, 100, PUSHOUT, "arrival counted on its own port");
    expect_int(seen_port[0], 5, "own port wins with the arrival counted");
    expect_int(seen_class[0], 0, "own port class below the arrival");
    single(6, 0, 100, DROP_POLICY, "own port, nothing below");
    expect_int(port_len(6), 328, "drop leaves the port");
  endtask

  task automatic test_two_classes();
    int takes[8];
    reset_block(0);
    fill_queue(4, 0, 30);
    fill_queue(4, 1, 72);
    fill_queue(4, 2, 216);
    fill_queue(0, 0, 288);
    fill_queue(1, 0, 288);
    fill_queue(2, 0, 130);
    settle();
    expect_int(free_count(), 0, "buffer full");
    single(7, 7, 9216, PUSHOUT, "9216 bytes from two classes");
    expect_int(seen_port[0], 4, "victim port");
    expect_int(seen_class[0], 0, "lowest class with a take");
    takes = '{30, 42, 0, 0, 0, 0, 0, 0};
    expect_take(0, takes, "9216 bytes");
    expect_int(claim(32), 30, "claim on class 0");
    expect_int(claim(33), 42, "claim on class 1");
    expect_int(queue_elig(33), 30, "class 1 eligible after the claim");
    expect_int(queue_len(63), 72, "arrival length");
  endtask

  task automatic test_same_cycle();
    int takes[8];
    reset_block(0);
    fill_queue(3, 0, 288);
    fill_queue(3, 1, 144);
    fill_queue(1, 0, 360);
    fill_queue(0, 0, 232);
    settle();
    expect_int(free_count(), 0, "buffer full");
    clear_stage();
    stage(0, 5, 0, 9216);
    stage(1, 1, 2, 1);
    stage(2, 3, 1, 1280);
    stage(3, 0, 0, 9216);
    arrive();
    expect_int(seen_code[0], PUSHOUT, "pipe 0 verdict");
    expect_int(seen_port[0], 3, "pipe 0 victim port");
    expect_int(seen_code[1], PUSHOUT, "pipe 1 verdict");
    expect_int(seen_port[1], 1, "pipe 1 sees pipe 0 and its own cell");
    expect_int(seen_code[2], PUSHOUT, "pipe 2 verdict");
    expect_int(seen_port[2], 3, "pipe 2 on its own port");
    expect_int(seen_code[3], PUSHOUT, "pipe 3 verdict");
    expect_int(seen_port[3], 1, "pipe 3 tie to the lower index");
    takes = '{72, 0, 0, 0, 0, 0, 0, 0};
    expect_take(0, takes, "pipe 0");
    takes = '{1, 0, 0, 0, 0, 0, 0, 0};
    expect_take(1, takes, "pipe 1");
    takes = '{10, 0, 0, 0, 0, 0, 0, 0};
    expect_take(2, takes, "pipe 2");
    takes = '{72, 0, 0, 0, 0, 0, 0, 0};
    expect_take(3, takes, "pipe 3");
    expect_int(claim(24), 82, "claims on port 3");
    expect_int(claim(8), 73, "claims on port 1");
    expect_int(port_len(0), 304, "port 0 length");
    expect_int(port_len(1), 288, "port 1 length");
    expect_int(port_len(3), 360, "port 3 length");
    expect_int(port_len(5), 72, "port 5 length");
    expect_int(free_count(), 0, "free count");

    // four arrivals to the longest port itself
    clear_stage();
    for (int pipe = 0; pipe < 4; pipe++) stage(pipe, 3, 7, 100);
    arrive();
    for (int pipe = 0; pipe < 4; pipe++) begin
      expect_int(seen_code[pipe], PUSHOUT, $sformatf("pipe %0d to the longest port", pipe));
      expect_int(seen_port[pipe] * 8 + seen_class[pipe], 24, $sformatf("pipe %0d victim", pipe));
    end
    expect_int(claim(24), 86, "four more claims");
    expect_int(queue_len(31), 4, "four arrivals counted");
    expect_int(port_len(3), 360, "port 3 length unchanged");
  endtask

  task automatic test_start_wins();
    int takes[8];
    reset_block(0);
    fill_queue(6, 0, 20);
    fill_queue(6, 1, 300);
    fill_queue(0, 0, 288);
    fill_queue(1, 0, 288);
    fill_queue(2, 0, 128);
    settle();
    expect_int(free_count(), 0, "buffer full");
    head_valid[48] = 1'b1;
    head_cells[48*7+:7] = 7'd20;
    head_valid[49] = 1'b1;
    head_cells[49*7+:7] = 7'd72;
    settle();
    check(po_nonempty[48] && po_nonempty[49], "nonempty flags");

    clear_stage();
    stage(0, 2, 0, 640);
    stage_start_req[6]   = 1'b1;
    stage_start_class[6] = 0;
    arrive();
    check(seen_grant[6], "dequeue start granted");
    expect_int(seen_code[0], PUSHOUT, "claim moves past the started queue");
    expect_int(seen_port[0], 6, "victim port after the start");
    expect_int(seen_class[0], 1, "victim class moves up");
    takes = '{0, 5, 0, 0, 0, 0, 0, 0};
    expect_take(0, takes, "start wins");
    expect_int(queue_len(48), 0, "started packet leaves the length");
    expect_int(queue_elig(48), 0, "started packet leaves the eligible cells");
    expect_int(claim(48), 0, "no claim on the started queue");
    expect_int(claim(49), 5, "claim on the next class");
    head_valid[48] = 1'b0;

    // head within the eligible cells starts
    settle();
    check(po_nonempty[49], "72-cell head within the eligible cells");
    clear_stage();
    stage_start_req[6]   = 1'b1;
    stage_start_class[6] = 1;
    arrive();
    check(seen_grant[6], "head within the eligible cells starts");
    settle();
    expect_int(queue_elig(49), 300 - 5 - 72, "eligible after the start");

    // a fully claimed head is held back
    head_valid[40] = 1'b1;
    head_cells[40*7+:7] = 7'd1;
    settle();
    check(!po_nonempty[40], "claimed head not flagged");
    clear_stage();
    stage_start_req[5]   = 1'b1;
    stage_start_class[5] = 0;
    arrive();
    check(!seen_grant[5], "claimed head not started");
    head_valid[40] = 1'b0;
  endtask

  task automatic test_reservation_clamp();
    reset_block(0);
    csr_resv[3*17+:17] = 17'd64;
    for (int port = 1; port < 8; port++) fill_queue(port, 3, 72);
    fill_queue(1, 0, 456);
    settle();
    expect_int(free_count(), 64, "free count 64");
    expect_int(po_resv_unused, 64, "held-back total 64");
    single(0, 3, 9216, PUSHOUT, "72 cells against 64 visible");
    expect_int(seen_port[0], 1, "clamp victim port");
    expect_int(seen_take[0][0], 8, "claim covers the rest");
    expect_int(free_count(), 0, "free count never negative");
  endtask

  task automatic test_overshoot();
    int takes[8];
    reset_block(0);
    csr_resv[0*17+:17] = 17'd20;
    fill_queue(2, 0, 100);
    fill_queue(2, 1, 50);
    for (int port = 0; port < 7; port++) if (port != 2) fill_queue(port, 0, 141);
    fill_queue(7, 0, 28);
    settle();
    expect_int(free_count(), 0, "buffer full");
    single(7, 5, 1920, PUSHOUT, "reserved class offers past the overshoot");
    expect_int(seen_port[0], 2, "overshoot victim port");
    takes = '{9, 6, 0, 0, 0, 0, 0, 0};
    expect_take(0, takes, "overshoot");
    single(7, 5, 9216, DROP_POLICY, "reserved queue protected");
    expect_int(queue_len(0), 141, "reserved queue keeps its reservation and overshoot");
    expect_int(queue_len(16), 91, "reserved victim after its claim");
  endtask

  task automatic test_threshold();
    reset_block(1);
    csr_resv[2*17+:17] = 17'd100;
    csr_alpha[2*4+:4]  = -4'sd4;
    csr_alpha[0*4+:4]  = -4'sd2;
    csr_alpha[1*4+:4]  = 4'sd2;
    settle();
    expect_int(dt_resv_unused, 800, "held-back total");
    single(0, 2, 9216, ADMIT, "within the reservation");
    settle();
    single(0, 2, 9216, DROP_THRESHOLD, "past the reservation and F/16");
    single(1, 0, 9216, ADMIT, "within F/4");
    single(1, 0, 9216, ADMIT, "still within F/4");
    single(1, 0, 9216, DROP_THRESHOLD, "past F/4");
    expect_int(free_count(), 808, "threshold free count");
    single(2, 1, 9216, ADMIT, "within 4F");
    single(3, 1, 9216, DROP_THRESHOLD, "visible free count too small");
    expect_int(free_count(), 736, "threshold free count at the end");
    check(dt_claim_pending == '0, "no claims in the threshold build");
  endtask

  initial begin
    clear_stage();
    test_plain();
    test_malformed();
    test_ready();
    test_longest_port();
    test_ties();
    test_two_classes();
    test_same_cycle();
    test_start_wins();
    test_reservation_clamp();
    test_overshoot();
    test_threshold();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_admit failed");
    $finish;
  end

endmodule
