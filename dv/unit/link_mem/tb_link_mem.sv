module tb_link_mem;

  localparam NUM_CELLS = 256;
  localparam CELL_W = $clog2(NUM_CELLS);
  localparam RUN_W = 6 + 3 * CELL_W;
  localparam FREE_W = CELL_W + 2;
  localparam MAX_PACKETS = 1024;
  localparam QUEUES = 64;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;

  logic [         3:0] lm_append_ready;
  logic [         3:0] tr_append_valid;
  logic [         7:0] tr_append_count;
  logic [4*CELL_W-1:0] tr_append_cell0;
  logic [4*CELL_W-1:0] tr_append_cell1;
  logic [         3:0] tr_append_last;
  logic [        23:0] tr_append_queue;
  logic [        55:0] tr_append_length;
  logic [         3:0] lm_commit_valid;
  logic [        23:0] lm_commit_queue;
  logic [        27:0] lm_commit_cells;
  logic [        63:0] lm_head_valid;
  logic [    64*7-1:0] lm_head_cells;
  logic [         7:0] dq_detach_valid;
  logic [        23:0] dq_detach_class;
  logic [         7:0] lm_detach_done;
  logic [        13:0] lm_detach_length;
  logic [   RUN_W-1:0] lm_detach_first;
  logic [  CELL_W-1:0] lm_detach_first_cell;
  logic [  CELL_W-1:0] lm_detach_last_cell;
  logic [   RUN_W-1:0] lm_detach_last;
  logic [         7:0] dq_read_valid;
  logic [8*CELL_W-1:0] dq_read_addr;
  logic [         7:0] lm_read_ready;
  logic [         7:0] lm_read_valid;
  logic [ 8*RUN_W-1:0] lm_read_data;
  logic                po_evict_valid;
  logic [         5:0] po_evict_queue;
  logic                lm_evict_ready;
  logic                lm_evict_run_valid;
  logic [  FREE_W-1:0] lm_evict_run;
  logic                lm_evict_run_first;
  logic [         6:0] lm_evict_cells;

  sbm_link_mem #(
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lm_append_ready     (lm_append_ready),
      .tr_append_valid     (tr_append_valid),
      .tr_append_count     (tr_append_count),
      .tr_append_cell0     (tr_append_cell0),
      .tr_append_cell1     (tr_append_cell1),
      .tr_append_last      (tr_append_last),
      .tr_append_queue     (tr_append_queue),
      .tr_append_length    (tr_append_length),
      .lm_commit_valid     (lm_commit_valid),
      .lm_commit_queue     (lm_commit_queue),
      .lm_commit_cells     (lm_commit_cells),
      .lm_head_valid       (lm_head_valid),
      .lm_head_cells       (lm_head_cells),
      .dq_detach_valid     (dq_detach_valid),
      .dq_detach_class     (dq_detach_class),
      .lm_detach_done      (lm_detach_done),
      .lm_detach_length    (lm_detach_length),
      .lm_detach_first     (lm_detach_first),
      .lm_detach_first_cell(lm_detach_first_cell),
      .lm_detach_last_cell (lm_detach_last_cell),
      .lm_detach_last      (lm_detach_last),
      .dq_read_valid       (dq_read_valid),
      .dq_read_addr        (dq_read_addr),
      .lm_read_ready       (lm_read_ready),
      .lm_read_valid       (lm_read_valid),
      .lm_read_data        (lm_read_data),
      .po_evict_valid      (po_evict_valid),
      .po_evict_queue      (po_evict_queue),
      .lm_evict_ready      (lm_evict_ready),
      .lm_evict_run_valid  (lm_evict_run_valid),
      .lm_evict_run        (lm_evict_run),
      .lm_evict_run_first  (lm_evict_run_first),
      .lm_evict_cells      (lm_evict_cells)
  );

  always #5 clk = ~clk;

  // results
  int passed = 0;
  int failed = 0;

  // a broken design can fail a check every cycle, and the messages alone would
  // then outlast any wall-clock limit, so the run ends at the failure limit
  localparam int MAX_FAILURES = 20;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%0t: %s", $time, message);
      if (failed >= MAX_FAILURES) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "stopped after %0d failed checks", failed);
      end
    end
  endfunction

  // packets
  int packet_queue[MAX_PACKETS];
  int packet_length[MAX_PACKETS];
  int packet_cells[MAX_PACKETS][$];
  int run_first[MAX_PACKETS][$];
  int run_count[MAX_PACKETS][$];
  int packet_prev[MAX_PACKETS];
  longint packet_seq[MAX_PACKETS];
  int next_id = 0;
  bit packet_live[MAX_PACKETS];

  // free pool
  bit free_cell[NUM_CELLS];
  int free_count;
  int recent[$];

  // queues and pipes
  int model_queue[QUEUES][$];
  int pipe_todo[4][$];
  int pipe_pos[4];
  int commit_wait[4][$];
  longint cycle = 0;
  longint watchdog_cycles = 2_000_000;

  // dequeue ports
  localparam PORT_IDLE = 0;
  localparam PORT_DETACH = 1;
  localparam PORT_WALK = 2;
  int port_state[8];
  int port_queue[8];
  int port_id[8];
  int port_run[8];
  bit port_read_want[8];
  bit port_read_sent[8];
  int port_read_addr[8];
  logic [RUN_W-1:0] port_last_entry[8];
  int detach_class[8];

  // eviction requester
  int evict_queue = -1;
  bit evict_walking = 0;
  int evict_target;
  int evict_runs_first[$];
  int evict_runs_count[$];
  int evicted_packets = 0;
  int evicted_older = 0;
  int evicted_newer = 0;

  // knobs
  int new_rate = 0;
  int beat_rate = 80;
  int detach_rate = 0;
  int evict_rate = 0;
  int read_rate = 80;
  int alloc_mode = -1;
  int queue_set[$] = '{0, 1, 2, 9, 17, 26, 35, 44, 53, 63};
  int committed = 0;
  int resets = 0;
  int detached = 0;

  function automatic int entry_count(logic [RUN_W-1:0] entry);
    return entry[1:0];
  endfunction
  function automatic int entry_eop(logic [RUN_W-1:0] entry);
    return entry[5:2];
  endfunction
  function automatic int entry_next(logic [RUN_W-1:0] entry);
    return entry[6+:CELL_W];
  endfunction
  function automatic int entry_prev(logic [RUN_W-1:0] entry);
    return entry[6+CELL_W+:CELL_W];
  endfunction
  function automatic int entry_prev2(logic [RUN_W-1:0] entry);
    return entry[6+2*CELL_W+:CELL_W];
  endfunction

  // free pool
  function automatic void release_cell(int slot);
    check(!free_cell[slot], $sformatf("slot %0d freed twice", slot));
    free_cell[slot] = 1'b1;
    free_count++;
    recent.push_back(slot);
    if (recent.size() > 64) void'(recent.pop_front());
  endfunction

  function automatic void take_cell(int id, int slot);
    free_cell[slot] = 1'b0;
    free_count--;
    packet_cells[id].push_back(slot);
  endfunction

  function automatic void allocate(int id, int cells, int mode);
    int start;
    int slot;
    start = $urandom_range(NUM_CELLS - 1);
    case (mode)
      1: begin
        while (packet_cells[id].size() < cells) begin
          slot = $urandom_range(NUM_CELLS - 1);
          if (free_cell[slot]) take_cell(id, slot);
        end
      end
      2: begin
        for (int i = recent.size() - 1; i >= 0 && packet_cells[id].size() < cells; i--) begin
          if (free_cell[recent[i]]) take_cell(id, recent[i]);
        end
      end
      3: begin
        for (int i = 0; i < NUM_CELLS && packet_cells[id].size() < cells; i++) begin
          slot = (start + NUM_CELLS - i) % NUM_CELLS;
          if (free_cell[slot]) take_cell(id, slot);
        end
      end
      default: ;
    endcase
    for (int i = 0; i < NUM_CELLS && packet_cells[id].size() < cells; i++) begin
      slot = (start + i) % NUM_CELLS;
      if (free_cell[slot]) take_cell(id, slot);
    end
  endfunction

  // runs as the specification defines them
  function automatic void split_runs(int id);
    int last;
    run_first[id].delete();
    run_count[id].delete();
    last = -10;
    for (int i = 0; i < packet_cells[id].size(); i++) begin
      int slot = packet_cells[id][i];
      if (i != 0 && slot == last + 1 && (slot % 4) != 0) begin
        int open = run_count[id].size() - 1;
        run_count[id][open] = run_count[id][open] + 1;
      end else begin
        run_first[id].push_back(slot);
        run_count[id].push_back(1);
      end
      last = slot;
    end
  endfunction

  function automatic int new_packet(int pipe, int queue, int cells, int mode);
    int id;
    // every live packet holds a cell, so a free id is always found
    while (packet_live[next_id]) next_id = (next_id + 1) % MAX_PACKETS;
    id = next_id;
    next_id = (next_id + 1) % MAX_PACKETS;
    packet_live[id] = 1'b1;
    packet_queue[id] = queue;
    packet_cells[id].delete();
    packet_length[id] = (cells - 1) * 128 + $urandom_range(1, 128);
    allocate(id, cells, mode);
    split_runs(id);
    pipe_todo[pipe].push_back(id);
    return id;
  endfunction

  function automatic int random_cells();
    int pick = $urandom_range(99);
    if (pick < 55) return $urandom_range(1, 4);
    if (pick < 85) return $urandom_range(5, 16);
    return $urandom_range(17, 72);
  endfunction

  // packets left in a queue once requests in progress take theirs
  function automatic int spare(int queue);
    int count = model_queue[queue].size();
    if (evict_queue == queue) count--;
    if (evict_walking && packet_queue[evict_target] == queue) count--;
    if (port_state[queue/8] == PORT_DETACH && port_queue[queue/8] == queue) count--;
    return count;
  endfunction

  // drive, just after the clock edge

  task automatic drive();
    tr_append_valid = '0;
    tr_append_last  = '0;
    for (int pipe = 0; pipe < 4; pipe++) begin
      int cells;
      if (pipe_todo[pipe].size() == 0 && $urandom_range(99) < new_rate && free_count > 0) begin
        cells = random_cells();
        if (cells > free_count) cells = free_count;
        void'(new_packet(
            pipe,
            queue_set[$urandom_range(
                queue_set.size()-1
            )],
            cells,
            alloc_mode >= 0 ? alloc_mode : $urandom_range(
                3)
        ));
      end
      if (pipe_todo[pipe].size() != 0 && lm_append_ready[pipe] && $urandom_range(
              99
          ) < beat_rate) begin
        int id = pipe_todo[pipe][0];
        int left = packet_cells[id].size() - pipe_pos[pipe];
        int count = (left >= 2 && $urandom_range(1)) ? 2 : 1;
        tr_append_valid[pipe] = 1'b1;
        tr_append_count[pipe*2+:2] = count;
        tr_append_cell0[pipe*CELL_W+:CELL_W] = packet_cells[id][pipe_pos[pipe]];
        tr_append_cell1[pipe*CELL_W+:CELL_W] = count == 2 ? packet_cells[id][pipe_pos[pipe]+1] :
            $urandom;
        tr_append_last[pipe] = (left == count);
        tr_append_queue[pipe*6+:6] = packet_queue[id];
        tr_append_length[pipe*14+:14] = packet_length[id];
      end
    end

    for (int port = 0; port < 8; port++) begin
      if (port_state[port] == PORT_IDLE && $urandom_range(99) < detach_rate) begin
        int start = $urandom_range(7);
        for (int k = 0; k < 8; k++) begin
          int queue = port * 8 + (start + k) % 8;
          if (port_state[port] == PORT_IDLE && spare(queue) >= 1) begin
            port_state[port] = PORT_DETACH;
            port_queue[port] = queue;
          end
        end
      end
      if (port_state[port] == PORT_DETACH && detach_class[port] >= 0) begin
        port_queue[port] = port * 8 + detach_class[port];
      end
      dq_detach_valid[port] = (port_state[port] == PORT_DETACH);
      dq_detach_class[port*3+:3] = port_queue[port] % 8;
      if (port_read_want[port] && !port_read_sent[port] && !dq_read_valid[port]) begin
        dq_read_valid[port] = $urandom_range(99) < read_rate;
        dq_read_addr[port*CELL_W+:CELL_W] = port_read_addr[port];
      end
    end

    if (evict_queue < 0 && !evict_walking && $urandom_range(99) < evict_rate) begin
      int queue = queue_set[$urandom_range(queue_set.size()-1)];
      if (spare(queue) >= 1) evict_queue = queue;
    end
    po_evict_valid = (evict_queue >= 0);
    if (evict_queue >= 0) po_evict_queue = evict_queue;
  endtask

  // observe, in the middle of the cycle

  function automatic void check_entry(int id, int run, logic [RUN_W-1:0] entry, string where);
    int last = run_first[id].size() - 1;
    check(entry_count(entry) == run_count[id][run] - 1, $sformatf(
          "%s: packet %0d run %0d count %0d, expected %0d",
          where,
          id,
          run,
          entry_count(
              entry
          ) + 1,
          run_count[id][run]
          ));
    check(entry_eop(entry) == (run == last ? (1 << (run_count[id][run] - 1)) : 0), $sformatf(
          "%s: packet %0d run %0d eop %b", where, id, run, entry_eop(entry)));
    if (run < last) begin
      check(entry_next(entry) == run_first[id][run+1], $sformatf(
            "%s: packet %0d run %0d next %0d, expected %0d",
            where,
            id,
            run,
            entry_next(
                entry
            ),
            run_first[id][run+1]
            ));
    end
    if (run >= 1) begin
      check(entry_prev(entry) == run_first[id][run-1], $sformatf(
            "%s: packet %0d run %0d prev %0d", where, id, run, entry_prev(entry)));
    end else if (packet_prev[id] >= 0) begin
      check(entry_prev(entry) == packet_prev[id], $sformatf(
            "%s: packet %0d first run prev %0d, expected %0d",
            where,
            id,
            entry_prev(
                entry
            ),
            packet_prev[id]
            ));
    end
    if (run >= 2) begin
      check(entry_prev2(entry) == run_first[id][run-2], $sformatf(
            "%s: packet %0d run %0d prev2 %0d", where, id, run, entry_prev2(entry)));
    end else if (run == 1 && packet_prev[id] >= 0) begin
      check(entry_prev2(entry) == packet_prev[id], $sformatf(
            "%s: packet %0d second run prev2 %0d", where, id, entry_prev2(entry)));
    end
  endfunction

  function automatic void release_run(int id, int run);
    for (int i = 0; i < run_count[id][run]; i++) release_cell(run_first[id][run] + i);
  endfunction

  // the port holds run's entry; the previous run is freed only now
  function automatic void port_advance(int port, logic [RUN_W-1:0] entry);
    int id = port_id[port];
    int run = port_run[port];
    int last = run_first[id].size() - 1;
    check_entry(id, run, entry, $sformatf("port %0d", port));
    if (run > 0) release_run(id, run - 1);
    if (run == last) begin
      release_run(id, run);
      packet_live[id]  = 1'b0;
      port_state[port] = PORT_IDLE;
      detached++;
      return;
    end
    port_run[port] = run + 1;
    if (run + 1 == last) begin
      port_advance(port, port_last_entry[port]);
    end else begin
      port_read_want[port] = 1'b1;
      port_read_sent[port] = 1'b0;
      port_read_addr[port] = entry_next(entry);
    end
  endfunction

  function automatic void observe();
    // commits land first
    for (int pipe = 0; pipe < 4; pipe++) begin
      if (lm_commit_valid[pipe]) begin
        int id;
        int queue;
        check(commit_wait[pipe].size() != 0, $sformatf("pipe %0d commit with nothing pending", pipe
              ));
        if (commit_wait[pipe].size() != 0) begin
          id = commit_wait[pipe].pop_front();
          queue = packet_queue[id];
          check(lm_commit_queue[pipe*6+:6] == queue, $sformatf(
                "pipe %0d commit queue %0d, expected %0d", pipe, lm_commit_queue[pipe*6+:6], queue
                ));
          check(lm_commit_cells[pipe*7+:7] == packet_cells[id].size(), $sformatf(
                "pipe %0d commit cells %0d, expected %0d",
                pipe,
                lm_commit_cells[pipe*7+:7],
                packet_cells[id].size()
                ));
          for (int other = 0; other < 4; other++) begin
            for (int k = 0; k < commit_wait[other].size(); k++) begin
              int waiting = commit_wait[other][k];
              check(!(packet_queue[waiting] == queue && packet_seq[waiting] < packet_seq[id]),
                    $sformatf(
                    "queue %0d commit of packet %0d overtakes packet %0d", queue, id, waiting));
            end
          end
          if (model_queue[queue].size() != 0) begin
            int tail = model_queue[queue][$];
            packet_prev[id] = run_first[tail][run_first[tail].size()-1];
          end else begin
            packet_prev[id] = -1;
          end
          model_queue[queue].push_back(id);
          committed++;
        end
      end
    end

    // detaches finished at the edge
    for (int port = 0; port < 8; port++) begin
      if (lm_detach_done[port]) begin
        int queue = port_queue[port];
        int id;
        check(port_state[port] == PORT_DETACH, $sformatf("port %0d detach done unasked", port));
        check(model_queue[queue].size() != 0, $sformatf("detach from empty queue %0d", queue));
        if (port_state[port] == PORT_DETACH && model_queue[queue].size() != 0) begin
          id = model_queue[queue].pop_front();
          check(
              lm_detach_length == packet_length[id], $sformatf(
              "port %0d detach length %0d, expected %0d", port, lm_detach_length, packet_length[id]
              ));
          check(lm_detach_first_cell == packet_cells[id][0], $sformatf(
                "port %0d detach first slot %0d, expected %0d",
                port,
                lm_detach_first_cell,
                packet_cells[id][0]
                ));
          check(lm_detach_last_cell == run_first[id][run_first[id].size()-1], $sformatf(
                "port %0d detach last slot %0d", port, lm_detach_last_cell));
          check_entry(id, run_first[id].size() - 1, lm_detach_last, "detach last");
          if (model_queue[queue].size() != 0) begin
            int successor = run_first[model_queue[queue][0]][0];
            check(entry_next(lm_detach_last) == successor, $sformatf(
                  "port %0d last run next %0d, expected %0d",
                  port,
                  entry_next(
                      lm_detach_last
                  ),
                  successor
                  ));
            if (run_first[id].size() == 1) begin
              check(entry_next(lm_detach_first) == successor, $sformatf(
                    "port %0d first run next %0d, expected %0d",
                    port,
                    entry_next(
                        lm_detach_first
                    ),
                    successor
                    ));
            end
          end
          port_id[port] = id;
          port_run[port] = 0;
          port_state[port] = PORT_WALK;
          port_last_entry[port] = lm_detach_last;
          port_read_want[port] = 1'b0;
          port_advance(port, lm_detach_first);
        end
      end
    end

    // read returns
    for (int port = 0; port < 8; port++) begin
      if (lm_read_valid[port]) begin
        check(port_read_want[port] && port_read_sent[port], $sformatf(
              "port %0d read data unasked", port));
        if (port_read_want[port] && port_read_sent[port]) begin
          port_read_want[port] = 1'b0;
          port_advance(port, lm_read_data[port*RUN_W+:RUN_W]);
        end
      end
    end

    // eviction runs, tail first
    if (lm_evict_run_valid) begin
      check(evict_walking, "eviction run outside a walk");
      evict_runs_first.push_front(lm_evict_run[CELL_W-1:0]);
      evict_runs_count.push_front(lm_evict_run[CELL_W+:2] + 1);
      if (lm_evict_run_first) begin
        int id = evict_target;
        int queue = packet_queue[id];
        check(lm_evict_cells == packet_cells[id].size(), $sformatf(
              "eviction of packet %0d reports %0d cells, expected %0d",
              id,
              lm_evict_cells,
              packet_cells[id].size()
              ));
        check(evict_runs_first == run_first[id] && evict_runs_count == run_count[id], $sformatf(
              "eviction of packet %0d runs %p/%p, expected %p/%p",
              id,
              evict_runs_first,
              evict_runs_count,
              run_first[id],
              run_count[id]
              ));
        check(model_queue[queue].size() != 0 && model_queue[queue][$] == id, $sformatf(
              "evicted packet %0d is not the tail of queue %0d", id, queue));
        if (model_queue[queue].size() != 0) void'(model_queue[queue].pop_back());
        for (int i = 0; i < packet_cells[id].size(); i++) release_cell(packet_cells[id][i]);
        packet_live[id] = 1'b0;
        evict_walking   = 1'b0;
        evicted_packets++;
      end
    end

    // eviction accepted on the queue as it stands now
    if (po_evict_valid && lm_evict_ready) begin
      check(evict_queue >= 0 && model_queue[evict_queue].size() != 0, "eviction of empty queue");
      if (evict_queue >= 0 && model_queue[evict_queue].size() != 0) begin
        evict_target  = model_queue[evict_queue][$];
        evict_walking = 1'b1;
        evict_runs_first.delete();
        evict_runs_count.delete();
      end
      evict_queue = -1;
    end

    // read handshakes
    for (int port = 0; port < 8; port++) begin
      if (dq_read_valid[port] && lm_read_ready[port]) begin
        check(lm_read_ready[port] && port_read_want[port], "read handshake unasked");
        port_read_sent[port] = 1'b1;
      end
    end

    // appends
    for (int pipe = 0; pipe < 4; pipe++) begin
      if (tr_append_valid[pipe]) begin
        int id = pipe_todo[pipe][0];
        check(lm_append_ready[pipe], "append without ready");
        pipe_pos[pipe] += tr_append_count[pipe*2+:2];
        if (tr_append_last[pipe]) begin
          void'(pipe_todo[pipe].pop_front());
          pipe_pos[pipe] = 0;
          packet_seq[id] = cycle * 4 + pipe;
          commit_wait[pipe].push_back(id);
        end
      end
    end

    // head state against the model
    for (int queue = 0; queue < QUEUES; queue++) begin
      bit valid = model_queue[queue].size() != 0;
      if (lm_head_valid[queue] !== valid) begin
        check(0, $sformatf(
              "queue %0d head_valid %b, model %0d packets",
              queue,
              lm_head_valid[queue],
              model_queue[queue].size()
              ));
      end else if (valid) begin
        int id = model_queue[queue][0];
        if (lm_head_cells[queue*7+:7] !== 7'(packet_cells[id].size())) begin
          check(0, $sformatf(
                "queue %0d head cells %0d, expected %0d",
                queue,
                lm_head_cells[queue*7+:7],
                packet_cells[id].size()
                ));
        end
      end
    end
  endfunction

  // read valid drops after its handshake
  always @(posedge clk) begin
    #1;
    for (int port = 0; port < 8; port++) begin
      if (port_read_sent[port]) dq_read_valid[port] = 1'b0;
    end
  end

  bit running = 0;

  initial begin
    forever begin
      @(posedge clk);
      #2;
      if (running) drive();
      @(negedge clk);
      if (running) observe();
      cycle++;
    end
  end

  // scenarios

  function automatic bit quiet();
    if (evict_queue >= 0 || evict_walking) return 0;
    for (int pipe = 0; pipe < 4; pipe++) begin
      if (pipe_todo[pipe].size() != 0 || commit_wait[pipe].size() != 0) return 0;
    end
    for (int port = 0; port < 8; port++) if (port_state[port] != PORT_IDLE) return 0;
    return 1;
  endfunction

  task automatic wait_quiet(int limit);
    int waited = 0;
    while (!quiet() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(quiet(), $sformatf("no progress after %0d cycles", limit));
  endtask

  task automatic drain();
    int saved_new = new_rate;
    int saved_evict = evict_rate;
    int saved_detach = detach_rate;
    bit empty;
    new_rate = 0;
    evict_rate = 0;
    detach_rate = 100;
    for (int round = 0; round < 200000; round++) begin
      @(posedge clk);
      empty = quiet();
      for (int queue = 0; queue < QUEUES; queue++) if (model_queue[queue].size() != 0) empty = 0;
      if (empty) break;
    end
    check(empty, "drain did not finish");
    check(free_count == NUM_CELLS, $sformatf("%0d cells lost after drain", NUM_CELLS - free_count));
    new_rate = saved_new;
    evict_rate = saved_evict;
    detach_rate = saved_detach;
  endtask

  task automatic detach_one(int queue);
    int port = queue / 8;
    wait (port_state[port] == PORT_IDLE);
    @(posedge clk);
    detach_class[port] = queue % 8;
    port_queue[port]   = queue;
    port_state[port]   = PORT_DETACH;
    wait (port_state[port] != PORT_DETACH);
    detach_class[port] = -1;
  endtask

  // commit and eviction request reaching one queue together
  task automatic directed_commit_meets_evict();
    int queue = 12;
    for (int offset = 0; offset < 10; offset++) begin
      int older;
      int newer;
      older = new_packet(1, queue, 1 + offset % 3, 0);
      wait_quiet(2000);
      newer = new_packet(0, queue, 1 + offset % 5, offset % 4);
      wait (commit_wait[0].size() != 0);
      repeat (offset) @(posedge clk);
      evict_queue = queue;
      wait_quiet(2000);
      if (model_queue[queue].size() == 1 && model_queue[queue][0] == older) evicted_newer++;
      else if (model_queue[queue].size() == 1 && model_queue[queue][0] == newer) evicted_older++;
      else check(0, "commit against eviction left the queue wrong");
      drain();
    end
    check(evicted_older != 0 && evicted_newer != 0, $sformatf(
          "commit against eviction: older evicted %0d, newer evicted %0d",
          evicted_older,
          evicted_newer
          ));
  endtask

  // detach on a one-packet queue, alone and against a commit
  task automatic directed_single_packet_detach();
    int queue = 20;
    for (int round = 0; round < 6; round++) begin
      void'(new_packet(round % 4, queue, 1 + round * 7, round % 4));
      wait_quiet(2000);
      if (round % 2) void'(new_packet((round + 1) % 4, queue, 3, 0));
      detach_one(queue);
      wait_quiet(2000);
      check(lm_head_valid[queue] == (round % 2), "one-packet detach left head state wrong");
      drain();
    end
  endtask

  // freed cells go straight to the next packet
  task automatic directed_reuse();
    int queue = 30;
    for (int round = 0; round < 6; round++) begin
      int id;
      int reused;
      void'(new_packet(round % 4, queue, 2 + round * 3, round % 2 ? 1 : 0));
      void'(new_packet((round + 1) % 4, queue, 5, 0));
      wait_quiet(2000);
      evict_queue = queue;
      wait_quiet(2000);
      id = new_packet(round % 4, queue, 2 + round * 3, 2);
      reused = 0;
      for (int i = 0; i < packet_cells[id].size(); i++) begin
        for (int k = 0; k < packet_cells[evict_target].size(); k++) begin
          if (packet_cells[id][i] == packet_cells[evict_target][k]) reused++;
        end
      end
      check(reused != 0, $sformatf(
            "packet %0d reuses no cell of evicted packet %0d", id, evict_target));
      wait_quiet(2000);
      detach_one(queue);
      wait_quiet(2000);
      void'(new_packet((round + 2) % 4, 40, 4, 2));
      void'(new_packet((round + 3) % 4, queue, 4, 2));
      wait_quiet(2000);
      evict_queue = queue;
      wait_quiet(2000);
      drain();
    end
  endtask

  // reset in mid-traffic: the block and the model forget every packet
  task automatic reset_under_traffic();
    @(posedge clk);
    #1;
    running = 1'b0;
    rst_n = 1'b0;
    tr_append_valid = '0;
    dq_detach_valid = '0;
    dq_read_valid = '0;
    po_evict_valid = 1'b0;
    repeat (3) @(posedge clk);
    for (int slot = 0; slot < NUM_CELLS; slot++) free_cell[slot] = 1'b1;
    for (int id = 0; id < MAX_PACKETS; id++) packet_live[id] = 1'b0;
    free_count = NUM_CELLS;
    recent.delete();
    for (int queue = 0; queue < QUEUES; queue++) model_queue[queue].delete();
    for (int pipe = 0; pipe < 4; pipe++) begin
      pipe_todo[pipe].delete();
      commit_wait[pipe].delete();
      pipe_pos[pipe] = 0;
    end
    for (int port = 0; port < 8; port++) begin
      port_state[port] = PORT_IDLE;
      port_read_want[port] = 1'b0;
      port_read_sent[port] = 1'b0;
    end
    evict_queue   = -1;
    evict_walking = 1'b0;
    #1;
    rst_n   = 1'b1;
    running = 1'b1;
    resets++;
  endtask

  task automatic random_traffic(int cycles);
    new_rate = 30;
    detach_rate = 10;
    evict_rate = 8;
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (i % 15000 == 7500) reset_under_traffic();
      if (i % 2000 == 1000) begin
        beat_rate   = $urandom_range(30, 100);
        read_rate   = $urandom_range(30, 100);
        detach_rate = $urandom_range(2, 30);
        evict_rate  = $urandom_range(2, 30);
      end
    end
    drain();
    new_rate = 0;
    detach_rate = 0;
    evict_rate = 0;
  endtask

  initial begin
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    watchdog_cycles = 2_000_000 + 20 * longint'(cycles);
    for (int slot = 0; slot < NUM_CELLS; slot++) free_cell[slot] = 1'b1;
    free_count = NUM_CELLS;
    for (int port = 0; port < 8; port++) begin
      port_state[port]   = PORT_IDLE;
      detach_class[port] = -1;
    end
    tr_append_valid = '0;
    tr_append_count = '0;
    tr_append_cell0 = '0;
    tr_append_cell1 = '0;
    tr_append_last = '0;
    tr_append_queue = '0;
    tr_append_length = '0;
    dq_detach_valid = '0;
    dq_detach_class = '0;
    dq_read_valid = '0;
    dq_read_addr = '0;
    po_evict_valid = 1'b0;
    po_evict_queue = '0;

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    running = 1'b1;

    directed_commit_meets_evict();
    directed_single_packet_detach();
    directed_reuse();
    random_traffic(cycles);

    $display("packets: %0d committed, %0d dequeued, %0d evicted", committed, detached,
             evicted_packets);
    $display("commit against eviction: older packet evicted %0d times, newer %0d times",
             evicted_older, evicted_newer);
    $display("resets under traffic: %0d", resets);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "link memory test failed");
    $finish;
  end

  // cycle watchdog, well above the length of a passing run
  always @(posedge clk) begin
    if (cycle >= watchdog_cycles) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

endmodule
