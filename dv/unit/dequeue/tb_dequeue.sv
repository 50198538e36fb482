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
  logic [PORTS-1:0] m_deq_start;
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
      .m_deq_start(m_deq_start),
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

  class sbm_request;
    int cls;
    longint request_at;
    longint answer_after;
    bit answered;
    longint answer_at;
    bit empty;
    bit claimed;
    sbm_packet packet;
    bit opened;
    int beat_index;
    int next_read_run;
  endclass

  sbm_cell_pool deq_pool;
  sbm_packet queue_store[QUEUES][$];
  bit entry_valid[];
  logic [RW-1:0] entry_ram[];

  // requests held by each port, oldest first, until their last beat
  sbm_request held[PORTS][$];
  bit request_pending[PORTS];
  int request_class[PORTS];
  longint last_done_at[PORTS];
  bit answered_last[PORTS];
  bit answered_before[PORTS];
  bit init_sampled = 1'b0;
  int reset_edges = 0;
  free_expect_t free_expect[PORTS][$];
  bit read_busy[PORTS];
  longint read_return_at[PORTS];
  logic [RW-1:0] read_data[PORTS];
  int read_run[PORTS];

  // knobs
  int wait_min = 0;
  int wait_max = 6;
  int grant_rate = 85;
  int claim_rate = 0;
  int request_rate = 40;
  int deq_ready_rate = 70;
  int read_ready_rate = 60;
  int free_ready_rate = 60;
  int store_rate = 30;
  int store_cells = 0;
  int pick_rate = 80;
  bit stall_mode = 1'b0;

  // counts
  int answers_late = 0;
  int responses_done = 0;
  int empty_responses = 0;
  int claimed_starts = 0;
  int packets_made = 0;
  int overlapped_requests = 0;
  int stalled_follows = 0;
  int held_full_seen = 0;
  int dropped_at_reset = 0;
  int packets_done[PORTS];
  bit deq_stop = 1'b0;
  bit deq_done = 1'b0;
  longint last_progress = 0;

  function automatic void store_packet(int queue);
    sbm_packet packet;
    int length;
    length = (store_cells == 0) ? random_length() : (store_cells - 1) * 128 + $urandom_range(1, 128);
    packet = deq_pool.build(queue, length);
    if (packet == null) return;
    for (int run = 0; run < packet.runs() - 1; run++) begin
      entry_valid[packet.run_first[run]] = 1'b1;
      entry_ram[packet.run_first[run]]   = run_entry(packet, run);
    end
    queue_store[queue].push_back(packet);
    packets_made++;
  endfunction

  function automatic void forget_packet(sbm_packet packet);
    for (int run = 0; run < packet.runs(); run++) entry_valid[packet.run_first[run]] = 1'b0;
    for (int k = 0; k < packet.cell_list.size(); k++) deq_pool.give_back(packet.cell_list[k]);
  endfunction

  function automatic bit ports_quiet();
    for (int port = 0; port < PORTS; port++) begin
      if (held[port].size() > 0 || request_pending[port]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int first_unanswered(int port);
    for (int k = 0; k < held[port].size(); k++) if (!held[port][k].answered) return k;
    return -1;
  endfunction

  function automatic void drive_dequeue();
    lm_read_valid   = '0;
    occ_start_grant = '0;
    occ_start_empty = '0;

    // requests, held until taken
    for (int port = 0; port < PORTS; port++) begin
      if (!deq_stop && !request_pending[port] && $urandom_range(0, 99) < request_rate) begin
        int cls;
        cls = $urandom_range(0, 7);
        if ($urandom_range(0, 99) < pick_rate) begin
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

    // backpressure; in stall mode the beats stop for long stretches
    for (int port = 0; port < PORTS; port++) begin
      if (stall_mode) m_deq_ready[port] = ((cycle + port * 7) % 40 >= 30);
      else m_deq_ready[port] = ($urandom_range(0, 99) < deq_ready_rate);
      lm_read_ready[port] = ($urandom_range(0, 99) < read_ready_rate);
      fc_dq_free_ready[port] = (free_ready_rate < 100 && (cycle / 50) % 4 == port % 4) ? 1'b0 :
          ($urandom_range(0, 99) < free_ready_rate);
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
      answered_last[port] = 1'b0;
      if (dq_start_req[port]) begin
        int index;
        int queue;
        sbm_request request;
        queue = port * 8 + dq_start_class[port*3+:3];
        index = first_unanswered(port);
        if (index < 0) begin
          check(1'b0, $sformatf("port %0d start request with no request waiting", port));
          continue;
        end
        request = held[port][index];
        check(dq_start_class[port*3+:3] == request.cls, $sformatf(
              "port %0d start class %0d, request %0d named %0d", port, dq_start_class[port*3+:3],
              index, request.cls));
        check(cycle >= request.request_at + 2, $sformatf(
              "port %0d start request %0d cycles after the handshake", port,
              cycle - request.request_at));
        if (cycle >= request.answer_after) begin
          request.answered = 1'b1;
          request.answer_at = cycle;
          answered_last[port] = 1'b1;
          if (cycle > request.request_at + 2) answers_late++;
          if (queue_store[queue].size() > 0 && $urandom_range(0, 99) < claim_rate) begin
            // a claim takes the head in the start's cycle, which occupancy answers empty
            forget_packet(queue_store[queue].pop_front());
            occ_start_empty[port] = 1'b1;
            request.empty = 1'b1;
            request.claimed = 1'b1;
            claimed_starts++;
          end else if (queue_store[queue].size() > 0 && $urandom_range(0, 99) < grant_rate) begin
            occ_start_grant[port] = 1'b1;
            request.packet = queue_store[queue].pop_front();
            request.beat_index = 0;
            request.next_read_run = 1;
          end else begin
            occ_start_empty[port] = 1'b1;
            request.empty = 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic void observe_dequeue();
    for (int port = 0; port < PORTS; port++) begin
      sbm_request front;
      front = (held[port].size() > 0) ? held[port][0] : null;

      // ready follows the count held at the end of the cycle before
      check(s_deq_ready[port] == (init_sampled && held[port].size() < `SBM_DEQ_REQUESTS), $sformatf(
            "port %0d ready %0b with %0d held", port, s_deq_ready[port], held[port].size()));
      check(m_deq_start[port] == answered_before[port], $sformatf(
            "port %0d start flag %0b, answer in the cycle before %0b", port, m_deq_start[port],
            answered_before[port]));
      answered_before[port] = answered_last[port];

      // the first beat is valid in max(answer + 2, last beat of the one before + 1)
      if (front == null) begin
        check(!m_deq_valid[port], $sformatf("port %0d beat with no request held", port));
      end else if (!front.opened) begin
        longint due;
        due = 0;
        if (front.answered) begin
          due = front.answer_at + 2;
          if (last_done_at[port] + 1 > due) due = last_done_at[port] + 1;
        end
        if (!front.answered || cycle < due) begin
          check(!m_deq_valid[port], $sformatf("port %0d beat before its first cycle", port));
        end else begin
          if (cycle != due) $error("port %0d first beat expected in cycle %0d", port, due);
          check(cycle == due && m_deq_valid[port] && m_deq_first[port], $sformatf(
                "port %0d first beat not valid in cycle %0d", port, due));
          if (due > front.answer_at + 2) stalled_follows++;
          front.opened = 1'b1;
        end
      end

      // entry reads belong to the packet being presented
      if (dq_read_valid[port] && lm_read_ready[port]) begin
        sbm_packet packet;
        int addr;
        packet = (front != null && front.opened) ? front.packet : null;
        addr   = dq_read_addr[port*CW+:CW];
        check(!read_busy[port], "second entry read before the first returned");
        if (packet == null) begin
          check(1'b0, "entry read without a packet");
        end else begin
          int run;
          run = front.next_read_run;
          check(run > 0 && run < packet.runs() - 1, "entry read outside the interior runs");
          if (run < packet.runs()) check(addr == packet.run_first[run], "entry read out of order");
          check(entry_valid[addr], "entry read of a freed or unwritten cell");
          read_busy[port] = 1'b1;
          read_return_at[port] = cycle + $urandom_range(1, 4);
          read_data[port] = entry_ram[addr];
          read_run[port] = run;
          front.next_read_run = run + 1;
        end
      end
      if (lm_read_valid[port] && front != null && front.packet != null) begin
        read_busy[port] = 1'b0;
        front.packet.entry_read[read_run[port]] = 1'b1;
      end

      // beats
      if (m_deq_valid[port] && m_deq_ready[port] && front != null && front.opened) begin
        bit done;
        done = 1'b0;
        last_progress = cycle;
        if (front.empty) begin
          check(m_deq_empty[port] && m_deq_first[port] && m_deq_last[port], "empty beat flags");
          check(m_deq_cell[port*CW+:CW] == 0 && m_deq_length[port*LEN_W+:LEN_W] == 0,
                "empty beat payload");
          empty_responses++;
          done = 1'b1;
        end else begin
          sbm_packet packet;
          int index;
          int run;
          packet = front.packet;
          index = front.beat_index;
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
          front.beat_index = index + 1;
          if (index + 1 == packet.cells) begin
            packets_done[port]++;
            done = 1'b1;
          end
        end
        if (done) begin
          void'(held[port].pop_front());
          last_done_at[port] = cycle;
          responses_done++;
        end
      end else if (m_deq_valid[port] && m_deq_ready[port]) begin
        check(1'b0, $sformatf("port %0d beat outside a response", port));
      end

      // request handshake
      if (s_deq_valid[port] && s_deq_ready[port]) begin
        sbm_request request;
        check(init_sampled, "request taken before initialization");
        if (held[port].size() > 0) overlapped_requests++;
        request = new();
        request.cls = request_class[port];
        request.request_at = cycle;
        request.answer_after = cycle + 2 + $urandom_range(wait_min, wait_max);
        held[port].push_back(request);
        request_pending[port] = 1'b0;
      end
      if (held[port].size() == `SBM_DEQ_REQUESTS) held_full_seen++;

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

  // a reset forgets every held request and every cell the environment gave out
  function automatic void forget_all();
    for (int port = 0; port < PORTS; port++) begin
      dropped_at_reset += held[port].size();
      held[port].delete();
      free_expect[port].delete();
      request_pending[port] = 1'b0;
      read_busy[port] = 1'b0;
      answered_before[port] = 1'b0;
      answered_last[port] = 1'b0;
      last_done_at[port] = -10;
    end
    for (int queue = 0; queue < QUEUES; queue++) queue_store[queue].delete();
    deq_pool = new(NUM_CELLS);
    foreach (entry_valid[k]) entry_valid[k] = 1'b0;
  endfunction

  // sequencing

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (!deq_stop) begin
        if (store_cells != 0) begin
          for (int k = 0; k < 8; k++) store_packet($urandom_range(0, QUEUES - 1));
        end else if ($urandom_range(0, 99) < store_rate) begin
          store_packet($urandom_range(0, QUEUES - 1));
        end
      end
      drive_dequeue();
      observe_dequeue();
    end else begin
      cycle++;
      s_deq_valid = '0;
      occ_start_grant = '0;
      occ_start_empty = '0;
      lm_read_valid = '0;
    end
  end

  always @(posedge clk) begin
    init_sampled <= init_done;
    reset_edges  <= rst_n ? 0 : reset_edges + 1;
  end

  // outputs during reset, from the first low edge on
  always @(negedge clk) begin
    if (reset_edges > 0) begin
      check(s_deq_ready == '0 && m_deq_valid == '0 && m_deq_start == '0, "outputs during reset");
      check(dq_start_req == '0 && dq_read_valid == '0 && dq_free_valid == '0,
            "internal requests during reset");
    end
  end

  task automatic run_until(int responses);
    while (responses_done < responses) begin
      @(negedge clk);
      if (cycle - last_progress > 5000) begin
        check(1'b0, "dequeue stalled");
        return;
      end
    end
  endtask

  task automatic drain();
    deq_stop = 1'b1;
    while (!ports_quiet()) begin
      @(negedge clk);
      if (cycle - last_progress > 5000) begin
        check(1'b0, "dequeue stalled while draining");
        return;
      end
    end
    repeat (READ_LATENCY + 4) @(negedge clk);
    for (int k = 0; k < 2000; k++) begin
      int open;
      open = 0;
      for (int port = 0; port < PORTS; port++) open += free_expect[port].size();
      if (open == 0) break;
      @(negedge clk);
    end
    deq_stop = 1'b0;
  endtask

  // packets a cycle per port with immediate answers and no backpressure
  task automatic measure_rate(int cells, real floor);
    int done_before[PORTS];
    longint start_cycle;
    store_cells = cells;
    wait_min = 0;
    wait_max = 0;
    grant_rate = 100;
    claim_rate = 0;
    request_rate = 100;
    deq_ready_rate = 100;
    read_ready_rate = 100;
    free_ready_rate = 100;
    pick_rate = 100;
    repeat (200) @(negedge clk);
    start_cycle = cycle;
    for (int port = 0; port < PORTS; port++) done_before[port] = packets_done[port];
    repeat (2000) @(negedge clk);
    for (int port = 0; port < PORTS; port++) begin
      real rate;
      rate = real'(packets_done[port] - done_before[port]) / real'(cycle - start_cycle);
      $display("%0d-cell packets, port %0d: %0.3f packets a cycle", cells, port, rate);
      check(rate >= floor, $sformatf("port %0d carries %0.3f %0d-cell packets a cycle, below %0.3f",
                                     port, rate, cells, floor));
    end
    store_cells = 0;
  endtask

  task automatic default_knobs();
    wait_min = 0;
    wait_max = 6;
    grant_rate = 85;
    claim_rate = 0;
    request_rate = 40;
    deq_ready_rate = 70;
    read_ready_rate = 60;
    free_ready_rate = 60;
    stall_mode = 1'b0;
    store_cells = 0;
    pick_rate = 80;
  endtask

  initial begin
    deq_pool = new(NUM_CELLS);
    entry_valid = new[NUM_CELLS];
    entry_ram = new[NUM_CELLS];
    forget_all();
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

    // answers in the first allowed cycle, requests back to back
    default_knobs();
    wait_max = 0;
    request_rate = 100;
    run_until(RESPONSES / 4);

    // long answer waits, four requests held
    wait_min = 5;
    wait_max = 40;
    run_until(RESPONSES / 2);

    // beats stopped while the next requests start
    default_knobs();
    request_rate = 100;
    wait_max = 2;
    stall_mode = 1'b1;
    run_until(5 * RESPONSES / 8);

    // starts that meet a claim on the head
    default_knobs();
    request_rate = 80;
    claim_rate = 30;
    run_until(3 * RESPONSES / 4);

    // reset with requests held, started and not, and a response in progress
    default_knobs();
    request_rate = 100;
    wait_max = 20;
    deq_ready_rate = 30;
    repeat (300) @(negedge clk);
    begin
      int held_total;
      held_total = 0;
      for (int port = 0; port < PORTS; port++) held_total += held[port].size();
      check(held_total > PORTS, "requests held at reset");
    end
    rst_n <= 1'b0;
    init_done <= 1'b0;
    repeat (3) @(posedge clk);
    forget_all();
    rst_n <= 1'b1;
    repeat (10) begin
      @(negedge clk);
      check(s_deq_ready == '0 && m_deq_valid == '0, "port idle after reset");
    end
    init_done <= 1'b1;
    last_progress = cycle;

    // mixed traffic after the reset
    default_knobs();
    run_until(RESPONSES);
    drain();

    // rates of one-cell and two-cell packets
    measure_rate(1, 0.372);
    drain();
    measure_rate(2, 0.21);
    drain();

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
      check(overlapped_requests > RESPONSES / 4, "requests taken while others were held");
      check(held_full_seen > 0, "ports seen holding every request");
      check(stalled_follows > 100, "first beats that followed a stalled response");
      check(claimed_starts > 10, "starts that met a claim");
      check(dropped_at_reset > PORTS, "requests dropped at reset");
    end
    deq_done = 1'b1;
  end

  initial begin
    wait (deq_done);
    $display(
        "read latency %0d, %0d cells: %0d responses (%0d empty, %0d answered late, %0d after a stalled one, %0d claimed), %0d packets",
        READ_LATENCY, NUM_CELLS, responses_done, empty_responses, answers_late, stalled_follows,
        claimed_starts, packets_made);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dequeue failed");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "tb_dequeue timed out");
  end

endmodule
