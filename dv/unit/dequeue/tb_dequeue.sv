`include "sbm_defs.vh"

class sbm_packet;
  int queue;
  int length;
  int cells;
  int run_first [$];
  int run_count [$];
  bit entry_read[$];
  int cell_list [$];
  int cell_run  [$];

  function int runs();
    return run_first.size();
  endfunction
endclass

class sbm_cell_pool;
  bit owned[];
  int num_cells;
  int owned_count;

  function new(int size);
    num_cells = size;
    owned = new[size];
    owned_count = 0;
  endfunction

  function void give_back(int address);
    if (!owned[address]) $error("cell %0d returned twice", address);
    owned[address] = 1'b0;
    owned_count--;
  endfunction

  // runs of one to four cells, each inside one chunk
  function sbm_packet build(int queue, int length);
    sbm_packet packet = new();
    int remaining;
    int attempts;
    bit single;
    // some packets have one cell per run, the most runs a packet can have
    single = ($urandom_range(0, 99) < 20);
    packet.queue = queue;
    packet.length = length;
    packet.cells = (length + 127) / 128;
    if (owned_count + packet.cells > num_cells * 3 / 4) return null;
    remaining = packet.cells;
    attempts  = 0;
    while (remaining > 0) begin
      int chunk;
      int offset;
      int span;
      chunk  = $urandom_range(0, num_cells / 4 - 1);
      offset = $urandom_range(0, 3);
      span   = 0;
      attempts++;
      if (attempts > 1000000) $fatal(1, "cell pool search did not end");
      while (offset + span < 4 && !owned[chunk*4+offset+span]) span++;
      if (span == 0) continue;
      span = single ? 1 : $urandom_range(1, (span < remaining) ? span : remaining);
      packet.run_first.push_back(chunk * 4 + offset);
      packet.run_count.push_back(span);
      packet.entry_read.push_back(1'b0);
      for (int k = 0; k < span; k++) begin
        owned[chunk*4+offset+k] = 1'b1;
        packet.cell_list.push_back(chunk * 4 + offset + k);
        packet.cell_run.push_back(packet.run_first.size() - 1);
      end
      owned_count += span;
      remaining -= span;
    end
    return packet;
  endfunction
endclass

module tb_dequeue;

  parameter NUM_CELLS = 1024;
  parameter READ_LATENCY = 4;
  parameter RESPONSES = 3000;

  localparam CW = $clog2(NUM_CELLS);
  localparam RW = `SBM_RUN_W(CW);
  localparam FW = `SBM_FREE_W(CW);
  localparam PORTS = `SBM_PORTS;
  localparam QUEUES = `SBM_QUEUES;
  localparam LEN_W = `SBM_LEN_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;

  always #5 clk = ~clk;

  // dequeue unit
  logic [PORTS-1:0] s_deq_valid;
  logic [PORTS-1:0] s_deq_ready;
  logic [PORTS*3-1:0] s_deq_class;
  logic [PORTS-1:0] m_deq_valid;
  logic [PORTS-1:0] m_deq_ready;
  logic [PORTS*CW-1:0] m_deq_cell;
  logic [PORTS-1:0] m_deq_first;
  logic [PORTS-1:0] m_deq_last;
  logic [PORTS*LEN_W-1:0] m_deq_length;
  logic [PORTS-1:0] m_deq_empty;
  logic [PORTS-1:0] dq_start_req;
  logic [PORTS*3-1:0] dq_start_class;
  logic [PORTS-1:0] occ_start_grant;
  logic [PORTS-1:0] occ_start_empty;
  logic [QUEUES*CW-1:0] lm_head_first_cell;
  logic [QUEUES*LEN_W-1:0] lm_head_length;
  logic [QUEUES*2-1:0] lm_head_first_count;
  logic [QUEUES*CW-1:0] lm_head_second_cell;
  logic [QUEUES*CW-1:0] lm_head_last_cell;
  logic [QUEUES*2-1:0] lm_head_last_count;
  logic [PORTS-1:0] dq_read_valid;
  logic [PORTS*CW-1:0] dq_read_addr;
  logic [PORTS-1:0] lm_read_ready;
  logic [PORTS-1:0] lm_read_valid;
  logic [PORTS*RW-1:0] lm_read_data;
  logic [PORTS-1:0] dq_free_valid;
  logic [PORTS*FW-1:0] dq_free_run;
  logic [PORTS-1:0] fc_dq_free_ready;

  sbm_dequeue #(
      .NUM_CELLS(NUM_CELLS),
      .READ_LATENCY(READ_LATENCY)
  ) dequeue_unit (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .s_deq_valid(s_deq_valid),
      .s_deq_ready(s_deq_ready),
      .s_deq_class(s_deq_class),
      .m_deq_valid(m_deq_valid),
      .m_deq_ready(m_deq_ready),
      .m_deq_cell(m_deq_cell),
      .m_deq_first(m_deq_first),
      .m_deq_last(m_deq_last),
      .m_deq_length(m_deq_length),
      .m_deq_empty(m_deq_empty),
      .dq_start_req(dq_start_req),
      .dq_start_class(dq_start_class),
      .occ_start_grant(occ_start_grant),
      .occ_start_empty(occ_start_empty),
      .lm_head_first_cell(lm_head_first_cell),
      .lm_head_length(lm_head_length),
      .lm_head_first_count(lm_head_first_count),
      .lm_head_second_cell(lm_head_second_cell),
      .lm_head_last_cell(lm_head_last_cell),
      .lm_head_last_count(lm_head_last_count),
      .dq_read_valid(dq_read_valid),
      .dq_read_addr(dq_read_addr),
      .lm_read_ready(lm_read_ready),
      .lm_read_valid(lm_read_valid),
      .lm_read_data(lm_read_data),
      .dq_free_valid(dq_free_valid),
      .dq_free_run(dq_free_run),
      .fc_dq_free_ready(fc_dq_free_ready)
  );

  // results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  // a broken design can fail a check every cycle, so the run ends at the failure limit
  localparam int MAX_FAILURES = 20;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
      if (failed >= MAX_FAILURES) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "stopped after %0d failed checks", failed);
      end
    end
  endfunction

  function automatic int random_length();
    int cells;
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 50) cells = $urandom_range(1, 4);
    else if (pick < 80) cells = $urandom_range(5, 20);
    else cells = $urandom_range(21, `SBM_MAX_CELLS);
    return (cells - 1) * 128 + $urandom_range(1, 128);
  endfunction

  // run entry as the link memory holds it; prev fields are not used by the walk
  function automatic logic [RW-1:0] run_entry(sbm_packet packet, int run);
    logic [RW-1:0] entry;
    int last;
    last = packet.runs() - 1;
    entry = {$urandom, $urandom};
    entry[`SBM_RUN_COUNT_LSB+:2] = packet.run_count[run] - 1;
    entry[`SBM_RUN_EOP_LSB+:4] = (run == last) ? (4'b0001 << (packet.run_count[run] - 1)) : 4'b0;
    if (run != last) entry[`SBM_RUN_NEXT_LSB+:CW] = packet.run_first[run+1];
    return entry;
  endfunction

  // dequeue environment

  typedef struct {
    int first;
    int count;
    longint mature;
    sbm_packet packet;
    int run;
  } free_expect_t;

  sbm_cell_pool deq_pool;
  sbm_packet queue_store[QUEUES][$];
  bit entry_valid[];
  logic [RW-1:0] entry_ram[];

  bit request_pending[PORTS];
  int request_class[PORTS];
  bit busy[PORTS];
  bit start_seen[PORTS];
  bit expect_empty[PORTS];
  sbm_packet response[PORTS];
  int beat_index[PORTS];
  int next_read_run[PORTS];
  free_expect_t free_expect[PORTS][$];
  bit read_busy[PORTS];
  longint read_return_at[PORTS];
  logic [RW-1:0] read_data[PORTS];
  int read_run[PORTS];
  longint request_at[PORTS];
  longint answer_at[PORTS];
  longint first_due[PORTS];
  int wait_min = 0;
  int wait_max = 6;
  int grant_rate = 85;
  int answers_late = 0;

  int responses_done = 0;
  int empty_responses = 0;
  int packets_made = 0;
  bit deq_stop = 1'b0;
  bit deq_done = 1'b0;
  longint last_progress = 0;

  function automatic void store_packet();
    sbm_packet packet;
    int queue;
    queue  = $urandom_range(0, QUEUES - 1);
    packet = deq_pool.build(queue, random_length());
    if (packet == null) return;
    for (int run = 0; run < packet.runs() - 1; run++) begin
      entry_valid[packet.run_first[run]] = 1'b1;
      entry_ram[packet.run_first[run]]   = run_entry(packet, run);
    end
    queue_store[queue].push_back(packet);
    packets_made++;
  endfunction

  function automatic bit ports_quiet();
    for (int port = 0; port < PORTS; port++) begin
      if (busy[port] || request_pending[port]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void drive_dequeue();
    lm_read_valid   = '0;
    occ_start_grant = '0;
    occ_start_empty = '0;

    // requests
    for (int port = 0; port < PORTS; port++) begin
      if (!deq_stop && !busy[port] && !request_pending[port] && $urandom_range(0, 99) < 40) begin
        int cls;
        cls = $urandom_range(0, 7);
        if ($urandom_range(0, 99) < 80) begin
          for (int k = 0; k < 8; k++) begin
            if (queue_store[port*8+((cls+k)%8)].size() > 0) begin
              cls = (cls + k) % 8;
              break;
            end
          end
        end
        request_pending[port] = 1'b1;
        request_class[port]   = cls;
      end
      s_deq_valid[port] = request_pending[port];
      s_deq_class[port*3+:3] = request_class[port];
    end

    // backpressure
    for (int port = 0; port < PORTS; port++) begin
      m_deq_ready[port] = ($urandom_range(0, 99) < 70);
      lm_read_ready[port] = ($urandom_range(0, 99) < 60);
      fc_dq_free_ready[port] = ((cycle / 50) % 4 == port % 4) ? 1'b0 : ($urandom_range(0, 99) < 60);
    end

    // entry returns
    for (int port = 0; port < PORTS; port++) begin
      if (read_busy[port] && read_return_at[port] == cycle) begin
        lm_read_valid[port] = 1'b1;
        lm_read_data[port*RW+:RW] = read_data[port];
      end else begin
        lm_read_data[port*RW+:RW] = {$urandom, $urandom};
      end
    end

    // head registers of every queue
    for (int queue = 0; queue < QUEUES; queue++) begin
      lm_head_first_cell[queue*CW+:CW] = $urandom;
      lm_head_length[queue*LEN_W+:LEN_W] = $urandom;
      lm_head_first_count[queue*2+:2] = $urandom;
      lm_head_second_cell[queue*CW+:CW] = $urandom;
      lm_head_last_cell[queue*CW+:CW] = $urandom;
      lm_head_last_count[queue*2+:2] = $urandom;
      if (queue_store[queue].size() > 0) begin
        sbm_packet head;
        int runs;
        head = queue_store[queue][0];
        runs = head.runs();
        lm_head_first_cell[queue*CW+:CW] = head.run_first[0];
        lm_head_length[queue*LEN_W+:LEN_W] = head.length;
        lm_head_first_count[queue*2+:2] = head.run_count[0] - 1;
        if (runs > 1) lm_head_second_cell[queue*CW+:CW] = head.run_first[1];
        lm_head_last_cell[queue*CW+:CW] = head.run_first[runs-1];
        lm_head_last_count[queue*2+:2]  = head.run_count[runs-1] - 1;
      end
    end

    // answers come in a cycle that occupancy chooses, here after a random wait
    for (int port = 0; port < PORTS; port++) begin
      if (dq_start_req[port]) begin
        int queue;
        queue = port * 8 + dq_start_class[port*3+:3];
        check(busy[port] && !start_seen[port], "start request outside a response");
        check(dq_start_class[port*3+:3] == request_class[port], "start class differs from request");
        check(
            cycle >= request_at[port] + 2, $sformatf(
            "port %0d start request %0d cycles after the handshake", port, cycle - request_at[port]
            ));
        if (cycle >= answer_at[port]) begin
          start_seen[port] = 1'b1;
          first_due[port]  = cycle + 2;
          if (cycle > request_at[port] + 2) answers_late++;
          if (queue_store[queue].size() > 0 && $urandom_range(0, 99) < grant_rate) begin
            occ_start_grant[port] = 1'b1;
            response[port] = queue_store[queue].pop_front();
            beat_index[port] = 0;
            next_read_run[port] = 1;
          end else begin
            occ_start_empty[port] = 1'b1;
            expect_empty[port] = 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic void observe_dequeue();
    for (int port = 0; port < PORTS; port++) begin
      // request handshake
      if (s_deq_valid[port] && s_deq_ready[port]) begin
        check(!busy[port], "request taken during a response");
        check(init_done, "request taken before initialization");
        busy[port] = 1'b1;
        start_seen[port] = 1'b0;
        expect_empty[port] = 1'b0;
        response[port] = null;
        request_pending[port] = 1'b0;
        request_at[port] = cycle;
        answer_at[port] = cycle + 2 + $urandom_range(wait_min, wait_max);
        first_due[port] = 0;
      end

      // the first beat, packet or empty, is valid exactly two cycles after the answer
      if (busy[port] && start_seen[port] && first_due[port] != 0) begin
        if (cycle < first_due[port]) begin
          check(!m_deq_valid[port], $sformatf("port %0d beat before the answer's second cycle", port
                ));
        end else if (cycle == first_due[port]) begin
          check(m_deq_valid[port] && m_deq_first[port], $sformatf(
                "port %0d first beat not valid two cycles after the answer", port));
          if (response[port] != null && m_deq_valid[port]) begin
            check(m_deq_cell[port*CW+:CW] == response[port].cell_list[0], "first beat cell");
          end
          first_due[port] = 0;
        end
      end

      // entry reads
      if (dq_read_valid[port] && lm_read_ready[port]) begin
        sbm_packet packet;
        int addr;
        packet = response[port];
        addr   = dq_read_addr[port*CW+:CW];
        check(!read_busy[port], "second entry read before the first returned");
        if (packet == null) begin
          check(1'b0, "entry read without a packet");
        end else begin
          int run;
          run = next_read_run[port];
          check(run > 0 && run < packet.runs() - 1, "entry read outside the interior runs");
          if (run < packet.runs()) check(addr == packet.run_first[run], "entry read out of order");
          check(entry_valid[addr], "entry read of a freed or unwritten cell");
          read_busy[port] = 1'b1;
          read_return_at[port] = cycle + $urandom_range(1, 4);
          read_data[port] = entry_ram[addr];
          read_run[port] = run;
          next_read_run[port] = run + 1;
        end
      end
      if (lm_read_valid[port]) begin
        read_busy[port] = 1'b0;
        response[port].entry_read[read_run[port]] = 1'b1;
      end

      // beats
      if (m_deq_valid[port] && m_deq_ready[port]) begin
        last_progress = cycle;
        check(busy[port] && start_seen[port], "beat outside a response");
        if (expect_empty[port]) begin
          check(m_deq_empty[port] && m_deq_first[port] && m_deq_last[port], "empty beat flags");
          check(m_deq_cell[port*CW+:CW] == 0 && m_deq_length[port*LEN_W+:LEN_W] == 0,
                "empty beat payload");
          busy[port] = 1'b0;
          responses_done++;
          empty_responses++;
        end else if (response[port] != null) begin
          sbm_packet packet;
          int index;
          int run;
          packet = response[port];
          index = beat_index[port];
          run = packet.cell_run[index];
          check(!m_deq_empty[port], "data beat marked empty");
          check(m_deq_cell[port*CW+:CW] == packet.cell_list[index], $sformatf(
                "port %0d beat %0d cell %0d expected %0d",
                port,
                index,
                m_deq_cell[port*CW+:CW],
                packet.cell_list[index]
                ));
          check(m_deq_first[port] == (index == 0), "first flag");
          check(m_deq_last[port] == (index == packet.cells - 1), "last flag");
          check(m_deq_length[port*LEN_W+:LEN_W] == packet.length, "beat length");
          if (run != 0 && run != packet.runs() - 1) begin
            check(packet.entry_read[run], "beat of a run whose entry was not read");
          end
          if (index + 1 == packet.cells || packet.cell_run[index+1] != run) begin
            free_expect_t expect_run;
            expect_run.first = packet.run_first[run];
            expect_run.count = packet.run_count[run];
            expect_run.mature = cycle + READ_LATENCY;
            expect_run.packet = packet;
            expect_run.run = run;
            free_expect[port].push_back(expect_run);
          end
          beat_index[port] = index + 1;
          if (index + 1 == packet.cells) begin
            busy[port] = 1'b0;
            responses_done++;
          end
        end else begin
          check(1'b0, "data beat before the grant");
        end
      end

      // frees
      if (dq_free_valid[port] && fc_dq_free_ready[port]) begin
        int first;
        int count;
        first = dq_free_run[port*FW+:CW];
        count = dq_free_run[port*FW+CW+:2] + 1;
        if (free_expect[port].size() == 0) begin
          check(1'b0, $sformatf("port %0d free of run %0d that was not read", port, first));
        end else begin
          free_expect_t expect_run;
          expect_run = free_expect[port].pop_front();
          check(first == expect_run.first && count == expect_run.count, $sformatf(
                "port %0d free run %0d+%0d expected %0d+%0d",
                port,
                first,
                count,
                expect_run.first,
                expect_run.count
                ));
          check(cycle >= expect_run.mature, "free before the read latency passed");
          if (expect_run.run != 0 && expect_run.run != expect_run.packet.runs() - 1) begin
            check(expect_run.packet.entry_read[expect_run.run], "free before the entry read");
          end
          entry_valid[expect_run.first] = 1'b0;
          for (int k = 0; k < expect_run.count; k++) deq_pool.give_back(expect_run.first + k);
        end
      end
    end
  endfunction

  // sequencing

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (!deq_stop && $urandom_range(0, 99) < 30) store_packet();
      drive_dequeue();
      observe_dequeue();
    end
  end

  initial begin
    deq_pool = new(NUM_CELLS);
    entry_valid = new[NUM_CELLS];
    entry_ram = new[NUM_CELLS];
    for (int port = 0; port < PORTS; port++) begin
      request_pending[port] = 1'b0;
      busy[port] = 1'b0;
      response[port] = null;
      read_busy[port] = 1'b0;
    end
    s_deq_valid = '0;
    s_deq_class = '0;
    m_deq_ready = '0;
    occ_start_grant = '0;
    occ_start_empty = '0;
    lm_read_ready = '0;
    lm_read_valid = '0;
    lm_read_data = '0;
    fc_dq_free_ready = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // no request is taken before the sweep ends
    repeat (20) begin
      @(negedge clk);
      check(s_deq_ready == '0, "ready before initialization");
    end
    init_done <= 1'b1;
  end

  initial begin
    wait (init_done);
    fork
      begin
        // answers in the first allowed cycle, then after long waits, then mixed
        wait_min = 0;
        wait_max = 0;
        while (responses_done < RESPONSES / 3) @(negedge clk);
        wait_min = 5;
        wait_max = 40;
        while (responses_done < 2 * RESPONSES / 3) @(negedge clk);
        wait_min = 0;
        wait_max = 6;
        while (responses_done < RESPONSES) @(negedge clk);
        deq_stop = 1'b1;
        while (!ports_quiet()) @(negedge clk);
        repeat (READ_LATENCY + 4) @(negedge clk);
        for (int k = 0; k < 2000; k++) begin
          int open;
          open = 0;
          for (int port = 0; port < PORTS; port++) open += free_expect[port].size();
          if (open == 0) break;
          @(negedge clk);
        end
      end
      begin
        forever begin
          @(negedge clk);
          if (cycle - last_progress > 5000) begin
            check(1'b0, "dequeue stalled");
            break;
          end
        end
      end
    join_any
    disable fork;
    begin
      int open;
      int stored;
      open   = 0;
      stored = 0;
      for (int port = 0; port < PORTS; port++) open += free_expect[port].size();
      for (int queue = 0; queue < QUEUES; queue++) begin
        for (int k = 0; k < queue_store[queue].size(); k++) stored += queue_store[queue][k].cells;
      end
      check(open == 0, "every dequeued run freed");
      check(deq_pool.owned_count == stored, "dequeue cells accounted");
      check(dq_free_valid == '0, "no extra frees");
      check(empty_responses > 0 && empty_responses < responses_done, "both response kinds seen");
      check(answers_late > RESPONSES / 4, "answers after the first allowed cycle seen");
    end
    deq_done = 1'b1;
  end

  initial begin
    wait (deq_done);
    $display(
        "read latency %0d, %0d cells: %0d responses (%0d empty, %0d answered late), %0d packets",
        READ_LATENCY, NUM_CELLS, responses_done, empty_responses, answers_late, packets_made);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dequeue failed");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "tb_dequeue timed out");
  end

endmodule
