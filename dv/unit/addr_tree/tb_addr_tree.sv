`include "sbm_defs.vh"

module tb_addr_tree;

  localparam int NUM_CELLS = 1024;
  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int FREE_W = `SBM_FREE_W(CELL_W);
  localparam int PIPES = 4;
  localparam int PACKETS = 600;
  localparam int FILL_ROUNDS = 6;

  // sbm_admit registers tree_afull into its descriptor ready, and an accepted descriptor is on
  // adm_valid this many cycles later
  localparam int ADMIT_DELAY = `SBM_VERDICT_LATENCY - 1;

  typedef struct {
    int queue;
    int cells;
    int length;
  } packet_t;

  logic                clk = 1'b0;
  logic                rst_n;
  logic                init_done;
  logic [         3:0] adm_valid;
  logic [        23:0] adm_queue;
  logic [        27:0] adm_cells;
  logic [        55:0] adm_length;
  logic                tree_afull;
  logic [         7:0] tr_alloc_count;
  logic [        23:0] tr_alloc_queue;
  logic [         7:0] fc_alloc_grant;
  logic [         7:0] fc_alloc_valid;
  logic [8*CELL_W-1:0] fc_alloc_cell;
  logic [         3:0] m_wr_valid;
  logic [         3:0] m_wr_ready;
  logic [         7:0] m_wr_count;
  logic [4*CELL_W-1:0] m_wr_cell0;
  logic [4*CELL_W-1:0] m_wr_cell1;
  logic [         3:0] m_wr_last;
  logic [         3:0] lm_append_ready;
  logic [         3:0] tr_append_valid;
  logic [         7:0] tr_append_count;
  logic [4*CELL_W-1:0] tr_append_cell0;
  logic [4*CELL_W-1:0] tr_append_cell1;
  logic [         3:0] tr_append_last;
  logic [        23:0] tr_append_queue;
  logic [        55:0] tr_append_length;
  logic [         7:0] dq_free_valid;
  logic [8*FREE_W-1:0] dq_free_run;
  logic [         7:0] fc_dq_free_ready;
  logic                fc_po_free_ready;
  logic [    CELL_W:0] fc_free_cells;

  always #5 clk = ~clk;

  sbm_addr_tree #(
      .NUM_CELLS(NUM_CELLS)
  ) dut (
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
      .m_wr_valid      (m_wr_valid),
      .m_wr_ready      (m_wr_ready),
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

  sbm_free_cells #(
      .NUM_CELLS(NUM_CELLS)
  ) u_free_cells (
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
      .po_free_valid   (1'b0),
      .po_free_run     ({FREE_W{1'b0}}),
      .fc_po_free_ready(fc_po_free_ready),
      .fc_free_cells   (fc_free_cells)
  );

  packet_t expected[PIPES][$];
  int beat_cells[PIPES][$];
  int cells_seen[PIPES];
  bit owned[NUM_CELLS];
  int release_queue[$];
  int packets_sent;
  int packets_done;
  int errors;
  int checks;
  int ready_hold[PIPES];
  int stall[PIPES];
  int pair_beats;
  int packet_limit;
  bit full_rate;
  bit hold_writes;
  bit short_packets;
  bit afull_seen;
  logic admit_ready;
  bit stage_valid[PIPES][ADMIT_DELAY-1];
  packet_t stage_packet[PIPES][ADMIT_DELAY-1];
  bit measuring;
  longint measure_cycles;
  longint measure_cells;
  longint measure_beats;
  longint measure_pairs;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  always @(posedge clk) step();

  task automatic step();
    if (!rst_n) return;

    // m_wr beats against the expected packets of each pipe
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (m_wr_valid[pipe] && !lm_append_ready[pipe]) fail("m_wr_valid without lm_append_ready");
      if (tr_append_valid[pipe] != (m_wr_valid[pipe] && m_wr_ready[pipe])) fail("append mismatch");
      if (m_wr_valid[pipe] && m_wr_ready[pipe]) begin
        int count = m_wr_count[pipe*2+:2];
        int cells[2];
        cells[0] = m_wr_cell0[pipe*CELL_W+:CELL_W];
        cells[1] = m_wr_cell1[pipe*CELL_W+:CELL_W];
        if (count == 2) pair_beats++;
        if (measuring) begin
          measure_cells += count;
          measure_beats++;
          if (count == 2) measure_pairs++;
        end
        if (expected[pipe].size() == 0) begin
          fail($sformatf("pipe %0d beat with no packet", pipe));
        end else begin
          packet_t head = expected[pipe][0];
          checks++;
          if (tr_append_queue[pipe*6+:6] != head.queue || tr_append_length[pipe*14+:14] != head.length)
            fail($sformatf("pipe %0d append names the wrong packet", pipe));
          for (int index = 0; index < count; index++) begin
            if (owned[cells[index]]) fail($sformatf("cell %0d written while owned", cells[index]));
            owned[cells[index]] = 1'b1;
            release_queue.push_back(cells[index]);
          end
          cells_seen[pipe] += count;
          if (cells_seen[pipe] > head.cells)
            fail($sformatf("pipe %0d packet got too many cells", pipe));
          if (m_wr_last[pipe] != (cells_seen[pipe] == head.cells))
            fail($sformatf(
                 "pipe %0d last flag wrong at %0d of %0d cells", pipe, cells_seen[pipe], head.cells
                 ));
          if (m_wr_last[pipe]) begin
            void'(expected[pipe].pop_front());
            cells_seen[pipe] = 0;
            packets_done++;
          end
        end
      end
    end

    if (measuring) measure_cycles++;

    // return written cells through the dequeue free ports, contiguous cells of a chunk as one run
    for (int port = 0; port < 8; port++) begin
      if (dq_free_valid[port] && fc_dq_free_ready[port]) begin
        int first = dq_free_run[port*FREE_W+:CELL_W];
        int count = dq_free_run[port*FREE_W+CELL_W+:2] + 1;
        for (int address = first; address < first + count; address++) owned[address] = 1'b0;
        dq_free_valid[port] <= 1'b0;
      end
      if ((!dq_free_valid[port] || fc_dq_free_ready[port]) && release_queue.size() > 40 &&
          (full_rate || $urandom_range(
              3
          ) == 0)) begin
        int first = release_queue.pop_front();
        int count = 1;
        while (count < 4 && release_queue.size() != 0 && first % 4 + count < 4 &&
               release_queue[0] == first + count) begin
          void'(release_queue.pop_front());
          count++;
        end
        dq_free_valid[port] <= 1'b1;
        dq_free_run[port*FREE_W+:FREE_W] <= {2'(count - 1), CELL_W'(first)};
      end
    end

    // link memory side: ready falls at random after an append and comes back later
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (hold_writes) begin
        m_wr_ready[pipe] <= 1'b0;
        lm_append_ready[pipe] <= 1'b1;
        continue;
      end
      if (full_rate) begin
        m_wr_ready[pipe] <= 1'b1;
        lm_append_ready[pipe] <= 1'b1;
        continue;
      end
      if (stall[pipe] > 0) stall[pipe]--;
      else if ($urandom_range(199) == 0) stall[pipe] = $urandom_range(20, 100);
      m_wr_ready[pipe] <= ($urandom_range(3) != 0) && stall[pipe] == 0;
      if (tr_append_valid[pipe] && $urandom_range(2) == 0) begin
        lm_append_ready[pipe] <= 1'b0;
        ready_hold[pipe] = $urandom_range(1, 5);
      end else if (!lm_append_ready[pipe]) begin
        ready_hold[pipe]--;
        if (ready_hold[pipe] <= 0) lm_append_ready[pipe] <= 1'b1;
      end
    end

    // admissions through the descriptor ready register and the decision delay
    if (tree_afull) afull_seen = 1'b1;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      packet_t last_stage = stage_packet[pipe][ADMIT_DELAY-2];
      bit offered;
      adm_valid[pipe] <= stage_valid[pipe][ADMIT_DELAY-2];
      adm_queue[pipe*6+:6] <= 6'(last_stage.queue);
      adm_cells[pipe*7+:7] <= 7'(last_stage.cells);
      adm_length[pipe*14+:14] <= 14'(last_stage.length);
      for (int stage = ADMIT_DELAY - 2; stage > 0; stage--) begin
        stage_valid[pipe][stage]  = stage_valid[pipe][stage-1];
        stage_packet[pipe][stage] = stage_packet[pipe][stage-1];
      end
      stage_valid[pipe][0] = 1'b0;
      offered = full_rate || short_packets || $urandom_range(4) == 0;
      if (admit_ready && packets_sent < packet_limit && offered) begin
        packet_t packet;
        packet.queue = $urandom_range(63);
        if (short_packets) packet.length = $urandom_range(1, 256);
        else if (full_rate) packet.length = $urandom_range(257, 9216);
        else if ($urandom_range(3) == 0) packet.length = $urandom_range(1, 9216);
        else packet.length = $urandom_range(1, 600);
        packet.cells = (packet.length + 127) / 128;
        expected[pipe].push_back(packet);
        stage_valid[pipe][0]  = 1'b1;
        stage_packet[pipe][0] = packet;
        packets_sent++;
      end
    end
    admit_ready <= init_done && !tree_afull;
  endtask

  initial begin
    rst_n = 1'b0;
    adm_valid = '0;
    adm_queue = '0;
    adm_cells = '0;
    adm_length = '0;
    m_wr_ready = '0;
    lm_append_ready = '1;
    dq_free_valid = '0;
    dq_free_run = '0;
    admit_ready = 1'b0;
    hold_writes = 1'b0;
    short_packets = 1'b0;
    foreach (stage_valid[pipe, stage]) stage_valid[pipe][stage] = 1'b0;
    foreach (stage_packet[pipe, stage]) stage_packet[pipe][stage] = '{0, 0, 0};
    packets_sent = 0;
    packets_done = 0;
    errors = 0;
    checks = 0;
    pair_beats = 0;
    foreach (owned[index]) owned[index] = 1'b0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      cells_seen[pipe] = 0;
      ready_hold[pipe] = 0;
      stall[pipe] = 0;
    end
    repeat (4) @(posedge clk);
    if (tree_afull !== 1'b0) fail("tree_afull high in reset with every request fifo empty");
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    if (tree_afull !== 1'b0) fail("tree_afull high after reset with every request fifo empty");
    packet_limit = PACKETS;
    full_rate = 1'b0;
    measuring = 1'b0;
    fork
      wait (packets_done == packet_limit);
      repeat (200000) @(posedge clk);
    join_any
    if (packets_done != packet_limit)
      fail($sformatf("%0d of %0d packets written", packets_done, packet_limit));
    if (pair_beats == 0) fail("no two-cell beat seen");
    $display("random traffic: beats checked %0d, two-cell beats %0d", checks, pair_beats);

    // m_wr held off until the request queues fill, then short packets drain
    short_packets = 1'b1;
    for (int round = 0; round < FILL_ROUNDS; round++) begin
      afull_seen   = 1'b0;
      hold_writes  = 1'b1;
      packet_limit = packets_done + 100000;
      repeat ($urandom_range(60, 120)) @(posedge clk);
      if (!afull_seen) fail("request queues never filled while m_wr was held off");
      packet_limit = packets_sent;
      hold_writes  = 1'b0;
      fork
        wait (packets_done == packet_limit);
        repeat (20000) @(posedge clk);
      join_any
      if (packets_done != packet_limit)
        fail($sformatf("%0d of %0d packets written after a hold", packets_done, packet_limit));
    end
    short_packets = 1'b0;
    $display("request queues filled %0d times, %0d packets written", FILL_ROUNDS, packets_done);

    // long packets on every pipe with the link memory always ready
    full_rate = 1'b1;
    packet_limit = packets_done + 100000;
    repeat (200) @(posedge clk);
    measure_cycles = 0;
    measure_cells = 0;
    measure_beats = 0;
    measure_pairs = 0;
    measuring = 1'b1;
    repeat (3000) @(posedge clk);
    measuring = 1'b0;
    packet_limit = packets_sent;
    fork
      wait (packets_done == packet_limit);
      repeat (20000) @(posedge clk);
    join_any
    if (packets_done != packet_limit)
      fail($sformatf("%0d of %0d packets written at full rate", packets_done, packet_limit));
    $display("full rate: %0.2f cells per pipe per cycle on m_wr, %0.1f%% of beats carry two cells",
             real'(measure_cells) / real'(measure_cycles) / PIPES,
             100.0 * real'(measure_pairs) / real'(measure_beats));
    if (real'(measure_cells) / real'(measure_cycles) / PIPES < 1.9)
      fail("m_wr below two cells per pipe per cycle with long packets");
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    if (errors != 0) $fatal(1, "address tree test failed");
    $finish;
  end

endmodule
