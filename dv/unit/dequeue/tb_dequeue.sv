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
  parameter RESPONSES = 1500;
  parameter PUSHOUT_CYCLES = 4000;

  localparam CW = $clog2(NUM_CELLS);
  localparam RW = `SBM_RUN_W(CW);
  localparam FW = `SBM_FREE_W(CW);
  localparam PORTS = `SBM_PORTS;
  localparam QUEUES = `SBM_QUEUES;
  localparam LEN_W = `SBM_LEN_W;
  localparam NW = `SBM_PKT_CELLS_W;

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
  logic [PORTS-1:0] dq_detach_valid;
  logic [PORTS*3-1:0] dq_detach_class;
  logic [PORTS-1:0] lm_detach_done;
  logic [LEN_W-1:0] lm_detach_length;
  logic [RW-1:0] lm_detach_first;
  logic [CW-1:0] lm_detach_first_cell;
  logic [CW-1:0] lm_detach_last_cell;
  logic [RW-1:0] lm_detach_last;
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
      .dq_detach_valid(dq_detach_valid),
      .dq_detach_class(dq_detach_class),
      .lm_detach_done(lm_detach_done),
      .lm_detach_length(lm_detach_length),
      .lm_detach_first(lm_detach_first),
      .lm_detach_first_cell(lm_detach_first_cell),
      .lm_detach_last_cell(lm_detach_last_cell),
      .lm_detach_last(lm_detach_last),
      .dq_read_valid(dq_read_valid),
      .dq_read_addr(dq_read_addr),
      .lm_read_ready(lm_read_ready),
      .lm_read_valid(lm_read_valid),
      .lm_read_data(lm_read_data),
      .dq_free_valid(dq_free_valid),
      .dq_free_run(dq_free_run),
      .fc_dq_free_ready(fc_dq_free_ready)
  );

  // push-out engine
  logic [QUEUES-1:0] adm_claim_pending;
  logic po_evict_valid;
  logic [5:0] po_evict_queue;
  logic lm_evict_ready;
  logic lm_evict_run_valid;
  logic [FW-1:0] lm_evict_run;
  logic lm_evict_run_first;
  logic [NW-1:0] lm_evict_cells;
  logic [3:0] m_evict_valid;
  logic [23:0] m_evict_queue;
  logic [4*CW-1:0] m_evict_cell;
  logic [27:0] m_evict_cells;
  logic [3:0] po_report_valid;
  logic [23:0] po_report_queue;
  logic [27:0] po_report_cells;
  logic po_free_valid;
  logic [FW-1:0] po_free_run;
  logic fc_po_free_ready;

  sbm_pushout #(
      .NUM_CELLS(NUM_CELLS)
  ) pushout_unit (
      .clk(clk),
      .rst_n(rst_n),
      .adm_claim_pending(adm_claim_pending),
      .po_evict_valid(po_evict_valid),
      .po_evict_queue(po_evict_queue),
      .lm_evict_ready(lm_evict_ready),
      .lm_evict_run_valid(lm_evict_run_valid),
      .lm_evict_run(lm_evict_run),
      .lm_evict_run_first(lm_evict_run_first),
      .lm_evict_cells(lm_evict_cells),
      .m_evict_valid(m_evict_valid),
      .m_evict_queue(m_evict_queue),
      .m_evict_cell(m_evict_cell),
      .m_evict_cells(m_evict_cells),
      .po_report_valid(po_report_valid),
      .po_report_queue(po_report_queue),
      .po_report_cells(po_report_cells),
      .po_free_valid(po_free_valid),
      .po_free_run(po_free_run),
      .fc_po_free_ready(fc_po_free_ready)
  );

  // results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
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
  bit detach_assigned[PORTS];
  bit detach_busy;
  int detach_port;
  longint detach_at;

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
    lm_detach_done  = '0;
    lm_read_valid   = '0;
    occ_start_grant = '0;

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

    // start grants answer in the request cycle
    for (int port = 0; port < PORTS; port++) begin
      if (dq_start_req[port]) begin
        int queue;
        queue = port * 8 + dq_start_class[port*3+:3];
        check(busy[port] && !start_seen[port], "start request outside a response");
        check(dq_start_class[port*3+:3] == request_class[port], "start class differs from request");
        start_seen[port] = 1'b1;
        if (queue_store[queue].size() > 0 && $urandom_range(0, 99) < 85) begin
          occ_start_grant[port] = 1'b1;
          response[port] = queue_store[queue].pop_front();
          beat_index[port] = 0;
          next_read_run[port] = 1;
          detach_assigned[port] = 1'b0;
        end else begin
          expect_empty[port] = 1'b1;
        end
      end
    end

    // detach, one port at a time
    if (!detach_busy) begin
      for (int k = 0; k < PORTS; k++) begin
        int port;
        port = (int'(cycle) + k) % PORTS;
        if (dq_detach_valid[port] && !detach_assigned[port]) begin
          check(response[port] != null, "detach without a granted start");
          detach_assigned[port] = 1'b1;
          detach_busy = 1'b1;
          detach_port = port;
          detach_at = cycle + $urandom_range(0, 4);
          break;
        end
      end
    end
    lm_detach_length = $urandom;
    lm_detach_first = {$urandom, $urandom};
    lm_detach_first_cell = $urandom;
    lm_detach_last_cell = $urandom;
    lm_detach_last = {$urandom, $urandom};
    if (detach_busy && detach_at == cycle) begin
      sbm_packet packet;
      packet = response[detach_port];
      lm_detach_done[detach_port] = 1'b1;
      lm_detach_length = packet.length;
      lm_detach_first = run_entry(packet, 0);
      lm_detach_first_cell = packet.run_first[0];
      lm_detach_last_cell = packet.run_first[packet.runs()-1];
      lm_detach_last = run_entry(packet, packet.runs() - 1);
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
      end

      // detach
      if (lm_detach_done[port]) begin
        check(dq_detach_valid[port], "detach done without detach valid");
        check(dq_detach_class[port*3+:3] == request_class[port], "detach class differs");
        detach_busy = 1'b0;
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
          check(1'b0, "data beat before the detach");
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

  // push-out environment

  typedef struct {
    int count;
    longint event_cycle;
  } released_t;

  sbm_cell_pool po_pool;
  sbm_packet victim_store[QUEUES][$];
  int claim[QUEUES];
  int queue_cells[QUEUES];
  logic [QUEUES-1:0] pending_before;
  bit evict_valid_before = 1'b0;
  int last_pick = QUEUES - 1;
  bit walk_busy = 1'b0;
  sbm_packet walk_packet;
  int walk_queue;
  int walk_next_run;
  longint walk_next_at;
  bit event_expected = 1'b0;
  longint event_at;
  sbm_packet event_packet;
  int event_queue;
  released_t released[int];
  int walks_done = 0;
  int directed_order[$];
  int observed_order[$];
  bit po_random = 1'b0;
  bit po_stop = 1'b0;
  bit po_done = 1'b0;

  function automatic void store_victim(int queue);
    sbm_packet packet;
    packet = po_pool.build(queue, random_length());
    if (packet == null) return;
    victim_store[queue].push_back(packet);
    queue_cells[queue] += packet.cells;
  endfunction

  function automatic int round_robin(logic [QUEUES-1:0] pending, int last);
    for (int k = 1; k <= QUEUES; k++) begin
      if (pending[(last+k)%QUEUES]) return (last + k) % QUEUES;
    end
    return -1;
  endfunction

  function automatic void drive_pushout();
    // the ledger is registered, so this cycle shows the reports of earlier cycles
    for (int queue = 0; queue < QUEUES; queue++) adm_claim_pending[queue] = (claim[queue] > 0);

    lm_evict_ready = ($urandom_range(0, 99) < 50);
    fc_po_free_ready = ((cycle / 100) % 3 == 0) ? 1'b0 : ($urandom_range(0, 99) < 50);
    lm_evict_run_valid = 1'b0;
    lm_evict_run_first = 1'b0;
    lm_evict_run = $urandom;
    lm_evict_cells = $urandom;

    if (walk_busy && walk_next_at <= cycle) begin
      int run;
      run = walk_next_run;
      lm_evict_run_valid = 1'b1;
      lm_evict_run = {2'(walk_packet.run_count[run] - 1), CW'(walk_packet.run_first[run])};
      if (run == 0) begin
        lm_evict_run_first = 1'b1;
        lm_evict_cells = walk_packet.cells;
      end
    end

    // random claims and victims
    if (po_random && !po_stop) begin
      if ($urandom_range(0, 99) < 25) store_victim($urandom_range(0, QUEUES - 1));
      if ($urandom_range(0, 99) < 8) begin
        int queue;
        int room;
        queue = $urandom_range(0, QUEUES - 1);
        room  = queue_cells[queue] - claim[queue];
        if (room > 0) claim[queue] += $urandom_range(1, (room < 80) ? room : 80);
      end
    end
  endfunction

  function automatic void observe_pushout();
    // walk request
    if (po_evict_valid && !evict_valid_before) begin
      int expected;
      expected = round_robin(pending_before, last_pick);
      check(po_evict_queue == expected, $sformatf(
            "walk on queue %0d, round robin gives %0d", po_evict_queue, expected));
      last_pick = po_evict_queue;
      observed_order.push_back(po_evict_queue);
    end
    if (po_evict_valid && lm_evict_ready) begin
      int queue;
      queue = po_evict_queue;
      check(!walk_busy && !event_expected, "walk while another is open");
      check(claim[queue] > 0 && victim_store[queue].size() > 0, "walk on a queue without claim");
      if (victim_store[queue].size() > 0) begin
        walk_busy   = 1'b1;
        walk_packet = victim_store[queue].pop_back();
        walk_queue  = queue;
        queue_cells[queue] -= walk_packet.cells;
        walk_next_run = walk_packet.runs() - 1;
        walk_next_at  = cycle + $urandom_range(1, 3);
      end
    end

    // streamed runs
    if (lm_evict_run_valid) begin
      if (walk_next_run == 0) begin
        walk_busy = 1'b0;
        event_expected = 1'b1;
        event_at = cycle + 1;
        event_packet = walk_packet;
        event_queue = walk_queue;
      end else begin
        walk_next_run--;
        walk_next_at = cycle + 1 + (($urandom_range(0, 99) < 30) ? $urandom_range(1, 3) : 0);
      end
    end

    // event and report
    check(m_evict_valid[3:1] == 3'b0 && po_report_valid[3:1] == 3'b0, "lanes 1 to 3 used");
    if (m_evict_valid[0] || (event_expected && event_at == cycle)) begin
      check(event_expected && event_at == cycle && m_evict_valid[0],
            "event not in the cycle after the first run");
      if (event_expected) begin
        check(m_evict_queue[5:0] == event_queue, "event queue");
        check(m_evict_cell[CW-1:0] == event_packet.run_first[0], "event first cell");
        check(m_evict_cells[6:0] == event_packet.cells, "event cells");
        check(
            po_report_valid[0] && po_report_queue[5:0] == event_queue &&
              po_report_cells[6:0] == event_packet.cells,
            "report matches event");
        claim[event_queue] -= (event_packet.cells < claim[event_queue]) ?
            event_packet.cells : claim[event_queue];
        for (int run = 0; run < event_packet.runs(); run++) begin
          released_t entry;
          entry.count = event_packet.run_count[run];
          entry.event_cycle = cycle;
          released[event_packet.run_first[run]] = entry;
        end
        event_expected = 1'b0;
        walks_done++;
      end
    end

    // frees
    if (po_free_valid && fc_po_free_ready) begin
      int first;
      int count;
      first = po_free_run[CW-1:0];
      count = po_free_run[CW+:2] + 1;
      if (!released.exists(first)) begin
        check(1'b0, $sformatf("free of run %0d before its event", first));
      end else begin
        check(released[first].count == count, "free run count");
        check(cycle > released[first].event_cycle, "free in the event cycle");
        for (int k = 0; k < released[first].count; k++) po_pool.give_back(first + k);
        released.delete(first);
      end
    end

    pending_before = adm_claim_pending;
    evict_valid_before = po_evict_valid;
  endfunction

  // sequencing

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (!deq_stop && $urandom_range(0, 99) < 30) store_packet();
      drive_dequeue();
      drive_pushout();
      observe_dequeue();
      observe_pushout();
    end
  end

  initial begin
    deq_pool = new(NUM_CELLS);
    po_pool = new(NUM_CELLS);
    entry_valid = new[NUM_CELLS];
    entry_ram = new[NUM_CELLS];
    for (int port = 0; port < PORTS; port++) begin
      request_pending[port] = 1'b0;
      busy[port] = 1'b0;
      response[port] = null;
      read_busy[port] = 1'b0;
    end
    for (int queue = 0; queue < QUEUES; queue++) begin
      claim[queue] = 0;
      queue_cells[queue] = 0;
    end
    detach_busy = 1'b0;
    s_deq_valid = '0;
    s_deq_class = '0;
    m_deq_ready = '0;
    occ_start_grant = '0;
    lm_detach_done = '0;
    lm_read_ready = '0;
    lm_read_valid = '0;
    lm_read_data = '0;
    fc_dq_free_ready = '0;
    adm_claim_pending = '0;
    pending_before = '0;
    lm_evict_ready = 1'b0;
    lm_evict_run_valid = 1'b0;
    lm_evict_run = '0;
    lm_evict_run_first = 1'b0;
    lm_evict_cells = '0;
    fc_po_free_ready = 1'b0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // no request is taken before the sweep ends
    repeat (20) begin
      @(negedge clk);
      check(s_deq_ready == '0, "ready before initialization");
    end
    init_done <= 1'b1;
  end

  // directed round robin: every claimed queue needs two packets
  initial begin
    static int order[5] = '{0, 5, 17, 40, 63};
    wait (rst_n);
    repeat (3) @(negedge clk);
    foreach (order[k]) begin
      repeat (3) store_victim(order[k]);
    end
    @(negedge clk);
    foreach (order[k]) begin
      claim[order[k]] = victim_store[order[k]][$].cells + 1;
      directed_order.push_back(order[k]);
    end
    foreach (order[k]) directed_order.push_back(order[k]);
    while (walks_done < 10) @(negedge clk);
    check(observed_order.size() == 10, "directed walks");
    for (int k = 0; k < 10; k++) begin
      check(observed_order[k] == directed_order[k], $sformatf(
            "directed walk %0d on queue %0d, expected %0d", k, observed_order[k], directed_order[k]
            ));
    end
    foreach (order[k]) check(claim[order[k]] == 0, "directed claim covered");
    po_random = 1'b1;
    repeat (PUSHOUT_CYCLES) @(negedge clk);
    po_stop = 1'b1;
    fork
      begin
        while (claim.sum() != 0 || walk_busy || event_expected || released.size() != 0)
        @(negedge clk);
        @(negedge clk);
      end
      begin
        repeat (20000) @(negedge clk);
        check(1'b0, "push-out did not drain");
      end
    join_any
    disable fork;
    check(claim.sum() == 0, "every claim covered");
    check(released.size() == 0, "every evicted run freed");
    begin
      int stored;
      stored = 0;
      for (int queue = 0; queue < QUEUES; queue++) stored += queue_cells[queue];
      check(po_pool.owned_count == stored, "push-out cells accounted");
    end
    po_done = 1'b1;
  end

  initial begin
    wait (init_done);
    fork
      begin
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
    end
    deq_done = 1'b1;
  end

  initial begin
    wait (deq_done && po_done);
    $display("read latency %0d, %0d cells: %0d responses (%0d empty), %0d packets, %0d walks",
             READ_LATENCY, NUM_CELLS, responses_done, empty_responses, packets_made, walks_done);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dequeue failed");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "tb_dequeue timed out");
  end

endmodule
