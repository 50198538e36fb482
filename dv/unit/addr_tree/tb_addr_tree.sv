`include "sbm_defs.vh"

module tb_addr_tree;

  localparam int NUM_CELLS = 256;
  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int FREE_W = `SBM_FREE_W(CELL_W);
  localparam int PIPES = 4;
  localparam int PACKETS = 600;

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
  logic [         3:0] tr_alloc_req;
  logic [        23:0] tr_alloc_queue;
  logic [         3:0] fc_alloc_grant;
  logic [         3:0] fc_alloc_valid;
  logic [4*CELL_W-1:0] fc_alloc_cell;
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
  logic [         4:0] fc_credit_dequeue;
  logic [         4:0] fc_credit_evict;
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
      .tr_alloc_req    (tr_alloc_req),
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
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .tr_alloc_req     (tr_alloc_req),
      .tr_alloc_queue   (tr_alloc_queue),
      .fc_alloc_grant   (fc_alloc_grant),
      .fc_alloc_valid   (fc_alloc_valid),
      .fc_alloc_cell    (fc_alloc_cell),
      .dq_free_valid    (dq_free_valid),
      .dq_free_run      (dq_free_run),
      .fc_dq_free_ready (fc_dq_free_ready),
      .po_free_valid    (1'b0),
      .po_free_run      ({FREE_W{1'b0}}),
      .fc_po_free_ready (fc_po_free_ready),
      .fc_credit_dequeue(fc_credit_dequeue),
      .fc_credit_evict  (fc_credit_evict),
      .fc_free_cells    (fc_free_cells)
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

    // return written cells one at a time through the dequeue free ports
    for (int port = 0; port < 8; port++) begin
      if (dq_free_valid[port] && fc_dq_free_ready[port]) begin
        owned[dq_free_run[port*FREE_W+:CELL_W]] = 1'b0;
        dq_free_valid[port] <= 1'b0;
      end
      if ((!dq_free_valid[port] || fc_dq_free_ready[port]) && release_queue.size() > 40 &&
          $urandom_range(
              3
          ) == 0) begin
        dq_free_valid[port] <= 1'b1;
        dq_free_run[port*FREE_W+:FREE_W] <= {2'b00, CELL_W'(release_queue.pop_front())};
      end
    end

    // link memory side: ready falls at random after an append and comes back later
    for (int pipe = 0; pipe < PIPES; pipe++) begin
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

    // admissions, held back by tree_afull
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (!tree_afull && init_done && packets_sent < PACKETS && $urandom_range(4) == 0) begin
        packet_t packet;
        packet.queue = $urandom_range(63);
        packet.length = ($urandom_range(3) == 0) ? $urandom_range(1, 9216) : $urandom_range(1, 600);
        packet.cells = (packet.length + 127) / 128;
        expected[pipe].push_back(packet);
        adm_valid[pipe] <= 1'b1;
        adm_queue[pipe*6+:6] <= 6'(packet.queue);
        adm_cells[pipe*7+:7] <= 7'(packet.cells);
        adm_length[pipe*14+:14] <= 14'(packet.length);
        packets_sent++;
      end else begin
        adm_valid[pipe] <= 1'b0;
      end
    end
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
    fork
      wait (packets_done == PACKETS);
      repeat (200000) @(posedge clk);
    join_any
    if (packets_done != PACKETS)
      fail($sformatf("%0d of %0d packets written", packets_done, PACKETS));
    if (pair_beats == 0) fail("no two-cell beat seen");
    $display("beats checked %0d, two-cell beats %0d", checks, pair_beats);
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    if (errors != 0) $fatal(1, "address tree test failed");
    $finish;
  end

endmodule
