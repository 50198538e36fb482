module tb_decision #(
    parameter int NUM_CELLS = 256,
    parameter int READ_LATENCY = 4,
    parameter int PUSHOUT = 1,
    parameter int RANDOM_PHASES = 48,
    parameter int PHASE_CYCLES = 1500
);

  localparam int CW = $clog2(NUM_CELLS);
  localparam int NW = CW + 1;

  // knobs and queries of the C harness
  localparam int KNOB_ARRIVAL = 0;
  localparam int KNOB_PORTS = 1;
  localparam int KNOB_BALANCE_PORTS = 2;
  localparam int KNOB_CLASSES = 3;
  localparam int KNOB_BALANCE_CLASSES = 4;
  localparam int KNOB_ONE_CELL = 5;
  localparam int KNOB_JUMBO = 6;
  localparam int KNOB_MALFORMED = 7;
  localparam int KNOB_MAX_LENGTH = 8;
  localparam int KNOB_APPEND = 9;
  localparam int KNOB_APPEND_DELAY = 10;
  localparam int KNOB_REQUEST = 11;
  localparam int KNOB_DEQUEUE_READY = 12;
  localparam int KNOB_EVICT = 13;
  localparam int KNOB_EVICT_DELAY = 14;
  localparam int KNOB_SPLICE_DELAY = 15;
  localparam int KNOB_RESV_WRITE = 16;
  localparam int KNOB_AFULL = 17;
  localparam int KNOB_HOT_QUEUE = 18;
  localparam int KNOB_HOT_SHARE = 19;
  localparam int KNOB_RANDOM = 20;
  localparam int KNOB_REQUEST_CLASSES = 21;
  localparam int KNOB_HEAD_BUSY = 22;

  localparam int QUERY_QUEUE_LEN = 0;
  localparam int QUERY_QUEUE_ELIG = 1;
  localparam int QUERY_WINDOW_COUNT = 2;
  localparam int QUERY_BEYOND = 3;
  localparam int QUERY_PORT_LEN = 4;
  localparam int QUERY_FREE = 5;
  localparam int QUERY_PENDING = 6;
  localparam int QUERY_PUSHOUTS = 7;
  localparam int QUERY_BEYOND_DECISIONS = 8;
  localparam int QUERY_SURPLUS_REUSE = 9;
  localparam int QUERY_MEETING_SAME = 10;
  localparam int QUERY_MEETING_NEXT = 11;
  localparam int QUERY_STARTS = 12;
  localparam int QUERY_EMPTY_STARTS = 13;
  localparam int QUERY_DECISIONS = 14;
  localparam int QUERY_PORT_TIES = 15;
  localparam int QUERY_CLASS_TIES = 16;
  localparam int QUERY_WINDOW_BIN = 17;
  localparam int QUERY_RESV_DECISIONS = 18;
  localparam int QUERY_EVICTIONS = 19;
  localparam int QUERY_LONG_HEAD = 20;
  localparam int QUERY_DROPS = 21;
  localparam int QUERY_IDLE = 22;
  localparam int QUERY_REQUEST_OPEN = 23;
  localparam int QUERY_NAMED_BELOW = 24;
  localparam int QUERY_HELD_STARTS = 25;
  localparam int QUERY_REGION_STARTS = 26;
  localparam int QUERY_REGION_GRANTS = 27;
  localparam int QUERY_CLAIM_RUNS = 28;
  localparam int QUERY_THRESHOLD_DROPS = 29;
  localparam int QUERY_ALPHA_DECISIONS = 30;
  localparam int QUERY_SAME_CYCLE_COMMITS = 31;
  localparam int QUERY_FALLOFF_REGION = 32;
  localparam int QUERY_OUTSTANDING_OFFERS = 33;
  localparam int QUERY_EDGE_STARTS = 34;
  localparam int QUERY_NAMED_HEAD_ANSWERS = 35;
  localparam int QUERY_NAMED_HEAD_WAITS = 36;
  localparam int QUERY_TRACK_COUNT = 37;
  localparam int QUERY_TRACK_BIN = 38;
  localparam int QUERY_CREDITS = 39;
  localparam int QUERY_CREDITED_CLAIMS = 40;

  // bins of QUERY_TRACK_BIN
  localparam int BIN_FULL_CLAIM = 0;
  localparam int BIN_FALLOFF = 1;
  localparam int BIN_REFILL = 2;
  localparam int BIN_REFILLED_CLAIM = 3;
  localparam int BIN_BEYOND_DROP = 4;
  localparam int BIN_START_BELOW = 5;
  localparam int TRACK_BINS = 6;

  import "DPI-C" function void tb_decision_init(
    input int cells,
    input int latency,
    input int seed,
    input int pushout
  );
  import "DPI-C" function void tb_decision_reset(input int cycle);
  import "DPI-C" function void tb_decision_knob(
    input int knob,
    input int value
  );
  import "DPI-C" function void tb_decision_push_descriptor(
    input int pipe,
    input int port,
    input int cls,
    input int length
  );
  import "DPI-C" function void tb_decision_push_request(
    input int port,
    input int cls,
    input int cycle
  );
  import "DPI-C" function int tb_decision_query(
    input int what,
    input int index
  );
  import "DPI-C" function int tb_decision_passed();
  import "DPI-C" function int tb_decision_failed();
  import "DPI-C" function void tb_decision_plan(input int cycle);
  import "DPI-C" function int tb_decision_descriptor(
    input  int pipe,
    output int port,
    output int cls,
    output int length
  );
  import "DPI-C" function int tb_decision_append(
    input  int pipe,
    output int queue_index,
    output int length,
    output int cell0,
    output int last
  );
  import "DPI-C" function int tb_decision_report(
    input  int lane,
    output int queue_index,
    output int beyond,
    output int covered,
    output int surplus
  );
  import "DPI-C" function int tb_decision_request(
    input  int port,
    output int cls
  );
  import "DPI-C" function int tb_decision_dequeue(
    input  int port,
    output int ready,
    output int empty
  );
  import "DPI-C" function int tb_decision_head(
    input  int queue_index,
    output int cells
  );
  import "DPI-C" function int tb_decision_resv(input int cls);
  import "DPI-C" function int tb_decision_alpha(input int cls);
  import "DPI-C" function int tb_decision_tree_afull();
  import "DPI-C" function int tb_decision_claim_afull();
  import "DPI-C" function void tb_decision_seen_ready(input int ready);
  import "DPI-C" function void tb_decision_seen_verdict(
    input int pipe,
    input int valid,
    input int code,
    input int port,
    input int cls
  );
  import "DPI-C" function void tb_decision_seen_admission(
    input int pipe,
    input int valid,
    input int queue_index,
    input int cells,
    input int length
  );
  import "DPI-C" function void tb_decision_seen_stat(
    input int pipe,
    input int valid,
    input int queue_index,
    input int code
  );
  import "DPI-C" function void tb_decision_seen_claim(
    input int pipe,
    input int valid,
    input int port
  );
  import "DPI-C" function void tb_decision_seen_claim_class(
    input int pipe,
    input int cls,
    input int named,
    input int beyond,
    input int first,
    input int seq
  );
  import "DPI-C" function void tb_decision_seen_decision_queue(
    input int queue_index,
    input int len,
    input int elig,
    input int pops,
    input int region_open,
    input int region_cells
  );
  import "DPI-C" function void tb_decision_seen_decision_port(
    input int port,
    input int len
  );
  import "DPI-C" function void tb_decision_seen_decision_free(input int free_cells);
  import "DPI-C" function void tb_decision_seen_decision_claim(
    input int pipe,
    input int valid,
    input int port
  );
  import "DPI-C" function void tb_decision_seen_decision_taken(
    input int pipe,
    input int cls,
    input int taken
  );
  import "DPI-C" function void tb_decision_seen_start(
    input int port,
    input int grant,
    input int empty,
    input int valid,
    input int queue_index,
    input int cells,
    input int window
  );
  import "DPI-C" function void tb_decision_seen_free(input int free_cells);
  import "DPI-C" function void tb_decision_seen_queue(
    input int queue_index,
    input int len,
    input int elig,
    input int window_count,
    input int beyond_open,
    input int commit_seq,
    input int nonempty,
    input int resv_own
  );
  import "DPI-C" function void tb_decision_seen_window(
    input int queue_index,
    input int entry,
    input int cells,
    input int first
  );
  import "DPI-C" function void tb_decision_seen_port(
    input int port,
    input int len
  );
  import "DPI-C" function void tb_decision_seen_resv_total(input int total);
  import "DPI-C" function int tb_decision_cycle(input int cycle);
  import "DPI-C" function int tb_decision_finish();
  import "DPI-C" function void tb_decision_fail(input string text);
  import "DPI-C" function void tb_decision_pass();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;

  always #5 clk = ~clk;

  // stimulus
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

  // admission outputs
  wire [3:0] desc_ready;
  wire [3:0] verdict_valid;
  wire [11:0] verdict_code;
  wire [11:0] verdict_port;
  wire [11:0] verdict_class;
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
  wire [3:0] adm_valid;
  wire [23:0] adm_queue;
  wire [27:0] adm_cells;
  wire [55:0] adm_length;
  wire [3:0] adm_claim_valid;
  wire [11:0] adm_claim_port;
  wire [4*8*5-1:0] adm_claim_named;
  wire [4*8*7-1:0] adm_claim_beyond;
  wire [4*8*CW-1:0] adm_claim_first;
  wire [4*8*16-1:0] adm_claim_seq;
  wire [NW-1:0] adm_free_count;
  wire [3:0] adm_stat_valid;
  wire [23:0] adm_stat_queue;
  wire [11:0] adm_stat_code;

  // occupancy outputs
  wire [7:0] start_grant;
  wire [7:0] start_empty;
  wire [7:0] start_valid;
  wire [47:0] start_queue;
  wire [55:0] start_cells;
  wire [7:0] start_window;
  wire [64*NW-1:0] queue_len;
  wire [64*NW-1:0] queue_elig;
  wire [8*NW-1:0] port_len;
  wire [64*16*7-1:0] window_cells;
  wire [64*16*CW-1:0] window_first;
  wire [64*5-1:0] window_count;
  wire [63:0] beyond_open = u_occupancy.beyond_open;
  wire [64*16-1:0] commit_seq;
  wire [8:0] report_credit;
  wire [3:0] credit_valid;
  wire [23:0] credit_queue;
  wire [27:0] credit_cells;
  wire [NW-1:0] resv_total;
  wire [64*NW-1:0] resv_own;
  wire [63:0] queue_nonempty;

  sbm_admit #(
      .NUM_CELLS   (NUM_CELLS),
      .PUSHOUT     (PUSHOUT),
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
      .occ_start_valid       (start_valid),
      .occ_start_queue       (start_queue),
      .occ_start_cells       (start_cells),
      .occ_start_window      (start_window),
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
      .occ_credit_valid (credit_valid),
      .occ_credit_queue (credit_queue),
      .occ_credit_cells (credit_cells),
      .lm_head_valid    (head_valid),
      .lm_head_cells    (head_cells),
      .dq_start_req     (start_req),
      .dq_start_class   (start_class),
      .occ_start_grant  (start_grant),
      .occ_start_empty  (start_empty),
      .occ_start_valid  (start_valid),
      .occ_start_queue  (start_queue),
      .occ_start_cells  (start_cells),
      .occ_start_window (start_window),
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

  int cycle = 0;
  int seed;

  task automatic check(input bit condition, input string what);
    if (condition) tb_decision_pass();
    else tb_decision_fail(what);
  endtask

  // drive the inputs that the harness planned for this cycle
  task automatic drive();
    int port, cls, length, queue, cell0, last, beyond, covered, surplus, ready, empty, cells;
    for (int pipe = 0; pipe < 4; pipe++) begin
      desc_valid[pipe] = 1'(tb_decision_descriptor(pipe, port, cls, length));
      desc_port[pipe*3+:3] = 3'(port);
      desc_class[pipe*3+:3] = 3'(cls);
      desc_length[pipe*14+:14] = 14'(length);
      append_valid[pipe] = 1'(tb_decision_append(pipe, queue, length, cell0, last));
      append_last[pipe] = 1'(last);
      append_queue[pipe*6+:6] = 6'(queue);
      append_length[pipe*14+:14] = 14'(length);
      append_cell0[pipe*CW+:CW] = CW'(cell0);
    end
    for (int lane = 0; lane < 4; lane++) begin
      report_valid[lane] = 1'(tb_decision_report(lane, queue, beyond, covered, surplus));
      report_queue[lane*6+:6] = 6'(queue);
      report_beyond[lane] = 1'(beyond);
      report_covered[lane*7+:7] = 7'(covered);
      report_surplus[lane*7+:7] = 7'(surplus);
    end
    for (int p = 0; p < 8; p++) begin
      start_req[p] = 1'(tb_decision_request(p, cls));
      start_class[p*3+:3] = 3'(cls);
      deq_valid[p] = 1'(tb_decision_dequeue(p, ready, empty));
      deq_ready[p] = 1'(ready);
      deq_empty[p] = 1'(empty);
    end
    for (int q = 0; q < 64; q++) begin
      head_valid[q] = 1'(tb_decision_head(q, cells));
      head_cells[q*7+:7] = 7'(cells);
    end
    for (int c = 0; c < 8; c++) begin
      csr_resv[c*17+:17] = 17'(tb_decision_resv(c));
      csr_alpha[c*4+:4]  = 4'(tb_decision_alpha(c));
    end
    tree_afull  = 1'(tb_decision_tree_afull());
    claim_afull = 1'(tb_decision_claim_afull());
  endtask

  // hand what the block shows in this cycle to the harness
  task automatic observe();
    tb_decision_seen_ready(int'(desc_ready));
    for (int pipe = 0; pipe < 4; pipe++) begin
      tb_decision_seen_verdict(pipe, int'(verdict_valid[pipe]), int'(verdict_code[pipe*3+:3]),
                               int'(verdict_port[pipe*3+:3]), int'(verdict_class[pipe*3+:3]));
      tb_decision_seen_admission(pipe, int'(adm_valid[pipe]), int'(adm_queue[pipe*6+:6]),
                                 int'(adm_cells[pipe*7+:7]), int'(adm_length[pipe*14+:14]));
      tb_decision_seen_stat(pipe, int'(adm_stat_valid[pipe]), int'(adm_stat_queue[pipe*6+:6]),
                            int'(adm_stat_code[pipe*3+:3]));
      tb_decision_seen_claim(pipe, int'(adm_claim_valid[pipe]), int'(adm_claim_port[pipe*3+:3]));
      for (int c = 0; c < 8; c++) begin
        tb_decision_seen_claim_class(pipe, c, int'(adm_claim_named[(pipe*8+c)*5+:5]),
                                     int'(adm_claim_beyond[(pipe*8+c)*7+:7]),
                                     int'(adm_claim_first[(pipe*8+c)*CW+:CW]),
                                     int'(adm_claim_seq[(pipe*8+c)*16+:16]));
      end
    end
    for (int p = 0; p < 8; p++) begin
      tb_decision_seen_start(p, int'(start_grant[p]), int'(start_empty[p]), int'(start_valid[p]),
                             int'(start_queue[p*6+:6]), int'(start_cells[p*7+:7]),
                             int'(start_window[p]));
      tb_decision_seen_port(p, int'(port_len[p*NW+:NW]));
    end
    tb_decision_seen_free(int'(adm_free_count));
    tb_decision_seen_decision_free(int'(dec_free));
    for (int pipe = 0; pipe < 4; pipe++) begin
      tb_decision_seen_decision_claim(pipe, int'(dec_claim_valid[pipe]),
                                      int'(dec_claim_port[pipe*3+:3]));
      for (int c = 0; c < 8; c++)
      tb_decision_seen_decision_taken(pipe, c, int'(dec_claim_taken[(pipe*8+c)*8+:8]));
    end
    for (int p = 0; p < 8; p++) tb_decision_seen_decision_port(p, int'(dec_port_len[p*NW+:NW]));
    for (int q = 0; q < 64; q++)
      tb_decision_seen_decision_queue(q, int'(dec_queue_len[q*NW+:NW]),
                                      int'(dec_queue_elig[q*NW+:NW]), int'(dec_window_pops[q*5+:5]),
                                      int'(dec_region_open[q]), int'(dec_region_cells[q*9+:9]));
    tb_decision_seen_resv_total(int'(resv_total));
    for (int q = 0; q < 64; q++) begin
      int count;
      count = int'(window_count[q*5+:5]);
      tb_decision_seen_queue(q, int'(queue_len[q*NW+:NW]), int'(queue_elig[q*NW+:NW]), count,
                             int'(beyond_open[q]), int'(commit_seq[q*16+:16]),
                             int'(queue_nonempty[q]), int'(resv_own[q*NW+:NW]));
      for (int entry = 0; entry < count && entry < 16; entry++)
      tb_decision_seen_window(q, entry, int'(window_cells[(q*16+entry)*7+:7]),
                              int'(window_first[(q*16+entry)*CW+:CW]));
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    tb_decision_plan(cycle);
    drive();
    #1;
    observe();
    void'(tb_decision_cycle(cycle));
  endtask

  task automatic steps(input int count);
    repeat (count) step();
  endtask

  task automatic clear_inputs();
    desc_valid = '0;
    append_valid = '0;
    append_last = '0;
    report_valid = '0;
    head_valid = '0;
    start_req = '0;
    deq_valid = '0;
    deq_ready = '0;
    deq_empty = '0;
    csr_resv = '0;
    csr_alpha = '0;
    tree_afull = 1'b0;
    claim_afull = 1'b0;
  endtask

  task automatic quiet_knobs();
    tb_decision_knob(KNOB_RANDOM, 0);
    tb_decision_knob(KNOB_ARRIVAL, 0);
    tb_decision_knob(KNOB_APPEND, 100);
    tb_decision_knob(KNOB_APPEND_DELAY, 0);
    tb_decision_knob(KNOB_DEQUEUE_READY, 100);
    tb_decision_knob(KNOB_EVICT, 100);
    tb_decision_knob(KNOB_EVICT_DELAY, 0);
    tb_decision_knob(KNOB_SPLICE_DELAY, 0);
    tb_decision_knob(KNOB_AFULL, 0);
    tb_decision_knob(KNOB_HOT_QUEUE, -1);
    tb_decision_knob(KNOB_RESV_WRITE, 0);
    tb_decision_knob(KNOB_HEAD_BUSY, 1);
  endtask

  // reset both units and the harness, then take descriptors from the next cycle
  task automatic reset_block();
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    init_done = 1'b0;
    clear_inputs();
    repeat (3) begin
      @(negedge clk);
      cycle++;
    end
    check(desc_ready == 4'h0, "s_desc_ready low in reset");
    tb_decision_reset(cycle);
    quiet_knobs();
    rst_n = 1'b1;
    @(negedge clk);
    cycle++;
    check(desc_ready == 4'h0, "s_desc_ready low until the initialization ends");
    init_done = 1'b1;
  endtask

  // until everything presented is decided, committed, claimed and answered
  task automatic settle(input int limit = 2000);
    int waited = 0;
    while (!query(
        QUERY_IDLE
    ) && waited < limit) begin
      step();
      waited++;
    end
    check(waited < limit, $sformatf("traffic settles within %0d cycles", limit));
    steps(READ_LATENCY + 4);
  endtask

  // whole packets of the given cells into one queue, four pipes in turn
  task automatic fill(input int port, input int cls, input int cells, input int packets);
    for (int i = 0; i < packets; i++) tb_decision_push_descriptor(i % 4, port, cls, cells * 128);
    settle();
  endtask

  function automatic int query(input int what, input int index = 0);
    return tb_decision_query(what, index);
  endfunction

  // directed cases

  // arrival 0 names a 72-cell packet, arrivals 1 to 3 of the cycle fit in its surplus
  task automatic test_surplus_reuse();
    int count_start;
    reset_block();
    fill(1, 0, 72, 3);
    fill(2, 0, 40, 1);
    check(query(QUERY_FREE) == 0, "surplus reuse: buffer full");
    count_start = query(QUERY_SURPLUS_REUSE);
    tb_decision_push_descriptor(0, 0, 0, 128);
    tb_decision_push_descriptor(1, 3, 0, 20 * 128);
    tb_decision_push_descriptor(2, 3, 0, 20 * 128);
    tb_decision_push_descriptor(3, 3, 0, 20 * 128);
    settle();
    count_start = query(QUERY_SURPLUS_REUSE) - count_start;
    check(count_start == 3, $sformatf(
          "surplus reuse: three arrivals admitted from the surplus, saw %0d", count_start));
    check(query(QUERY_QUEUE_LEN, 24) == 60, "surplus reuse: arrivals 1 to 3 admitted");
  endtask

  // a hot queue of one-cell packets claimed in consecutive cycles
  task automatic test_hot_queue_claims();
    int count_start;
    int runs_start;
    int refilled_start;
    reset_block();
    fill(1, 0, 1, 150);
    fill(2, 0, 72, 1);
    fill(2, 1, 34, 1);
    check(query(QUERY_FREE) == 0, "hot queue: buffer full");
    check(query(QUERY_WINDOW_COUNT, 8) == 16, "hot queue: window full");
    check(query(QUERY_TRACK_COUNT, 8) == 32, "hot queue: tracked list full");
    count_start = query(QUERY_PUSHOUTS);
    runs_start  = query(QUERY_CLAIM_RUNS);
    refilled_start = query(QUERY_TRACK_BIN, BIN_REFILLED_CLAIM);
    for (int round = 0; round < 6; round++)
      for (int pipe = 0; pipe < 4; pipe++)
        tb_decision_push_descriptor(pipe, 3, pipe, (1 + (round + pipe) % 3) * 128);
    settle();
    check(query(QUERY_PUSHOUTS) - count_start >= 8, "hot queue: at least eight push-outs");
    check(query(QUERY_NAMED_BELOW) > 0, "hot queue: claims leave window entries below them");
    check(query(QUERY_CLAIM_RUNS) > runs_start,
          "hot queue: claims on one queue in consecutive cycles");
    check(query(QUERY_TRACK_BIN, BIN_REFILLED_CLAIM) > refilled_start,
          "hot queue: claims name packets refilled from the tracked list");
  endtask

  // one-packet queue, a start and a claim in one cycle and in consecutive cycles
  task automatic test_start_claim_meeting();
    int same_start = query(QUERY_MEETING_SAME);
    int next_start = query(QUERY_MEETING_NEXT);
    for (int offset = -2; offset <= 2; offset++) begin
      int arrival_cycle;
      reset_block();
      fill(2, 0, 10, 1);
      fill(2, 1, 72, 3);
      fill(0, 0, 30, 1);
      check(query(QUERY_FREE) == 0, "meeting: buffer full");
      // presented in the next step and accepted there, decided two cycles later
      arrival_cycle = cycle + 1;
      tb_decision_push_descriptor(0, 3, 0, 2 * 128);
      tb_decision_push_request(2, 0, arrival_cycle + 2 + offset);
      settle();
    end
    check(query(QUERY_MEETING_SAME) > same_start,
          "meeting: start and claim on one queue in one cycle");
    check(query(QUERY_MEETING_NEXT) > next_start,
          "meeting: start and claim on one queue in consecutive cycles");
  endtask

  // a deficit beyond the window above a long head packet, then a request for that queue
  task automatic test_beyond_long_head();
    int beyond_start = query(QUERY_BEYOND_DECISIONS);
    int long_start = query(QUERY_LONG_HEAD);
    int dropped_start;
    reset_block();
    fill(1, 0, 10, 1);
    fill(1, 0, 1, 16);
    fill(1, 1, 72, 3);
    fill(0, 0, 14, 1);
    check(query(QUERY_FREE) == 0, "beyond: buffer full");
    check(query(QUERY_WINDOW_COUNT, 8) == 16, "beyond: the long packet fell off the window");
    check(query(QUERY_TRACK_COUNT, 8) == 17, "beyond: the long packet is still tracked");
    dropped_start = query(QUERY_TRACK_BIN, BIN_BEYOND_DROP);
    tb_decision_push_descriptor(0, 3, 0, 18 * 128);
    tb_decision_push_request(1, 0, cycle + 4);
    settle();
    check(query(QUERY_BEYOND_DECISIONS) > beyond_start, "beyond: deficit taken beyond the window");
    check(query(QUERY_TRACK_BIN, BIN_BEYOND_DROP) > dropped_start,
          "beyond: the long packet left the tracked list at the claim");
    check(query(QUERY_LONG_HEAD) > long_start, "beyond: long packet below the claimed region");
    check(query(QUERY_QUEUE_LEN, 8) == 0, "beyond: the straddler's surplus left the queue");
    check(query(QUERY_FREE) == 8, "beyond: the straddler's surplus is free");

    // a jumbo arrival against one-cell victims, deeper than the window
    reset_block();
    fill(1, 0, 1, 150);
    fill(2, 0, 72, 1);
    fill(2, 1, 34, 1);
    check(query(QUERY_FREE) == 0, "jumbo: buffer full");
    beyond_start = query(QUERY_BEYOND_DECISIONS);
    tb_decision_push_descriptor(0, 3, 0, 9216);
    tb_decision_push_request(1, 0, cycle + 3);
    settle();
    check(query(QUERY_BEYOND_DECISIONS) > beyond_start,
          "jumbo against one-cell victims beyond the window");
  endtask

  // starts below and into a claimed region while its walk is slow
  task automatic test_start_below_region();
    int starts_start = query(QUERY_REGION_STARTS);
    int grants_start = query(QUERY_REGION_GRANTS);
    reset_block();
    fill(1, 0, 5, 1);
    fill(1, 0, 10, 1);
    fill(1, 0, 1, 16);
    fill(1, 1, 72, 3);
    fill(0, 0, 9, 1);
    check(query(QUERY_FREE) == 0, "region starts: buffer full");
    tb_decision_knob(KNOB_HEAD_BUSY, 0);
    tb_decision_knob(KNOB_EVICT, 50);
    tb_decision_knob(KNOB_EVICT_DELAY, 40);
    tb_decision_push_descriptor(0, 3, 0, 18 * 128);
    tb_decision_push_request(1, 0, cycle + 5);
    steps(10);
    tb_decision_push_request(1, 0, cycle + 1);
    settle();
    check(query(QUERY_REGION_GRANTS) > grants_start,
          "region starts: the head below the region starts");
    check(query(QUERY_REGION_STARTS) - starts_start >= 2,
          "region starts: the straddler is answered empty while the region is open");
  endtask

  // a later claim over newer packets must not hold the head after the claim under it is served
  task automatic test_region_after_claim();
    int grants_start;
    reset_block();
    fill(1, 0, 4, 3);
    fill(1, 0, 1, 32);
    fill(1, 1, 72, 2);
    fill(0, 0, 1, 32);
    check(query(QUERY_FREE) == 36, "region after claim: 36 cells free");
    tb_decision_knob(KNOB_HEAD_BUSY, 0);
    tb_decision_knob(KNOB_EVICT, 0);

    // names the window and takes the rest of the tracked list and C beyond it
    tb_decision_push_descriptor(0, 3, 0, 72 * 128);
    steps(10);

    // A and B start against the count of 8
    repeat (2) begin
      tb_decision_push_request(1, 0, cycle + 1);
      steps(10);
    end

    // room for 32 one-cell packets D1 to D32 above the region
    repeat (24) begin
      tb_decision_push_request(0, 0, cycle + 1);
      steps(6);
    end
    for (int i = 0; i < 32; i++) tb_decision_push_descriptor(i % 4, 1, 0, 128);
    steps(120);

    // names D17 to D32 and takes D16 beyond the window
    tb_decision_push_descriptor(0, 3, 1, 17 * 128);
    steps(10);

    // the first claim is served while the second still owes D16
    grants_start = query(QUERY_REGION_GRANTS);
    tb_decision_knob(KNOB_EVICT, 100);
    tb_decision_knob(KNOB_EVICT_DELAY, 40);
    repeat (100) begin
      tb_decision_push_request(1, 0, cycle + 1);
      steps(4);
    end
    check(query(QUERY_REGION_GRANTS) > grants_start,
          "region after claim: D1 starts while the later claim is outstanding");
    tb_decision_knob(KNOB_EVICT_DELAY, 0);
    settle();
  endtask

  // the head registers hold a named packet while a newer packet of the queue is eligible
  task automatic test_named_head();
    int waits_start = query(QUERY_NAMED_HEAD_WAITS);
    int starts_start = query(QUERY_STARTS);
    reset_block();
    fill(1, 0, 3, 1);
    fill(1, 1, 72, 3);
    fill(0, 0, 37, 1);
    check(query(QUERY_FREE) == 0, "named head: buffer full");
    tb_decision_knob(KNOB_HEAD_BUSY, 0);
    tb_decision_knob(KNOB_EVICT, 0);
    tb_decision_push_descriptor(0, 3, 0, 2 * 128);
    tb_decision_push_descriptor(1, 1, 0, 128);
    tb_decision_push_request(1, 0, cycle + 10);
    steps(40);
    check(query(QUERY_NAMED_HEAD_WAITS) > waits_start,
          "named head: the start waits while the head registers hold the named packet");
    tb_decision_knob(KNOB_EVICT, 100);
    settle();
    check(query(QUERY_STARTS) > starts_start,
          "named head: the newer packet starts after the eviction");
  endtask

  // random traffic in phases of different mixes
  task automatic random_phase(input int profile);
    quiet_knobs();
    tb_decision_knob(KNOB_RANDOM, 1);
    tb_decision_knob(KNOB_PORTS, 8'hff);
    tb_decision_knob(KNOB_CLASSES, 8'hff);
    tb_decision_knob(KNOB_REQUEST_CLASSES, 8'hff);
    tb_decision_knob(KNOB_BALANCE_PORTS, 0);
    tb_decision_knob(KNOB_BALANCE_CLASSES, 0);
    tb_decision_knob(KNOB_ONE_CELL, 40);
    tb_decision_knob(KNOB_JUMBO, 10);
    tb_decision_knob(KNOB_MALFORMED, 1);
    tb_decision_knob(KNOB_MAX_LENGTH, 9216);
    tb_decision_knob(KNOB_ARRIVAL, 50);
    tb_decision_knob(KNOB_APPEND, 60);
    tb_decision_knob(KNOB_APPEND_DELAY, 4);
    tb_decision_knob(KNOB_REQUEST, 10);
    tb_decision_knob(KNOB_DEQUEUE_READY, 80);
    tb_decision_knob(KNOB_EVICT, 60);
    tb_decision_knob(KNOB_EVICT_DELAY, 8);
    tb_decision_knob(KNOB_SPLICE_DELAY, 3);
    case (profile % 8)
      0: begin
        // equal port and class lengths
        tb_decision_knob(KNOB_PORTS, 8'h0f);
        tb_decision_knob(KNOB_CLASSES, 8'h0f);
        tb_decision_knob(KNOB_BALANCE_PORTS, 90);
        tb_decision_knob(KNOB_BALANCE_CLASSES, 80);
        tb_decision_knob(KNOB_ONE_CELL, 80);
        tb_decision_knob(KNOB_JUMBO, 3);
      end
      1: begin
        // one hot queue of one-cell packets and jumbo arrivals elsewhere
        tb_decision_knob(KNOB_HOT_QUEUE, 8 + (profile / 6) % 3);
        tb_decision_knob(KNOB_HOT_SHARE, 60);
        tb_decision_knob(KNOB_ONE_CELL, 60);
        tb_decision_knob(KNOB_JUMBO, 50);
      end
      2: begin
        // reservations
        tb_decision_knob(KNOB_RESV_WRITE, 30);
        tb_decision_knob(KNOB_CLASSES, 8'h0f);
        tb_decision_knob(KNOB_ONE_CELL, 30);
      end
      3: begin
        // drained queues, windows near empty
        tb_decision_knob(KNOB_ARRIVAL, 25);
        tb_decision_knob(KNOB_REQUEST, 40);
        tb_decision_knob(KNOB_ONE_CELL, 60);
        tb_decision_knob(KNOB_PORTS, 8'h07);
      end
      4: begin
        // backpressure and slow commits
        tb_decision_knob(KNOB_AFULL, 10);
        tb_decision_knob(KNOB_APPEND, 30);
        tb_decision_knob(KNOB_APPEND_DELAY, 30);
        tb_decision_knob(KNOB_MALFORMED, 5);
        tb_decision_knob(KNOB_EVICT, 20);
        tb_decision_knob(KNOB_EVICT_DELAY, 40);
      end
      5: begin
        // starts that meet open claims, named heads and claimed regions
        tb_decision_knob(KNOB_HEAD_BUSY, 0);
        tb_decision_knob(KNOB_HOT_QUEUE, 8 + (profile / 8) % 3);
        tb_decision_knob(KNOB_HOT_SHARE, 70);
        tb_decision_knob(KNOB_ONE_CELL, 70);
        tb_decision_knob(KNOB_JUMBO, 40);
        tb_decision_knob(KNOB_REQUEST, 50);
        tb_decision_knob(KNOB_REQUEST_CLASSES, 8'h07);
        tb_decision_knob(KNOB_EVICT, 10);
        tb_decision_knob(KNOB_EVICT_DELAY, 30);
      end
      6: begin
        // every event on two ports in every cycle
        tb_decision_knob(KNOB_HEAD_BUSY, 0);
        tb_decision_knob(KNOB_PORTS, 8'h03);
        tb_decision_knob(KNOB_BALANCE_PORTS, 50);
        tb_decision_knob(KNOB_CLASSES, 8'h07);
        tb_decision_knob(KNOB_ARRIVAL, 100);
        tb_decision_knob(KNOB_APPEND, 100);
        tb_decision_knob(KNOB_APPEND_DELAY, 0);
        tb_decision_knob(KNOB_EVICT, 100);
        tb_decision_knob(KNOB_EVICT_DELAY, 0);
        tb_decision_knob(KNOB_SPLICE_DELAY, 0);
        tb_decision_knob(KNOB_REQUEST, 60);
        tb_decision_knob(KNOB_DEQUEUE_READY, 100);
        tb_decision_knob(KNOB_ONE_CELL, 80);
      end
      default: begin
        // two ports, one-cell packets, many ties
        tb_decision_knob(KNOB_PORTS, 8'h06);
        tb_decision_knob(KNOB_BALANCE_PORTS, 70);
        tb_decision_knob(KNOB_ONE_CELL, 90);
        tb_decision_knob(KNOB_JUMBO, 5);
        tb_decision_knob(KNOB_REQUEST, 20);
      end
    endcase
    // +CLAIM_HOLD keeps the head registers invalid during claims in every phase
    if ($test$plusargs("CLAIM_HOLD")) tb_decision_knob(KNOB_HEAD_BUSY, 1);
    // the threshold build sees alpha and reservation writes in every phase
    if (PUSHOUT == 0) tb_decision_knob(KNOB_RESV_WRITE, 20);
    steps(PHASE_CYCLES);
  endtask

  task automatic test_random();
    int phases = RANDOM_PHASES;
    int track_start[TRACK_BINS];
    void'($value$plusargs("PHASES=%d", phases));
    for (int bin = 0; bin < TRACK_BINS; bin++) track_start[bin] = query(QUERY_TRACK_BIN, bin);
    reset_block();
    for (int phase = 0; phase < phases; phase++) begin
      random_phase(phase);
      // reset once with claims open and windows filled
      if (phase == phases / 2) reset_block();
    end
    quiet_knobs();
    settle(20000);
    if (PUSHOUT == 0) return;
    check(query(QUERY_TRACK_BIN, BIN_FULL_CLAIM) > track_start[BIN_FULL_CLAIM],
          "random: claim on a queue tracking 32 packets");
    check(query(QUERY_TRACK_BIN, BIN_FALLOFF) > track_start[BIN_FALLOFF],
          "random: commit onto a full tracked list");
    check(query(QUERY_TRACK_BIN, BIN_REFILL) > track_start[BIN_REFILL],
          "random: window refilled from the tracked list");
    check(query(QUERY_TRACK_BIN, BIN_REFILLED_CLAIM) > track_start[BIN_REFILLED_CLAIM],
          "random: claim naming a refilled packet");
    check(query(QUERY_TRACK_BIN, BIN_BEYOND_DROP) > track_start[BIN_BEYOND_DROP],
          "random: beyond-window claim over tracked packets");
    check(query(QUERY_TRACK_BIN, BIN_START_BELOW) > track_start[BIN_START_BELOW],
          "random: start of a tracked packet below the window");
  endtask

  task automatic check_reached();
    if (PUSHOUT == 0) begin
      check(query(QUERY_THRESHOLD_DROPS) > 0, "reached: threshold drops");
      check(query(QUERY_ALPHA_DECISIONS) > 0, "reached: decisions with alpha other than 1");
      check(query(QUERY_STARTS) > 0, "reached: starts");
      check(query(QUERY_EMPTY_STARTS) > 0, "reached: empty answers");
      return;
    end
    check(query(QUERY_PUSHOUTS) > 0, "reached: push-outs");
    check(query(QUERY_DROPS) > 0, "reached: policy drops");
    check(query(QUERY_BEYOND_DECISIONS) > 0, "reached: beyond-window decisions");
    check(query(QUERY_SURPLUS_REUSE) > 0, "reached: surplus used in the same cycle");
    check(query(QUERY_PORT_TIES) > 0, "reached: victim port ties");
    check(query(QUERY_CLASS_TIES) > 0, "reached: equal class lengths at a victim port");
    check(query(QUERY_RESV_DECISIONS) > 0, "reached: push-outs with reservations");
    check(query(QUERY_STARTS) > 0, "reached: starts");
    check(query(QUERY_EMPTY_STARTS) > 0, "reached: empty answers");
    check(query(QUERY_WINDOW_BIN, 0) > 0, "reached: claim on a queue with an empty window");
    check(query(QUERY_WINDOW_BIN, 1) > 0, "reached: claim on a window of 1 entry");
    check(query(QUERY_WINDOW_BIN, 2) > 0, "reached: claim on a window of 15 entries");
    check(query(QUERY_WINDOW_BIN, 3) > 0, "reached: claim on a window of 16 entries");
    check(query(QUERY_REGION_STARTS) > 0, "reached: start answers with a claimed region open");
    check(query(QUERY_REGION_GRANTS) > 0, "reached: starts below a claimed region");
    check(query(QUERY_OUTSTANDING_OFFERS) > 0, "reached: offers with a beyond-window claim outstanding");
    check(query(QUERY_CREDITS) > 0, "reached: straddler cells credited to later claims");
  endtask

  task automatic print_figures();
    $display("decisions %0d, push-outs %0d, beyond-window %0d, drops %0d, threshold drops %0d",
             query(QUERY_DECISIONS), query(QUERY_PUSHOUTS), query(QUERY_BEYOND_DECISIONS), query(
             QUERY_DROPS), query(QUERY_THRESHOLD_DROPS));
    $display(
        "starts %0d, empty answers %0d, with a region open %0d (grants %0d), held by claims %0d",
        query(QUERY_STARTS), query(QUERY_EMPTY_STARTS), query(QUERY_REGION_STARTS), query(
        QUERY_REGION_GRANTS), query(QUERY_HELD_STARTS));
    $display("port ties %0d, class ties %0d, surplus reuse %0d, meetings %0d/%0d", query(
             QUERY_PORT_TIES), query(QUERY_CLASS_TIES), query(QUERY_SURPLUS_REUSE), query(
             QUERY_MEETING_SAME), query(QUERY_MEETING_NEXT));
    $display("same-cycle commits to one queue %0d, falls off the window above a region %0d", query(
             QUERY_SAME_CYCLE_COMMITS), query(QUERY_FALLOFF_REGION));
    $display(
        "offers with an outstanding beyond-window claim %0d, claims in consecutive cycles %0d",
        query(QUERY_OUTSTANDING_OFFERS), query(QUERY_CLAIM_RUNS));
    $display("straddlers credited to later claims %0d, claims taking credit %0d", query(QUERY_CREDITS),
             query(QUERY_CREDITED_CLAIMS));
    $display(
        "start answers in the cycle after a region's report %0d, named head answered %0d, waited %0d",
        query(QUERY_EDGE_STARTS), query(QUERY_NAMED_HEAD_ANSWERS), query(QUERY_NAMED_HEAD_WAITS));
    $display("claims on windows of 0/1/15/16 entries %0d/%0d/%0d/%0d", query(QUERY_WINDOW_BIN, 0),
             query(QUERY_WINDOW_BIN, 1), query(QUERY_WINDOW_BIN, 2), query(QUERY_WINDOW_BIN, 3));
    $display("claims on 32 tracked %0d, fall-offs %0d, refills %0d, refilled packets named %0d",
             query(QUERY_TRACK_BIN, BIN_FULL_CLAIM), query(QUERY_TRACK_BIN, BIN_FALLOFF), query(
             QUERY_TRACK_BIN, BIN_REFILL), query(QUERY_TRACK_BIN, BIN_REFILLED_CLAIM));
    $display("tracked lists dropped by beyond-window claims %0d, starts below the window %0d",
             query(QUERY_TRACK_BIN, BIN_BEYOND_DROP), query(QUERY_TRACK_BIN, BIN_START_BELOW));
  endtask

  initial begin
    int passed, failed;
    seed = int'($urandom);
    $display("harness seed %0d", seed);
    tb_decision_init(NUM_CELLS, READ_LATENCY, seed, PUSHOUT);
    clear_inputs();
    // the directed fills are sized for 256 cells
    if (PUSHOUT == 1 && NUM_CELLS == 256) begin
      test_surplus_reuse();
      test_hot_queue_claims();
      test_start_claim_meeting();
      test_beyond_long_head();
      test_start_below_region();
      test_named_head();
      test_region_after_claim();
    end
    test_random();
    void'(tb_decision_finish());
    check_reached();
    print_figures();
    passed = tb_decision_passed();
    failed = tb_decision_failed();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_decision failed");
    $finish;
  end

endmodule
