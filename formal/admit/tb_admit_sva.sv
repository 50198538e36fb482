`include "sbm_defs.vh"

module tb_admit_sva;

  localparam int NUM_CELLS = 256;
  localparam int CW = $clog2(NUM_CELLS);
  localparam int NW = CW + 1;
  localparam int PORTS_USED = 4;
  localparam int CLASSES_USED = 8;
  localparam int QUEUES_USED = PORTS_USED * 8;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n;
  logic init_done;

  always #2 clk = ~clk;

  logic [3:0] s_desc_valid;
  logic [3:0] s_desc_ready;
  logic [11:0] s_desc_port;
  logic [11:0] s_desc_class;
  logic [55:0] s_desc_length;
  logic [3:0] m_verdict_valid;
  logic [11:0] m_verdict_code;
  logic [11:0] m_verdict_victim_port;
  logic [11:0] m_verdict_victim_class;
  logic [8*17-1:0] csr_resv;
  logic [8*4-1:0] csr_alpha;
  logic tree_afull;
  logic po_claim_afull;
  logic [3:0] tr_append_valid;
  logic [3:0] tr_append_last;
  logic [23:0] tr_append_queue;
  logic [55:0] tr_append_length;
  logic [4*CW-1:0] tr_append_cell0;
  logic [3:0] po_report_valid;
  logic [23:0] po_report_queue;
  logic [3:0] po_report_beyond;
  logic [27:0] po_report_covered;
  logic [27:0] po_report_surplus;
  logic [63:0] lm_head_valid;
  logic [64*7-1:0] lm_head_cells;
  logic [7:0] dq_start_req;
  logic [23:0] dq_start_class;
  logic [7:0] m_deq_valid;
  logic [7:0] m_deq_ready;
  logic [7:0] m_deq_empty;

  logic [64*NW-1:0] occ_queue_len;
  logic [64*NW-1:0] occ_queue_elig;
  logic [8*NW-1:0] occ_port_len;
  logic [64*16*7-1:0] occ_window_cells;
  logic [64*16*CW-1:0] occ_window_first;
  logic [64*5-1:0] occ_window_count;
  wire [63:0] occ_beyond_open = u_occupancy.beyond_open;
  wire [8:0] occ_report_credit;
  wire [3:0] occ_credit_valid;
  wire [23:0] occ_credit_queue;
  wire [27:0] occ_credit_cells;
  logic [64*16-1:0] occ_commit_seq;
  logic [7:0] occ_start_valid;
  logic [47:0] occ_start_queue;
  logic [55:0] occ_start_cells;
  logic [7:0] occ_start_window;
  logic [7:0] occ_start_grant;
  logic [7:0] occ_start_empty;
  logic [NW-1:0] occ_resv_total;
  logic [64*NW-1:0] occ_resv_own;
  logic [63:0] m_queue_nonempty;
  logic [NW-1:0] dec_free;
  logic [64*NW-1:0] dec_queue_len;
  logic [64*NW-1:0] dec_queue_elig;
  logic [8*NW-1:0] dec_port_len;
  logic [64*5-1:0] dec_window_pops;
  logic [63:0] dec_region_open;
  logic [64*9-1:0] dec_region_cells;
  logic [3:0] dec_claim_valid;
  logic [11:0] dec_claim_port;
  logic [4*8*8-1:0] dec_claim_taken;
  logic [3:0] adm_valid;
  logic [23:0] adm_queue;
  logic [27:0] adm_cells;
  logic [55:0] adm_length;
  logic [3:0] adm_claim_valid;
  logic [11:0] adm_claim_port;
  logic [159:0] adm_claim_named;
  logic [4*8*7-1:0] adm_claim_beyond;
  logic [32*CW-1:0] adm_claim_first;
  logic [4*8*16-1:0] adm_claim_seq;
  logic [NW-1:0] adm_free_count;
  logic [3:0] adm_stat_valid;
  logic [23:0] adm_stat_queue;
  logic [11:0] adm_stat_code;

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
      .m_deq_ready           (m_deq_ready),
      .m_deq_empty           (m_deq_empty),
      .po_report_valid       (po_report_valid),
      .po_report_beyond      (po_report_beyond),
      .po_report_surplus     (po_report_surplus),
      .occ_report_credit     (occ_report_credit),
      .tree_afull            (tree_afull),
      .po_claim_afull        (po_claim_afull),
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

  sbm_admit_sva #(
      .NUM_CELLS   (NUM_CELLS),
      .PORTS_USED  (PORTS_USED),
      .CLASSES_USED(CLASSES_USED)
  ) u_sva (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_desc_valid     (s_desc_valid),
      .s_desc_ready     (s_desc_ready),
      .m_verdict_valid  (m_verdict_valid),
      .adm_stat_valid   (adm_stat_valid),
      .adm_valid        (adm_valid),
      .adm_queue        (adm_queue),
      .adm_cells        (adm_cells),
      .tr_append_valid  (tr_append_valid),
      .tr_append_last   (tr_append_last),
      .tr_append_queue  (tr_append_queue),
      .tr_append_length (tr_append_length),
      .tr_append_cell0  (tr_append_cell0),
      .occ_start_valid  (occ_start_valid),
      .occ_start_queue  (occ_start_queue),
      .occ_start_cells  (occ_start_cells),
      .occ_start_window (occ_start_window),
      .occ_start_empty  (occ_start_empty),
      .m_deq_valid      (m_deq_valid),
      .m_deq_ready      (m_deq_ready),
      .m_deq_empty      (m_deq_empty),
      .po_report_valid  (po_report_valid),
      .po_report_queue  (po_report_queue),
      .po_report_beyond (po_report_beyond),
      .po_report_covered(po_report_covered),
      .po_report_surplus(po_report_surplus),
      .lm_head_valid    (lm_head_valid),
      .lm_head_cells    (lm_head_cells),
      .dq_start_req     (dq_start_req),
      .dq_start_class   (dq_start_class),
      .dec_region_open  (dec_region_open),
      .dec_region_cells (dec_region_cells),
      .dec_free         (dec_free),
      .occ_queue_len    (occ_queue_len),
      .occ_queue_elig   (occ_queue_elig),
      .occ_port_len     (occ_port_len),
      .occ_window_cells (occ_window_cells),
      .occ_window_first (occ_window_first),
      .occ_window_count (occ_window_count),
      .occ_beyond_open  (occ_beyond_open),
      .adm_free_count   (adm_free_count),
      .adm_claim_valid  (adm_claim_valid),
      .adm_claim_port   (adm_claim_port),
      .adm_claim_named  (adm_claim_named),
      .adm_claim_first  (adm_claim_first)
  );

  // what the run reached
  int claims_seen = 0;
  int named_seen = 0;
  int regions_seen = 0;
  int reports_seen = 0;
  int surplus_seen = 0;
  int starts_seen = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      claims_seen  <= claims_seen + u_sva.claim_count;
      named_seen   <= named_seen + u_sva.named_count;
      regions_seen <= regions_seen + u_sva.region_count;
      reports_seen <= reports_seen + u_sva.report_count;
      surplus_seen <= surplus_seen + u_sva.surplus_count;
      starts_seen  <= starts_seen + $countones(occ_start_valid);
    end
  end

  // each queue's tracked list: its bottom entry is the head whenever the list
  // holds every eligible cell of the queue, and its first cells are not reused
  logic [          6:0] tracked_bottom_cells[64];
  logic [NUM_CELLS-1:0] tracked_held        [64];

  for (genvar queue = 0; queue < 64; queue++) begin : g_tracked
    always_comb begin
      int count;
      count = int'(u_occupancy.g_windows.g_queue[queue].track_count_reg);
      tracked_bottom_cells[queue] = (count == 0) ? '0 :
          u_occupancy.g_windows.g_queue[queue].track_reg[(count-1)*(CW+7)+CW+:7];
      tracked_held[queue] = '0;
      for (int entry = 0; entry < count; entry++)
      tracked_held[queue][u_occupancy.g_windows.g_queue[queue].track_reg[entry*(CW+7)+:CW]] = 1'b1;
    end
  end

  function automatic int field(input logic [64*NW-1:0] bus, input int queue);
    return int'(bus[queue*NW+:NW]);
  endfunction

  function automatic int pick(input int low, input int high);
    return (high <= low) ? low : low + int'($urandom_range(high - low));
  endfunction

  // cell numbers still held by a window or a packet on its way there
  logic [NUM_CELLS-1:0] held_reg[3];
  logic [NUM_CELLS-1:0] moving_reg[3];
  logic [CW-1:0] lane_first[4];
  int next_cell = 0;

  function automatic logic [NUM_CELLS-1:0] window_cells_held();
    logic [NUM_CELLS-1:0] held;
    held = '0;
    for (int queue = 0; queue < 64; queue++) begin
      for (int entry = 0; entry < int'(occ_window_count[queue*5+:5]); entry++)
      held[occ_window_first[(queue*16+entry)*CW+:CW]] = 1'b1;
      held = held | tracked_held[queue];
    end
    return held;
  endfunction

  function automatic logic [CW-1:0] free_cell_number(input logic [NUM_CELLS-1:0] busy);
    for (int step = 0; step < NUM_CELLS; step++) begin
      int candidate;
      candidate = (next_cell + step) % NUM_CELLS;
      if (!busy[candidate]) begin
        next_cell = candidate + 1;
        return CW'(candidate);
      end
    end
    $fatal(1, "no free cell number for a commit");
  endfunction

  // descriptors, commits, starts, heads and reads
  task automatic drive_first();
    logic [NUM_CELLS-1:0] busy;
    int committed[64];
    logic [NUM_CELLS-1:0] moving;

    for (int pipe = 0; pipe < 4; pipe++) begin
      int length;
      case ($urandom_range(
          19
      ))
        0: length = 0;
        1: length = 9217 + $urandom_range(100);
        2, 3, 4: length = 1 + $urandom_range(9215);
        5, 6, 7, 8, 9, 10, 11: length = 1 + $urandom_range(127);
        default: length = 1 + $urandom_range(1500);
      endcase
      s_desc_valid[pipe] = ($urandom_range(2) != 0);
      s_desc_port[pipe*3+:3] = 3'($urandom_range(PORTS_USED - 1));
      s_desc_class[pipe*3+:3] = 3'($urandom_range(CLASSES_USED - 1));
      s_desc_length[pipe*14+:14] = 14'(length);
    end
    tree_afull = ($urandom_range(15) == 0);
    po_claim_afull = ($urandom_range(31) == 0);
    if ($urandom_range(999) == 0) begin
      int class_index;
      class_index = $urandom_range(7);
      csr_resv[class_index*17+:17] = 17'($urandom_range(3) == 0 ? $urandom_range(12) : 0);
      csr_alpha[class_index*4+:4] = 4'($urandom_range(3));
    end

    // commits, first beats with cell numbers no window holds
    busy = window_cells_held() | held_reg[0] | held_reg[1] | held_reg[2] |
        moving_reg[0] | moving_reg[1] | moving_reg[2];
    for (int lane = 0; lane < 4; lane++) busy[lane_first[lane]] = 1'b1;
    moving = '0;
    for (int queue = 0; queue < 64; queue++) committed[queue] = 0;
    for (int lane = 0; lane < 4; lane++) begin
      int   queue;
      int   room;
      logic first;
      first = !u_sva.u_track.in_packet_reg[lane];
      tr_append_valid[lane] = 1'b0;
      tr_append_last[lane] = 1'b0;
      tr_append_queue[lane*6+:6] = '0;
      tr_append_length[lane*14+:14] = '0;
      tr_append_cell0[lane*CW+:CW] = CW'($urandom);
      queue = $urandom_range(QUEUES_USED - 1);
      for (int step = 0; step < QUEUES_USED; step++) begin
        if (field(u_sva.waiting, queue) > committed[queue]) break;
        queue = (queue + 1) % QUEUES_USED;
      end
      room = field(u_sva.waiting, queue) - committed[queue];
      if (!first || (room > 0 && $urandom_range(1))) begin
        tr_append_valid[lane] = 1'b1;
        if (first) begin
          lane_first[lane] = free_cell_number(busy);
          busy[lane_first[lane]] = 1'b1;
          tr_append_cell0[lane*CW+:CW] = lane_first[lane];
        end
        if (room > 0 && $urandom_range(2) != 0) begin
          int cells;
          cells = pick(1, room > 72 ? 72 : room);
          tr_append_last[lane] = 1'b1;
          tr_append_queue[lane*6+:6] = 6'(queue);
          tr_append_length[lane*14+:14] = 14'(cells * 128 - $urandom_range(127));
          committed[queue] += cells;
          moving[lane_first[lane]] = 1'b1;
        end
      end
    end
    moving_reg[2] = moving_reg[1];
    moving_reg[1] = moving_reg[0];
    moving_reg[0] = moving;
    held_reg[2]   = held_reg[1];
    held_reg[1]   = held_reg[0];
    held_reg[0]   = window_cells_held();

    // heads of the link memory and start requests
    lm_head_valid = '0;
    lm_head_cells = '0;
    for (int queue = 0; queue < QUEUES_USED; queue++) begin
      int untracked;
      untracked = field(occ_queue_elig, queue)
          - int'(u_occupancy.track_sum[queue*`SBM_TRACK_SUM_W+:`SBM_TRACK_SUM_W]);
      if (u_sva.named_left[queue*5+:5] == '0 && !u_sva.surplus_last[queue] && $urandom_range(
              7
          ) != 0) begin
        if (u_sva.head_in_window[queue]) begin
          lm_head_valid[queue] = 1'b1;
          lm_head_cells[queue*7+:7] = u_sva.bottom_cells[queue*7+:7];
        end else if (u_occupancy.head_tracked[queue]) begin
          lm_head_valid[queue] = 1'b1;
          lm_head_cells[queue*7+:7] = tracked_bottom_cells[queue];
        end else if (untracked > 0) begin
          lm_head_valid[queue] = 1'b1;
          lm_head_cells[queue*7+:7] = 7'(pick(1, untracked > 72 ? 72 : untracked));
        end
      end
    end
    for (int port = 0; port < 8; port++) begin
      if (u_sva.start_pending[port]) dq_start_req[port] = 1'b1;
      else begin
        dq_start_req[port] = port < PORTS_USED && $urandom_range(7) == 0;
        dq_start_class[port*3+:3] = 3'($urandom_range(CLASSES_USED - 1));
      end
    end

    // reads of started packets, some empty beats
    for (int port = 0; port < 8; port++) begin
      m_deq_valid[port] = $urandom_range(1);
      m_deq_ready[port] = $urandom_range(3) != 0;
      m_deq_empty[port] = u_sva.started_left[port*NW+:NW] == '0 || $urandom_range(9) == 0;
    end
  endtask

  // eviction reports, after the starts of the cycle are known
  task automatic drive_reports();
    logic [63:0] reported;
    reported = '0;
    po_report_valid = '0;
    po_report_queue = '0;
    po_report_beyond = '0;
    po_report_covered = '0;
    po_report_surplus = '0;
    for (int lane = 0; lane < 4; lane++) begin
      int queue;
      int left;
      int below;
      queue = $urandom_range(QUEUES_USED - 1);
      left  = field(u_sva.beyond_left, queue);
      below = field(u_sva.below_left, queue);
      if (reported[queue] || $urandom_range(1) == 0) continue;
      if (u_sva.named_left[queue*5+:5] != '0 && (left == 0 || $urandom_range(1))) begin
        po_report_valid[lane] = 1'b1;
        po_report_queue[lane*6+:6] = 6'(queue);
        reported[queue] = 1'b1;
      end else if (left > 0 && !u_sva.region_young[queue]) begin
        int covered;
        covered = $urandom_range(1) ? left : pick(1, left);
        po_report_valid[lane] = 1'b1;
        po_report_beyond[lane] = 1'b1;
        po_report_queue[lane*6+:6] = 6'(queue);
        po_report_covered[lane*7+:7] = 7'(covered);
        // the last cover leaves its uncovered cells eligible, an earlier one may leave them
        // to the later claims
        if (covered == left || $urandom_range(3) == 0) begin
          int most;
          most = 72 - covered;
          if (most > 71) most = 71;
          if (most > below + left - covered) most = below + left - covered;
          po_report_surplus[lane*7+:7] = 7'($urandom_range(most));
        end
        reported[queue] = 1'b1;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    init_done = 1'b0;
    s_desc_valid = '0;
    {s_desc_port, s_desc_class, s_desc_length, tree_afull, po_claim_afull} = '0;
    {tr_append_valid, tr_append_last, tr_append_queue, tr_append_length, tr_append_cell0} = '0;
    {po_report_valid, po_report_queue, po_report_beyond, po_report_covered, po_report_surplus} = '0;
    {lm_head_valid, lm_head_cells, dq_start_req, dq_start_class} = '0;
    {m_deq_valid, m_deq_ready, m_deq_empty} = '0;
    for (int stage = 0; stage < 3; stage++) begin
      held_reg[stage]   = '0;
      moving_reg[stage] = '0;
    end
    for (int lane = 0; lane < 4; lane++) lane_first[lane] = '0;
    for (int class_index = 0; class_index < 8; class_index++) begin
      csr_resv[class_index*17+:17] = 17'($urandom_range(3) == 0 ? $urandom_range(12) : 0);
      csr_alpha[class_index*4+:4]  = 4'($urandom_range(3));
    end
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);
    init_done <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive_first();
      #1;
      drive_reports();
    end
    @(negedge clk);
    s_desc_valid = '0;

    // the run must have reached claims, regions, reports and surplus
    if (claims_seen < 50 || named_seen < 50 || regions_seen < 5 || reports_seen < 50 ||
        surplus_seen < 1 || starts_seen < 100)
      $error(
          "admission stimulus too weak: %0d claims, %0d named, %0d regions, %0d reports, %0d surplus, %0d starts",
          claims_seen,
          named_seen,
          regions_seen,
          reports_seen,
          surplus_seen,
          starts_seen
      );
    else
      $display(
          "admission: %0d claims, %0d named, %0d regions, %0d reports, %0d surplus, %0d starts",
          claims_seen,
          named_seen,
          regions_seen,
          reports_seen,
          surplus_seen,
          starts_seen
      );
    $finish;
  end

endmodule
