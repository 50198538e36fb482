module tb_link_mem;

  localparam NUM_CELLS = 256;
  localparam CELL_W = $clog2(NUM_CELLS);
  localparam RUN_W = 6 + 3 * CELL_W;
  localparam FREE_W = CELL_W + 2;
  localparam MAX_PACKETS = 1024;
  localparam QUEUES = 64;
  localparam SPLICES = 4;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;

  // append side
  logic [           3:0] lm_append_ready;
  logic [           3:0] tr_append_valid;
  logic [           7:0] tr_append_count;
  logic [  4*CELL_W-1:0] tr_append_cell0;
  logic [  4*CELL_W-1:0] tr_append_cell1;
  logic [           3:0] tr_append_last;
  logic [          23:0] tr_append_queue;
  logic [          55:0] tr_append_length;

  // heads and starts
  logic [          63:0] lm_head_valid;
  logic [      64*7-1:0] lm_head_cells;
  logic [ 64*CELL_W-1:0] lm_head_first_cell;
  logic [     64*14-1:0] lm_head_length;
  logic [      64*2-1:0] lm_head_first_count;
  logic [ 64*CELL_W-1:0] lm_head_second_cell;
  logic [ 64*CELL_W-1:0] lm_head_last_cell;
  logic [      64*2-1:0] lm_head_last_count;
  logic [           7:0] occ_start_valid;
  logic [          47:0] occ_start_queue;

  // run reads
  logic [           7:0] dq_read_valid;
  logic [  8*CELL_W-1:0] dq_read_addr;
  logic [           7:0] lm_read_ready;
  logic [           7:0] lm_read_valid;
  logic [   8*RUN_W-1:0] lm_read_data;

  // claims
  logic [           3:0] adm_claim_valid;
  logic [          11:0] adm_claim_port;
  logic [     4*8*5-1:0] adm_claim_named;
  logic [     4*8*7-1:0] adm_claim_beyond;
  logic [4*8*CELL_W-1:0] adm_claim_first;
  logic [    4*8*16-1:0] adm_claim_seq;
  logic                  po_claim_afull;

  // engine to link memory, one walk per lane
  logic [          63:0] po_queue_busy;
  logic [           3:0] po_walk_valid;
  logic [           3:0] lm_walk_ready;
  logic [          23:0] po_walk_queue;
  logic [          19:0] po_walk_named;
  logic [          27:0] po_walk_beyond;
  logic [  4*CELL_W-1:0] po_walk_first;
  logic [          63:0] po_walk_seq;
  logic [     64*16-1:0] occ_commit_seq;
  logic [     64*16-1:0] occ_commit_next;
  logic [           3:0] lm_walk_done;
  logic [           3:0] lm_evict_run_valid;
  logic [           3:0] po_evict_run_ready;
  logic [  4*FREE_W-1:0] lm_evict_run;
  logic [           3:0] lm_evict_packet_valid;
  logic [  4*CELL_W-1:0] lm_evict_packet_cell;
  logic [          27:0] lm_evict_packet_cells;

  // events, reports, frees
  logic [           3:0] m_evict_valid;
  logic [          23:0] m_evict_queue;
  logic [  4*CELL_W-1:0] m_evict_cell;
  logic [          27:0] m_evict_cells;
  logic [           3:0] po_report_valid;
  logic [          23:0] po_report_queue;
  logic [           3:0] po_report_beyond;
  logic [          27:0] po_report_covered;
  logic [          27:0] po_report_surplus;
  logic                  po_free_valid;
  logic [    FREE_W-1:0] po_free_run;
  logic                  fc_po_free_ready;

  // the engine throttles its own run buffers; the testbench adds stalls on top
  logic [           3:0] run_stall;
  wire  [           3:0] engine_run_ready;

  assign po_evict_run_ready = engine_run_ready & ~run_stall;
  wire [3:0] engine_run_valid = lm_evict_run_valid & ~run_stall;

  sbm_link_mem #(
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lm_append_ready      (lm_append_ready),
      .tr_append_valid      (tr_append_valid),
      .tr_append_count      (tr_append_count),
      .tr_append_cell0      (tr_append_cell0),
      .tr_append_cell1      (tr_append_cell1),
      .tr_append_last       (tr_append_last),
      .tr_append_queue      (tr_append_queue),
      .tr_append_length     (tr_append_length),
      .lm_head_valid        (lm_head_valid),
      .lm_head_cells        (lm_head_cells),
      .lm_head_first_cell   (lm_head_first_cell),
      .lm_head_length       (lm_head_length),
      .lm_head_first_count  (lm_head_first_count),
      .lm_head_second_cell  (lm_head_second_cell),
      .lm_head_last_cell    (lm_head_last_cell),
      .lm_head_last_count   (lm_head_last_count),
      .occ_start_valid      (occ_start_valid),
      .occ_start_queue      (occ_start_queue),
      .po_queue_busy        (po_queue_busy),
      .dq_read_valid        (dq_read_valid),
      .dq_read_addr         (dq_read_addr),
      .lm_read_ready        (lm_read_ready),
      .lm_read_valid        (lm_read_valid),
      .lm_read_data         (lm_read_data),
      .po_walk_valid        (po_walk_valid),
      .lm_walk_ready        (lm_walk_ready),
      .po_walk_queue        (po_walk_queue),
      .po_walk_named        (po_walk_named),
      .po_walk_beyond       (po_walk_beyond),
      .po_walk_first        (po_walk_first),
      .po_walk_seq          (po_walk_seq),
      .occ_commit_seq       (occ_commit_seq),
      .lm_walk_done         (lm_walk_done),
      .lm_evict_run_valid   (lm_evict_run_valid),
      .po_evict_run_ready   (po_evict_run_ready),
      .lm_evict_run         (lm_evict_run),
      .lm_evict_packet_valid(lm_evict_packet_valid),
      .lm_evict_packet_cell (lm_evict_packet_cell),
      .lm_evict_packet_cells(lm_evict_packet_cells)
  );

  sbm_pushout #(
      .NUM_CELLS(NUM_CELLS)
  ) engine (
      .clk                  (clk),
      .rst_n                (rst_n),
      .adm_claim_valid      (adm_claim_valid),
      .adm_claim_port       (adm_claim_port),
      .adm_claim_named      (adm_claim_named),
      .adm_claim_beyond     (adm_claim_beyond),
      .adm_claim_first      (adm_claim_first),
      .adm_claim_seq        (adm_claim_seq),
      .po_claim_afull       (po_claim_afull),
      .occ_credit_valid     (4'd0),
      .occ_credit_queue     (24'd0),
      .occ_credit_cells     (28'd0),
      .po_queue_busy        (po_queue_busy),
      .po_walk_valid        (po_walk_valid),
      .lm_walk_ready        (lm_walk_ready),
      .po_walk_queue        (po_walk_queue),
      .po_walk_named        (po_walk_named),
      .po_walk_beyond       (po_walk_beyond),
      .po_walk_first        (po_walk_first),
      .po_walk_seq          (po_walk_seq),
      .lm_walk_done         (lm_walk_done),
      .lm_evict_run_valid   (engine_run_valid),
      .po_evict_run_ready   (engine_run_ready),
      .lm_evict_run         (lm_evict_run),
      .lm_evict_packet_valid(lm_evict_packet_valid),
      .lm_evict_packet_cell (lm_evict_packet_cell),
      .lm_evict_packet_cells(lm_evict_packet_cells),
      .m_evict_valid        (m_evict_valid),
      .m_evict_queue        (m_evict_queue),
      .m_evict_cell         (m_evict_cell),
      .m_evict_cells        (m_evict_cells),
      .po_report_valid      (po_report_valid),
      .po_report_queue      (po_report_queue),
      .po_report_beyond     (po_report_beyond),
      .po_report_covered    (po_report_covered),
      .po_report_surplus    (po_report_surplus),
      .po_free_valid        (po_free_valid),
      .po_free_run          (po_free_run),
      .fc_po_free_ready     (fc_po_free_ready)
  );

  // the run ram banks alone, for directed bank tests
  localparam BANK_W = 4;
  localparam BANKS = 1 << BANK_W;
  localparam WRITERS = 8;
  localparam READERS = 12;
  localparam CLIENTS = WRITERS + READERS;

  logic [         CLIENTS-1:0] bank_request;
  logic [  CLIENTS*CELL_W-1:0] bank_addr;
  logic [   WRITERS*RUN_W-1:0] bank_write_data;
  logic [         CLIENTS-1:0] bank_grant;
  logic [         READERS-1:0] bank_read_valid;
  logic [   READERS*RUN_W-1:0] bank_read_data;

  sbm_link_banks #(
      .CELL_W (CELL_W),
      .RUN_W  (RUN_W),
      .BANK_W (BANK_W),
      .WRITERS(WRITERS),
      .READERS(READERS)
  ) banks (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (bank_request),
      .request_addr(bank_addr),
      .write_data  (bank_write_data),
      .grant       (bank_grant),
      .read_valid  (bank_read_valid),
      .read_data   (bank_read_data)
  );

  always #5 clk = ~clk;

  // the link memory's walkers, by lane
  logic [3:0]      walker_busy;
  logic [3:0]      walker_held;
  logic [3:0][3:0] walker_state;
  logic [3:0][5:0] walker_queue;
  logic [3:0] walker_settle_splice;

  for (genvar lane = 0; lane < 4; lane++) begin : g_walker
    assign walker_busy[lane]  = dut.g_walk[lane].u_walk.busy;
    assign walker_held[lane]  = dut.g_walk[lane].u_walk.detach_busy;
    assign walker_state[lane] = dut.g_walk[lane].u_walk.state_reg;
    assign walker_queue[lane] = dut.g_walk[lane].u_walk.queue_reg;
    assign walker_settle_splice[lane] = dut.g_walk[lane].u_walk.waiting &&
        dut.g_walk[lane].u_walk.settled && dut.g_walk[lane].u_walk.search_reg &&
        dut.g_walk[lane].u_walk.snoop_hit;
  end

  // searches whose settle cycle carries a splice of their queue
  int settle_splices = 0;

  always @(posedge clk) if (rst_n) settle_splices += $countones(walker_settle_splice);

  // the splice slots, and what each one's queue held before its splice
  localparam TICKET_W = 8;

  logic [3:0] slot_present;
  logic [3:0] slot_single;
  logic [3:0] slot_unlinked;
  logic [3:0] slot_tail_evicted;
  logic [3:0] slot_started;

  for (genvar slot = 0; slot < SPLICES; slot++) begin : g_slot
    assign slot_present[slot] = dut.u_queues.g_splice[slot].before_present;
    assign slot_single[slot] = dut.u_queues.g_splice[slot].single;
    assign slot_unlinked[slot] = dut.u_queues.g_splice[slot].from_unlink;
    assign slot_tail_evicted[slot] = dut.u_queues.g_splice[slot].evicted;
    assign slot_started[slot] = dut.u_queues.g_splice[slot].from_detach;
  end

  // packet records, banked by the low cell bits: the ram rows and write queue of every bank
  localparam REC_W = 34 + 4 * CELL_W;
  localparam REC_LEN_W = 14;
  localparam REC_LAST_LSB = 18;
  localparam REC_NEXT_LSB = REC_LAST_LSB + 2 * CELL_W;
  localparam REC_PREV_LSB = REC_NEXT_LSB + CELL_W;
  localparam REC_SEQ_LSB = REC_PREV_LSB + CELL_W;
  localparam RECORD_BANKS = 16;
  localparam RECORD_ROWS = NUM_CELLS / RECORD_BANKS;
  localparam WRITE_DEPTH = 8;

  logic [REC_W-1:0] record_ram[NUM_CELLS];
  logic [$clog2(RECORD_ROWS)-1:0] record_queue_row[RECORD_BANKS][WRITE_DEPTH];
  logic [REC_W-1:0] record_queue_data[RECORD_BANKS][WRITE_DEPTH];
  logic [2:0] record_queue_head[RECORD_BANKS];
  logic [3:0] record_queue_count[RECORD_BANKS];

  for (genvar bank = 0; bank < RECORD_BANKS; bank++) begin : g_record_bank
    for (genvar row = 0; row < RECORD_ROWS; row++) begin : g_row
      assign record_ram[row*RECORD_BANKS+bank] =
          dut.u_queues.u_records.g_bank[bank].u_ram.g_flops.mem[row];
    end
    for (genvar entry = 0; entry < WRITE_DEPTH; entry++) begin : g_entry
      assign record_queue_row[bank][entry] =
          dut.u_queues.u_records.g_bank[bank].queue_row_reg[entry];
      assign record_queue_data[bank][entry] =
          dut.u_queues.u_records.g_bank[bank].queue_record_reg[entry];
    end
    assign record_queue_head[bank]  = dut.u_queues.u_records.g_bank[bank].queue_head_reg;
    assign record_queue_count[bank] = dut.u_queues.u_records.g_bank[bank].queue_count_reg;
  end

  function automatic int record_bank_of(int address);
    return address % RECORD_BANKS;
  endfunction

  // a record as a read returns it: the newest queued write to its row, else the ram
  function automatic logic [REC_W-1:0] record_of(int address);
    int bank = record_bank_of(address);
    int row = address / RECORD_BANKS;
    logic [REC_W-1:0] record = record_ram[address];
    for (int age = 0; age < record_queue_count[bank]; age++) begin
      int entry = (record_queue_head[bank] + age) % WRITE_DEPTH;
      if (record_queue_row[bank][entry] == row) record = record_queue_data[bank][entry];
    end
    return record;
  endfunction

  // results
  longint cycle = 0;
  int passed = 0;
  int failed = 0;

  // a broken design can fail a check every cycle, so the run ends at the failure limit
  localparam int MAX_FAILURES = 20;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%0t (cycle %0d): %s", $time, cycle, message);
      if (failed >= MAX_FAILURES) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "stopped after %0d failed checks", failed);
      end
    end
  endfunction

  // packet states
  localparam ST_FREE = 0;
  localparam ST_SENDING = 1;
  localparam ST_SENT = 2;
  localparam ST_SPLICED = 3;
  localparam ST_STARTED = 4;
  localparam ST_EVICTED = 5;

  int packet_state[MAX_PACKETS];
  int packet_queue[MAX_PACKETS];
  int packet_length[MAX_PACKETS];
  int packet_seq[MAX_PACKETS];
  bit packet_claimed[MAX_PACKETS];
  int packet_cells[MAX_PACKETS][$];
  int run_first[MAX_PACKETS][$];
  int run_count[MAX_PACKETS][$];
  bit run_freed[MAX_PACKETS][$];
  int packet_ticket[MAX_PACKETS];
  int next_id = 0;

  // commit tickets, taken at the last beat in pipe order
  int tickets_issued = 0;

  // free pool; freed cells come back after a short delay
  bit free_cell[NUM_CELLS];
  int free_count;
  int returning[$];
  int returning_at[$];

  // queues in commit order, spliced or not, until started or evicted
  int queue_order[QUEUES][$];
  int sent_count[QUEUES];
  int spliced_count[QUEUES];
  int commit_order[$];
  bit beyond_open[QUEUES];
  int claim_seq_last[QUEUES];
  int pipe_todo[4][$];
  int pipe_pos[4];

  // claims: groups of packets per walk, events in service order
  int group_queue[$];
  int group_size[$];
  int group_ids[$];
  int event_id[$];
  int event_beyond[$];
  int event_covered[$];
  int event_surplus[$];
  int evict_seen[MAX_PACKETS];
  int freed_cells[MAX_PACKETS];

  // lanes: the queue each walks, from the command handshake to its unlink
  bit lane_walking[4];
  int lane_queue[4];

  // records leave admission two cycles after the decision
  logic [3:0] record_valid_pipe[3];
  logic [11:0] record_port_pipe[3];
  logic [4*8*5-1:0] record_named_pipe[3];
  logic [4*8*7-1:0] record_beyond_pipe[3];
  logic [4*8*CELL_W-1:0] record_first_pipe[3];
  logic [4*8*16-1:0] record_seq_pipe[3];
  int claims_open = 0;

  // dequeue ports reading started packets
  int port_id[8];
  int port_run[8];
  bit port_read_sent[8];
  bit port_read_asked[8];

  // knobs
  int new_rate = 0;
  int beat_rate = 80;
  int pair_rate = 50;
  int alloc_mode = -1;
  int start_rate = 0;
  int claim_rate = 0;
  int stall_rate = 0;
  int free_rate = 80;
  int read_rate = 80;
  bit short_packets = 0;
  int start_class = -1;
  int burst_rate = 0;
  int burst_queue = 0;
  int queue_set[$] = '{0, 1, 2, 9, 17, 26, 35, 44, 53, 63};
  int committed = 0;
  int splices_parallel = 0;
  int started = 0;
  int evicted = 0;
  int beyond_evicted = 0;
  int straddlers = 0;
  int search_walks = 0;
  int walk_waits = 0;
  longint walk_cycles = 0;
  int link_parallel = 0;
  int link_widest = 0;
  int walks_parallel = 0;
  int walks_widest = 0;
  int events_parallel = 0;
  int events_widest = 0;
  int unlinks_parallel = 0;
  int unlinks_widest = 0;

  // cycles that splice a chain of k packets of one queue, by what the queue held
  // and what else met the chain in that cycle
  bit random_phase = 0;
  int chain_random[5];
  int chain_empty[5];
  int chain_one[5];
  int chain_longer[5];
  int chain_unlink[5];
  int chain_tail_evicted[5];
  int chain_start[5];
  // chains cut by an older slot of another queue on one bank, by members spliced
  int chain_cut[5];
  // chains met by a head advance that empties their queue, by a walk that
  // evicts every packet of it, and by a head advance to the tail
  int chain_start_emptied[5];
  int chain_walk_emptied[5];
  int chain_start_to_tail[5];
  // cycles in which old tails of two queues meet on one record bank
  int tail_meetings = 0;

  // cells
  function automatic void return_cell(int slot);
    check(!free_cell[slot], $sformatf("cell %0d returned twice", slot));
    returning.push_back(slot);
    returning_at.push_back(cycle + $urandom_range(1, 6));
  endfunction

  function automatic void settle_cells();
    while (returning.size() != 0 && returning_at[0] <= cycle) begin
      free_cell[returning[0]] = 1'b1;
      free_count++;
      void'(returning.pop_front());
      void'(returning_at.pop_front());
    end
  endfunction

  function automatic void take_cell(int id, int slot);
    free_cell[slot] = 1'b0;
    free_count--;
    packet_cells[id].push_back(slot);
  endfunction

  // mixed placement: scattered cells, contiguous chunks, newest returns first
  function automatic void allocate(int id, int cells);
    int start = $urandom_range(NUM_CELLS - 1);
    int mode = (alloc_mode >= 0) ? alloc_mode : $urandom_range(2);
    int slot;
    if (mode == 1) begin
      for (int tries = 0; tries < 4 * NUM_CELLS && packet_cells[id].size() < cells; tries++) begin
        slot = $urandom_range(NUM_CELLS - 1);
        if (free_cell[slot]) take_cell(id, slot);
      end
    end
    for (int i = 0; i < NUM_CELLS && packet_cells[id].size() < cells; i++) begin
      slot = (mode == 2) ? (start + NUM_CELLS - i) % NUM_CELLS : (start + i) % NUM_CELLS;
      if (free_cell[slot]) take_cell(id, slot);
    end
  endfunction

  function automatic void split_runs(int id);
    int last = -10;
    run_first[id].delete();
    run_count[id].delete();
    run_freed[id].delete();
    for (int i = 0; i < packet_cells[id].size(); i++) begin
      int slot = packet_cells[id][i];
      if (i != 0 && slot == last + 1 && (slot % 4) != 0) begin
        run_count[id][run_count[id].size()-1]++;
      end else begin
        run_first[id].push_back(slot);
        run_count[id].push_back(1);
        run_freed[id].push_back(1'b0);
      end
      last = slot;
    end
  endfunction

  function automatic int new_packet(int pipe, int queue, int cells);
    int id;
    if (cells > free_count) return -1;
    while (packet_state[next_id] != ST_FREE) next_id = (next_id + 1) % MAX_PACKETS;
    id = next_id;
    next_id = (next_id + 1) % MAX_PACKETS;
    packet_state[id] = ST_SENDING;
    packet_queue[id] = queue;
    packet_claimed[id] = 1'b0;
    packet_cells[id].delete();
    packet_length[id] = (cells - 1) * 128 + $urandom_range(1, 128);
    evict_seen[id] = 0;
    freed_cells[id] = 0;
    allocate(id, cells);
    split_runs(id);
    pipe_todo[pipe].push_back(id);
    return id;
  endfunction

  // a one-cell packet on a chosen cell
  function automatic int new_packet_at(int pipe, int queue, int slot);
    int id;
    if (!free_cell[slot]) return -1;
    while (packet_state[next_id] != ST_FREE) next_id = (next_id + 1) % MAX_PACKETS;
    id = next_id;
    next_id = (next_id + 1) % MAX_PACKETS;
    packet_state[id] = ST_SENDING;
    packet_queue[id] = queue;
    packet_claimed[id] = 1'b0;
    packet_cells[id].delete();
    packet_length[id] = $urandom_range(1, 128);
    evict_seen[id] = 0;
    freed_cells[id] = 0;
    take_cell(id, slot);
    split_runs(id);
    pipe_todo[pipe].push_back(id);
    return id;
  endfunction

  // a burst keeps the queue of the packet before
  function automatic int random_queue();
    if (!(burst_rate > 0 && $urandom_range(99) < burst_rate)) begin
      burst_queue = queue_set[$urandom_range(queue_set.size()-1)];
    end
    return burst_queue;
  endfunction

  function automatic int random_cells();
    int pick = $urandom_range(99);
    if (short_packets) return $urandom_range(1, 2);
    if (pick < 60) return $urandom_range(1, 4);
    if (pick < 90) return $urandom_range(5, 16);
    return $urandom_range(17, 40);
  endfunction

  function automatic int cells_of(int id);
    return packet_cells[id].size();
  endfunction

  // state of the walker on a queue, -1 when none walks it
  function automatic int walk_state_of(int queue);
    for (int lane = 0; lane < 4; lane++) begin
      if (walker_busy[lane] && walker_queue[lane] == queue) return walker_state[lane];
    end
    return -1;
  endfunction

  // oldest packet of a queue still in the list
  function automatic int head_of(int queue);
    for (int i = 0; i < queue_order[queue].size(); i++) begin
      int id = queue_order[queue][i];
      if (packet_state[id] == ST_SPLICED) return id;
    end
    return -1;
  endfunction

  function automatic void drop_from_queue(int id);
    int queue = packet_queue[id];
    for (int i = 0; i < queue_order[queue].size(); i++) begin
      if (queue_order[queue][i] == id) begin
        queue_order[queue].delete(i);
        return;
      end
    end
    check(0, $sformatf("packet %0d missing from queue %0d", id, queue));
  endfunction

  // a claim on one class, as admission would decide it; returns 0 if none fits
  function automatic bit form_claim(int queue, int seq, int named, int beyond, output int first);
    int candidates[$];
    int below;
    int left;
    first = 0;
    for (int i = queue_order[queue].size() - 1; i >= 0; i--) begin
      int id = queue_order[queue][i];
      if (!packet_claimed[id] && packet_seq[id] < seq &&
          (packet_state[id] == ST_SENT || packet_state[id] == ST_SPLICED)) begin
        candidates.push_back(id);
      end
    end
    if (named > candidates.size() || named > 16) return 0;
    below = 0;
    for (int i = named; i < candidates.size(); i++) below += cells_of(candidates[i]);
    if (beyond > below || beyond > 127) return 0;
    if (named == 0 && beyond == 0) return 0;

    // named packets newest first, then whole packets until the beyond cells are covered
    group_queue.push_back(queue);
    group_size.push_back(0);
    for (int i = 0; i < named; i++) begin
      int id = candidates[i];
      if (i == 0) first = packet_cells[id][0];
      packet_claimed[id] = 1'b1;
      group_ids.push_back(id);
      group_size[group_size.size()-1]++;
      event_id.push_back(id);
      event_beyond.push_back(0);
      event_covered.push_back(0);
      event_surplus.push_back(0);
    end
    left = beyond;
    for (int i = named; i < candidates.size() && left > 0; i++) begin
      int id = candidates[i];
      int covered = (cells_of(id) < left) ? cells_of(id) : left;
      packet_claimed[id] = 1'b1;
      group_ids.push_back(id);
      group_size[group_size.size()-1]++;
      event_id.push_back(id);
      event_beyond.push_back(1);
      event_covered.push_back(covered);
      event_surplus.push_back(cells_of(id) - covered);
      if (cells_of(id) > covered) straddlers++;
      left -= covered;
    end
    if (beyond > 0) beyond_open[queue] = 1'b1;
    if (named == 0) search_walks++;
    claim_seq_last[queue] = seq;
    return 1;
  endfunction

  // S counts back from the commits sent to the queue, but never below the
  // queue's last claim, because the commit count it samples only grows
  function automatic int claim_seq(int queue, int back);
    int seq = sent_count[queue] - back;
    return (seq < claim_seq_last[queue]) ? claim_seq_last[queue] : seq;
  endfunction

  // claim record fields of one arrival
  logic [3:0] decide_valid;
  logic [11:0] decide_port;
  logic [4*8*5-1:0] decide_named;
  logic [4*8*7-1:0] decide_beyond;
  logic [4*8*CELL_W-1:0] decide_first;
  logic [4*8*16-1:0] decide_seq;
  int decide_count;

  function automatic void decide_clear();
    decide_valid = '0;
    decide_port = '0;
    decide_named = '0;
    decide_beyond = '0;
    decide_first = '0;
    decide_seq = '0;
    decide_count = 0;
  endfunction

  // one record: classes of one victim port, lowest first
  function automatic bit decide(int port, int class0, int named0, int beyond0, int seq_back0,
                                int class1, int named1, int beyond1, int seq_back1);
    int pipe = decide_count;
    bit any = 0;
    int first;
    int seq;
    if (pipe >= 4) return 0;
    for (int k = 0; k < 2; k++) begin
      int cls = (k == 0) ? class0 : class1;
      int named = (k == 0) ? named0 : named1;
      int beyond = (k == 0) ? beyond0 : beyond1;
      int back = (k == 0) ? seq_back0 : seq_back1;
      int queue = port * 8 + cls;
      if (cls < 0 || beyond_open[queue]) continue;
      seq = claim_seq(queue, back);
      if (form_claim(queue, seq, named, beyond, first)) begin
        any = 1;
        decide_named[(pipe*8+cls)*5+:5] = named;
        decide_beyond[(pipe*8+cls)*7+:7] = beyond;
        decide_first[(pipe*8+cls)*CELL_W+:CELL_W] = first;
        decide_seq[(pipe*8+cls)*16+:16] = seq;
        claims_open++;
      end
    end
    if (any) begin
      decide_valid[pipe] = 1'b1;
      decide_port[pipe*3+:3] = port;
      decide_count++;
    end
    return any;
  endfunction

  // starts, as occupancy grants them: never a claimed head, which waits for its walk
  function automatic bit can_start(int queue);
    int id = head_of(queue);
    return lm_head_valid[queue] && port_id[queue/8] < 0 && occ_start_valid[queue/8] == 1'b0 &&
        !(id >= 0 && packet_claimed[id]);
  endfunction

  function automatic void start_head(int queue);
    int port = queue / 8;
    int id = head_of(queue);
    int runs;
    check(id >= 0, $sformatf("queue %0d head valid with no packet", queue));
    if (id < 0) return;
    check(!packet_claimed[id], $sformatf("queue %0d offers claimed packet %0d", queue, id));
    runs = run_first[id].size();
    check(lm_head_first_cell[queue*CELL_W+:CELL_W] == packet_cells[id][0], $sformatf(
          "queue %0d head first cell %0d, expected %0d",
          queue,
          lm_head_first_cell[queue*CELL_W+:CELL_W],
          packet_cells[id][0]
          ));
    check(lm_head_length[queue*14+:14] == packet_length[id], $sformatf(
          "queue %0d head length %0d, expected %0d",
          queue,
          lm_head_length[queue*14+:14],
          packet_length[id]
          ));
    check(lm_head_cells[queue*7+:7] == cells_of(id), $sformatf(
          "queue %0d head cells %0d, expected %0d", queue, lm_head_cells[queue*7+:7], cells_of(id)
          ));
    check(lm_head_first_count[queue*2+:2] == run_count[id][0] - 1, $sformatf(
          "queue %0d head first run count wrong", queue));
    check(lm_head_last_cell[queue*CELL_W+:CELL_W] == run_first[id][runs-1], $sformatf(
          "queue %0d head last run %0d, expected %0d",
          queue,
          lm_head_last_cell[queue*CELL_W+:CELL_W],
          run_first[id][runs-1]
          ));
    check(lm_head_last_count[queue*2+:2] == run_count[id][runs-1] - 1, $sformatf(
          "queue %0d head last run count wrong", queue));
    if (runs > 1) begin
      check(lm_head_second_cell[queue*CELL_W+:CELL_W] == run_first[id][1], $sformatf(
            "queue %0d head second run %0d, expected %0d",
            queue,
            lm_head_second_cell[queue*CELL_W+:CELL_W],
            run_first[id][1]
            ));
    end
    occ_start_valid[port] = 1'b1;
    occ_start_queue[port*6+:6] = queue;
    packet_state[id] = ST_STARTED;
    drop_from_queue(id);
    port_id[port] = id;
    port_run[port] = 0;
    port_read_sent[port] = 1'b0;
    started++;
  endfunction

  // a started packet is read run by run; the first and last come from the head registers
  function automatic void port_finish(int port);
    int id = port_id[port];
    for (int i = 0; i < cells_of(id); i++) return_cell(packet_cells[id][i]);
    packet_state[id] = ST_FREE;
    port_id[port] = -1;
  endfunction

  // drive, just after the clock edge
  task automatic drive();
    // occupancy counts a commit two cycles after its last beat
    occ_commit_seq = occ_commit_next;
    for (int q = 0; q < QUEUES; q++) occ_commit_next[q*16+:16] = sent_count[q];

    tr_append_valid = '0;
    tr_append_last  = '0;
    for (int pipe = 0; pipe < 4; pipe++) begin
      if (pipe_todo[pipe].size() == 0 && $urandom_range(99) < new_rate && free_count > 8) begin
        void'(new_packet(pipe, random_queue(), random_cells()));
      end
      if (pipe_todo[pipe].size() != 0 && lm_append_ready[pipe] && $urandom_range(
              99
          ) < beat_rate) begin
        int id = pipe_todo[pipe][0];
        int left = cells_of(id) - pipe_pos[pipe];
        int count = (left >= 2 && $urandom_range(99) < pair_rate) ? 2 : 1;
        tr_append_valid[pipe] = 1'b1;
        tr_append_count[pipe*2+:2] = count;
        tr_append_cell0[pipe*CELL_W+:CELL_W] = packet_cells[id][pipe_pos[pipe]];
        tr_append_cell1[pipe*CELL_W+:CELL_W] = (count == 2) ? packet_cells[id][pipe_pos[pipe]+1] :
            $urandom;
        tr_append_last[pipe] = (left == count);
        tr_append_queue[pipe*6+:6] = packet_queue[id];
        tr_append_length[pipe*14+:14] = packet_length[id];
      end
    end

    // starts before claims in one cycle
    occ_start_valid = '0;
    for (int port = 0; port < 8; port++) begin
      if ($urandom_range(99) < start_rate) begin
        int queue = port * 8 + ((start_class >= 0) ? start_class : $urandom_range(7));
        if (can_start(queue)) start_head(queue);
      end
    end

    decide_clear();
    if (!po_claim_afull && $urandom_range(99) < claim_rate) begin
      int records = $urandom_range(1, 4);
      for (int r = 0; r < records; r++) begin
        int queue = queue_set[$urandom_range(queue_set.size()-1)];
        int cls0 = queue % 8;
        int cls1 = (cls0 < 7 && $urandom_range(3) == 0) ? cls0 + 1 : -1;
        int named0 = $urandom_range(0, 3);
        int beyond0 = ($urandom_range(3) == 0) ? $urandom_range(1, 12) : 0;
        if (named0 == 0 && beyond0 == 0) named0 = 1;
        void'(decide(queue / 8, cls0, named0, beyond0, $urandom_range(0, 1), cls1, 1, 0, 0));
      end
    end
    record_valid_pipe[0] = decide_valid;
    record_port_pipe[0] = decide_port;
    record_named_pipe[0] = decide_named;
    record_beyond_pipe[0] = decide_beyond;
    record_first_pipe[0] = decide_first;
    record_seq_pipe[0] = decide_seq;
    adm_claim_valid = record_valid_pipe[2];
    adm_claim_port = record_port_pipe[2];
    adm_claim_named = record_named_pipe[2];
    adm_claim_beyond = record_beyond_pipe[2];
    adm_claim_first = record_first_pipe[2];
    adm_claim_seq = record_seq_pipe[2];

    // reads of started packets' runs
    for (int port = 0; port < 8; port++) begin
      int id = port_id[port];
      dq_read_valid[port] = port_read_asked[port];
      if (id >= 0 && !port_read_sent[port] && !port_read_asked[port]) begin
        if (port_run[port] >= run_first[id].size() - 1) begin
          port_finish(port);
        end else if ($urandom_range(99) < read_rate) begin
          port_read_asked[port] = 1'b1;
          dq_read_valid[port] = 1'b1;
          dq_read_addr[port*CELL_W+:CELL_W] = run_first[id][port_run[port]];
        end
      end
    end

    for (int lane = 0; lane < 4; lane++) run_stall[lane] = ($urandom_range(99) < stall_rate);
    fc_po_free_ready = ($urandom_range(99) < free_rate);
  endtask

  // Splices in commit order on every queue. The packets of one cycle come
  // from the four oldest commits, and those of one queue form a chain that
  // is taken in ticket order, whatever slots hold it.
  function automatic void splice_monitor();
    int position[$];
    int spliced_on[int];
    if ($countones(dut.splice) > 1) splices_parallel++;
    for (int slot = 0; slot < SPLICES; slot++) begin
      if (dut.splice[slot]) begin
        int queue = dut.splice_queue[slot*6+:6];
        int first = dut.splice_first_cell[slot*CELL_W+:CELL_W];
        int found = -1;
        int at = 0;
        for (int index = 0; index < commit_order.size() && index < SPLICES; index++) begin
          int id = commit_order[index];
          if (found < 0 && packet_queue[id] == queue && packet_cells[id][0] == first) found = index;
        end
        check(found >= 0, $sformatf(
              "splice of cell %0d on queue %0d is not among the four oldest commits", first, queue));
        if (found < 0) continue;
        for (int i = 0; i < position.size(); i++) begin
          check(position[i] != found, $sformatf(
                "two slots spliced packet %0d", commit_order[found]));
          if (position[i] == found) found = -1;
        end
        if (found < 0) continue;
        check(dut.splice_ticket[slot*TICKET_W+:TICKET_W] == packet_ticket[commit_order[found]],
              $sformatf("slot %0d splices packet %0d with ticket %0d, expected %0d", slot,
                        commit_order[found], dut.splice_ticket[slot*TICKET_W+:TICKET_W],
                        packet_ticket[commit_order[found]]));
        while (at < position.size() && position[at] < found) at++;
        position.insert(at, found);
      end
    end

    for (int i = 0; i < position.size(); i++) begin
      int id = commit_order[position[i]];
      int queue = packet_queue[id];
      check(packet_seq[id] == spliced_count[queue] % 65536, $sformatf(
            "packet %0d spliced out of order in queue %0d", id, queue));
      spliced_count[queue]++;
      spliced_on[queue] = spliced_on.exists(queue) ? spliced_on[queue] + 1 : 1;
      if (packet_state[id] == ST_SENT) packet_state[id] = ST_SPLICED;
      committed++;
    end
    for (int i = position.size() - 1; i >= 0; i--) commit_order.delete(position[i]);

    foreach (spliced_on[queue]) chain_tally(queue, spliced_on[queue]);
    tally_tail_meetings();
  endfunction

  // slot ages by ticket, at most 40 live
  function automatic bit slot_older(int slot, int other);
    logic [TICKET_W-1:0] age = dut.splice_ticket[other*TICKET_W+:TICKET_W] -
        dut.splice_ticket[slot*TICKET_W+:TICKET_W];
    return other != slot && dut.commit_busy[other] && age[TICKET_W-1];
  endfunction

  // the old tail write of a slot meets that of an older slot of another queue on its bank
  function automatic bit meets_other_queue(int slot);
    for (int other = 0; other < SPLICES; other++) begin
      if (slot_older(slot, other) && dut.u_queues.old_tail_push[other] &&
          dut.u_queues.old_tail_push[slot] &&
          dut.splice_queue[other*6+:6] != dut.splice_queue[slot*6+:6] &&
          dut.u_queues.old_tail_bank[other*4+:4] == dut.u_queues.old_tail_bank[slot*4+:4]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void tally_tail_meetings();
    bit met = 0;
    for (int slot = 0; slot < SPLICES; slot++) if (meets_other_queue(slot)) met = 1;
    if (met) tail_meetings++;
  endfunction

  // one queue's splices of the cycle: their lead, and the members held back
  function automatic void chain_tally(int queue, int spliced);
    int lead = -1;
    bit cut = 0;
    for (int slot = 0; slot < SPLICES; slot++) begin
      if (dut.splice_queue[slot*6+:6] != queue || !dut.commit_busy[slot]) continue;
      if (dut.splice[slot] && dut.u_queues.splice_lead[slot]) lead = slot;
      if (!dut.splice[slot] && !dut.u_queues.splice_lead[slot] && dut.u_queues.bank_wait[slot] &&
          meets_other_queue(slot)) begin
        cut = 1;
      end
    end
    check(lead >= 0, $sformatf("queue %0d spliced %0d packets without a lead", queue, spliced));
    if (lead < 0) return;
    if (cut) chain_cut[spliced]++;
    if (spliced < 2) return;
    if (random_phase) chain_random[spliced]++;
    if (!slot_present[lead]) chain_empty[spliced]++;
    else if (slot_single[lead]) chain_one[spliced]++;
    else chain_longer[spliced]++;
    if (slot_unlinked[lead]) chain_unlink[spliced]++;
    if (slot_tail_evicted[lead]) chain_tail_evicted[spliced]++;
    if (slot_started[lead]) chain_start[spliced]++;

    // Head advance and unlink of the cycle, from the queue's own signals. An
    // advance that keeps the queue present with nothing read ahead takes the tail.
    if (dut.u_queues.detach_apply[queue]) begin
      bit fetched = dut.u_queues.ahead_valid_reg[queue] || dut.u_queues.detach_wait_reg[queue];
      if (!dut.u_queues.detach_present[queue]) chain_start_emptied[spliced]++;
      else if (!fetched) chain_start_to_tail[spliced]++;
    end
    if (unlink_empties(queue)) chain_walk_emptied[spliced]++;
  endfunction

  function automatic int emptied_count(int shape, int members);
    return (shape == 0) ? chain_start_emptied[members] :
        (shape == 1) ? chain_walk_emptied[members] : chain_start_to_tail[members];
  endfunction

  // an unlink on the queue with no packet below or above its span
  function automatic bit unlink_empties(int queue);
    bit bare = 0;
    for (int lane = 0; lane < 4; lane++) begin
      if (dut.u_queues.unlink[lane] && dut.u_queues.walk_queue[lane*6+:6] == queue &&
          !dut.u_queues.unlink_pred_valid[lane] && !dut.u_queues.unlink_succ_valid[lane]) begin
        bare = 1;
      end
    end
    return bare && dut.u_queues.unlink_hit[queue] && !dut.u_queues.unlink_hit_present[queue];
  endfunction

  // sample the cycle that ends at this edge
  task automatic sample ();
    // appends and commits, in pipe order
    for (int pipe = 0; pipe < 4; pipe++) begin
      if (tr_append_valid[pipe]) begin
        int id = pipe_todo[pipe][0];
        pipe_pos[pipe] += tr_append_count[pipe*2+:2];
        if (tr_append_last[pipe]) begin
          int queue = packet_queue[id];
          void'(pipe_todo[pipe].pop_front());
          pipe_pos[pipe]   = 0;
          packet_state[id] = ST_SENT;
          packet_seq[id]   = sent_count[queue];
          packet_ticket[id] = tickets_issued % (1 << TICKET_W);
          tickets_issued++;
          sent_count[queue]++;
          queue_order[queue].push_back(id);
          commit_order.push_back(id);
        end
      end
    end

    // walks held by a start on their queue, and walk occupancy
    for (int lane = 0; lane < 4; lane++) begin
      if (walker_state[lane] == 1 && walker_held[lane]) walk_waits++;
      if (walker_busy[lane]) walk_cycles++;
    end
    if ($countones(walker_busy) > 1) walks_parallel++;
    if ($countones(walker_busy) > walks_widest) walks_widest = $countones(walker_busy);
    if ($countones(lm_walk_done) > 1) unlinks_parallel++;
    if ($countones(lm_walk_done) > unlinks_widest) unlinks_widest = $countones(lm_walk_done);
    if ($countones(dut.link_grant) > 1) link_parallel++;
    if ($countones(dut.link_grant) > link_widest) link_widest = $countones(dut.link_grant);

    splice_monitor();

    // run reads
    for (int port = 0; port < 8; port++) begin
      if (dq_read_valid[port] && lm_read_ready[port]) begin
        port_read_sent[port]  = 1'b1;
        port_read_asked[port] = 1'b0;
      end
      if (lm_read_valid[port]) begin
        int id = port_id[port];
        int run = port_run[port];
        logic [RUN_W-1:0] entry = lm_read_data[port*RUN_W+:RUN_W];
        check(port_read_sent[port] && id >= 0, $sformatf("port %0d read return unasked", port));
        if (id >= 0) begin
          check(entry[1:0] == run_count[id][run] - 1, $sformatf(
                "packet %0d run %0d entry count %0d, expected %0d",
                id,
                run,
                entry[1:0] + 1,
                run_count[id][run]
                ));
          check(entry[6+:CELL_W] == run_first[id][run+1], $sformatf(
                "packet %0d run %0d entry next %0d, expected %0d",
                id,
                run,
                entry[6+:CELL_W],
                run_first[id][run+1]
                ));
          port_run[port]++;
          port_read_sent[port] = 1'b0;
        end
      end
    end

    // walk commands taken, never two lanes on one queue
    for (int lane = 0; lane < 4; lane++) begin
      if (po_walk_valid[lane] && lm_walk_ready[lane]) begin
        int queue = po_walk_queue[lane*6+:6];
        check(!lane_walking[lane], $sformatf("lane %0d took a walk while walking", lane));
        for (int other = 0; other < 4; other++) begin
          check(!(lane_walking[other] && lane_queue[other] == queue), $sformatf(
                "lane %0d walks queue %0d, which lane %0d walks", lane, queue, other));
        end
        lane_walking[lane] = 1'b1;
        lane_queue[lane]   = queue;
      end
    end

    // evicted packets: event and report against the claims of their queue, in claim order
    for (int lane = 0; lane < 4; lane++) begin
      if (m_evict_valid[lane]) begin
        int queue = m_evict_queue[lane*6+:6];
        int slot = -1;
        check(lane_walking[lane] && lane_queue[lane] == queue, $sformatf(
              "lane %0d event on queue %0d, which the lane does not walk", lane, queue));
        for (int i = 0; i < event_id.size() && slot < 0; i++) begin
          if (packet_queue[event_id[i]] == queue) slot = i;
        end
        check(slot >= 0, $sformatf(
              "lane %0d eviction event on queue %0d with no claim expecting it", lane, queue));
        if (slot >= 0) begin
          int id = event_id[slot];
          int beyond = event_beyond[slot];
          int covered = event_covered[slot];
          int surplus = event_surplus[slot];
          event_id.delete(slot);
          event_beyond.delete(slot);
          event_covered.delete(slot);
          event_surplus.delete(slot);
          check(
              m_evict_cell[lane*CELL_W+:CELL_W] == packet_cells[id][0] &&
                m_evict_cells[lane*7+:7] == cells_of(
              id), $sformatf(
              "lane %0d event cell %0d cells %0d, expected packet %0d: cell %0d cells %0d",
              lane,
              m_evict_cell[lane*CELL_W+:CELL_W],
              m_evict_cells[lane*7+:7],
              id,
              packet_cells[id][0],
              cells_of(
                  id
              )
              ));
          check(
              po_report_beyond[lane] == beyond && po_report_covered[lane*7+:7] == covered &&
                po_report_surplus[lane*7+:7] == surplus,
              $sformatf(
              "packet %0d report beyond %0d covered %0d surplus %0d, expected %0d %0d %0d",
              id,
              po_report_beyond[lane],
              po_report_covered[lane*7+:7],
              po_report_surplus[lane*7+:7],
              beyond,
              covered,
              surplus
              ));
          check(po_report_queue[lane*6+:6] == queue, $sformatf(
                "lane %0d report differs from the event", lane));
          check(packet_state[id] == ST_SPLICED, $sformatf(
                "packet %0d evicted in state %0d", id, packet_state[id]));
          evict_seen[id]++;
          evicted++;
          if (beyond) beyond_evicted++;
        end
      end else begin
        check(
            m_evict_queue[lane*6+:6] == 0 && m_evict_cell[lane*CELL_W+:CELL_W] == 0 &&
              m_evict_cells[lane*7+:7] == 0 && po_report_queue[lane*6+:6] == 0 &&
              !po_report_beyond[lane] && po_report_covered[lane*7+:7] == 0 &&
              po_report_surplus[lane*7+:7] == 0,
            $sformatf("lane %0d carries an event or report without its valid", lane));
      end
    end
    check(po_report_valid == m_evict_valid, "report valid differs from the event");
    if ($countones(m_evict_valid) > 1) events_parallel++;
    if ($countones(m_evict_valid) > events_widest) events_widest = $countones(m_evict_valid);

    // frees of evicted runs, only after their packet's event; a freed cell can
    // already sit in a newer packet's run, so the owner is the one not yet freed
    if (po_free_valid && fc_po_free_ready) begin
      int first = po_free_run[CELL_W-1:0];
      int count = po_free_run[CELL_W+:2] + 1;
      int owner = -1;
      int owner_run = -1;
      for (int id = 0; id < MAX_PACKETS && owner < 0; id++) begin
        if (packet_state[id] == ST_SPLICED || packet_state[id] == ST_EVICTED) begin
          for (int r = 0; r < run_first[id].size(); r++) begin
            if (run_first[id][r] == first && run_count[id][r] == count && !run_freed[id][r]) begin
              owner = id;
              owner_run = r;
            end
          end
        end
      end
      check(owner >= 0, $sformatf("free of run %0d+%0d owned by no packet", first, count));
      if (owner >= 0) begin
        check(evict_seen[owner] == 1, $sformatf("run of packet %0d freed before its event", owner));
        for (int i = 0; i < count; i++) return_cell(first + i);
        run_freed[owner][owner_run] = 1'b1;
        freed_cells[owner] += count;
        if (freed_cells[owner] == cells_of(owner) && packet_state[owner] == ST_EVICTED) begin
          packet_state[owner] = ST_FREE;
        end
      end
    end

    // end of a walk: its packets leave the list
    for (int lane = 0; lane < 4; lane++) begin
      if (lm_walk_done[lane]) begin
        int queue = lane_queue[lane];
        int group = -1;
        int offset = 0;
        check(lane_walking[lane], $sformatf("lane %0d walk done with no walk", lane));
        for (int i = 0; i < group_queue.size() && group < 0; i++) begin
          if (group_queue[i] == queue) group = i;
          else offset += group_size[i];
        end
        check(group >= 0, $sformatf("lane %0d walk done on queue %0d with no claim", lane, queue));
        check(walker_queue[lane] == queue, $sformatf(
              "lane %0d walk done on queue %0d, expected %0d", lane, walker_queue[lane], queue));
        if (group >= 0) begin
          int size = group_size[group];
          group_queue.delete(group);
          group_size.delete(group);
          for (int i = 0; i < size; i++) begin
            int id = group_ids[offset];
            group_ids.delete(offset);
            check(evict_seen[id] == 1, $sformatf("walk done before packet %0d was evicted", id));
            drop_from_queue(id);
            packet_state[id] = (freed_cells[id] == cells_of(id)) ? ST_FREE : ST_EVICTED;
          end
          beyond_open[queue] = 1'b0;
          claims_open--;
        end
        lane_walking[lane] = 1'b0;
      end
    end

    // records move down their pipe
    record_valid_pipe[2] = record_valid_pipe[1];
    record_port_pipe[2] = record_port_pipe[1];
    record_named_pipe[2] = record_named_pipe[1];
    record_beyond_pipe[2] = record_beyond_pipe[1];
    record_first_pipe[2] = record_first_pipe[1];
    record_seq_pipe[2] = record_seq_pipe[1];
    record_valid_pipe[1] = record_valid_pipe[0];
    record_port_pipe[1] = record_port_pipe[0];
    record_named_pipe[1] = record_named_pipe[0];
    record_beyond_pipe[1] = record_beyond_pipe[0];
    record_first_pipe[1] = record_first_pipe[0];
    record_seq_pipe[1] = record_seq_pipe[0];
  endtask

  // The list of a queue as the link memory holds it, from the head registers
  // through the records to the tail registers, against the model's spliced
  // packets in commit order: cells, links both ways, lengths and commit numbers.
  function automatic void check_links(int queue, string label);
    int listed[$];
    int address;
    logic [REC_W-1:0] record;
    bit starting = dut.u_queues.pending_reg[queue] ||
        (occ_start_valid[queue/8] && occ_start_queue[queue/8*6+:6] == queue);
    for (int i = 0; i < queue_order[queue].size(); i++) begin
      int id = queue_order[queue][i];
      if (packet_state[id] == ST_SPLICED) listed.push_back(id);
    end
    check(!starting, $sformatf("%squeue %0d list read with a start in flight", label, queue));
    if (listed.size() == 0 || !dut.u_queues.present_reg[queue] || starting) return;
    address = dut.u_queues.head_cell_reg[queue];
    for (int i = 0; i < listed.size(); i++) begin
      int id = listed[i];
      bit last = (i == listed.size() - 1);
      if (i == 0) record = dut.u_queues.head_record_reg[queue*REC_W+:REC_W];
      else if (last) record = dut.u_queues.tail_record_reg[queue*REC_W+:REC_W];
      else record = record_of(address);
      check(address == packet_cells[id][0], $sformatf(
            "%squeue %0d packet %0d of %0d at cell %0d, expected packet %0d at cell %0d",
            label, queue, i + 1, listed.size(), address, id, packet_cells[id][0]));
      if (address != packet_cells[id][0]) return;
      check(record[REC_LEN_W-1:0] == packet_length[id] &&
              record[REC_SEQ_LSB+:16] == packet_seq[id] % 65536, $sformatf(
            "%squeue %0d record of packet %0d: length %0d commit %0d, expected %0d %0d",
            label, queue, id, record[REC_LEN_W-1:0], record[REC_SEQ_LSB+:16], packet_length[id],
            packet_seq[id] % 65536));
      if (i != 0) begin
        check(record[REC_PREV_LSB+:CELL_W] == packet_cells[listed[i-1]][0], $sformatf(
              "%squeue %0d record of packet %0d: prev %0d, expected %0d", label, queue, id,
              record[REC_PREV_LSB+:CELL_W], packet_cells[listed[i-1]][0]));
      end
      if (last) begin
        check(dut.u_queues.tail_cell_reg[queue] == address, $sformatf(
              "%squeue %0d tail %0d, the list ends at %0d", label, queue,
              dut.u_queues.tail_cell_reg[queue], address));
      end else begin
        address = record[REC_NEXT_LSB+:CELL_W];
      end
    end
  endfunction

  // queue registers against the model, where no start is in flight
  localparam int LINK_SWEEP = 8;

  task automatic compare_queues();
    for (int queue = 0; queue < QUEUES; queue++) begin
      int oldest = -1;
      int newest = -1;
      if (dut.u_queues.pending_reg[queue]) continue;
      for (int i = 0; i < queue_order[queue].size(); i++) begin
        int id = queue_order[queue][i];
        if (packet_state[id] == ST_SPLICED) begin
          if (oldest < 0) oldest = id;
          newest = id;
        end
      end
      check(dut.u_queues.present_reg[queue] == (oldest >= 0), $sformatf(
            "queue %0d present %0b, model %0d packets",
            queue,
            dut.u_queues.present_reg[queue],
            queue_order[queue].size()
            ));
      if (oldest >= 0 && dut.u_queues.present_reg[queue]) begin
        check(dut.u_queues.head_cell_reg[queue] == packet_cells[oldest][0], $sformatf(
              "queue %0d head %0d, expected %0d",
              queue,
              dut.u_queues.head_cell_reg[queue],
              packet_cells[oldest][0]
              ));
        check(dut.u_queues.tail_cell_reg[queue] == packet_cells[newest][0], $sformatf(
              "queue %0d tail %0d, expected %0d",
              queue,
              dut.u_queues.tail_cell_reg[queue],
              packet_cells[newest][0]
              ));
      end
      // A walk may leave the records of its span stale until its unlink. Each
      // queue's links are walked every LINK_SWEEP cycles in turn, because a
      // walk of all 64 lists a cycle slows the run about fiftyfold.
      if (walk_state_of(queue) < 0 && (cycle + queue) % LINK_SWEEP == 0) check_links(queue, "");
    end
  endtask

  task automatic step(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      sample ();
      cycle++;
      settle_cells();
      #1;
      compare_queues();
      drive();
    end
  endtask

  // wait until every sent packet is spliced and every claim served
  task automatic settle(int limit);
    int waited = 0;
    while (waited < limit && (commit_order.size() != 0 || claims_open != 0 || event_id.size() != 0 ||
           pipe_todo[0].size() + pipe_todo[1].size() + pipe_todo[2].size() + pipe_todo[3].size()
           != 0)) begin
      step(1);
      waited++;
    end
    check(waited < limit, $sformatf(
          "traffic did not settle in %0d cycles (%0d unspliced, %0d claims)",
          limit,
          commit_order.size(),
          claims_open
          ));
  endtask

  // directed helpers
  int ids[$];

  // one pipe keeps the commit order of directed packets
  task automatic send(int queue, int cells);
    int id = new_packet(0, queue, cells);
    check(id >= 0, "no cells for a directed packet");
    ids.push_back(id);
  endtask

  // Chains: one-cell packets of one queue on the first pipes, whose last
  // beats go in one cycle and take consecutive tickets. Their cells lie on
  // distinct record banks and away from the banks of the given cells, so no
  // write of the chain meets another one unless a case places it there.
  int chain_cells[$];

  function automatic void pick_chain_cells(int members, int avoid[$]);
    bit used[RECORD_BANKS];
    int start = $urandom_range(NUM_CELLS - 1);
    chain_cells.delete();
    foreach (avoid[i]) used[record_bank_of(avoid[i])] = 1'b1;
    for (int i = 0; i < NUM_CELLS && chain_cells.size() < members; i++) begin
      int address = (start + i) % NUM_CELLS;
      if (free_cell[address] && !used[record_bank_of(address)]) begin
        chain_cells.push_back(address);
        used[record_bank_of(address)] = 1'b1;
      end
    end
    check(chain_cells.size() == members, $sformatf("no free cells for a chain of %0d", members));
  endfunction

  // the first cells of every packet a queue holds or waits to splice
  function automatic void queue_cells(int queue, ref int cells[$]);
    for (int i = 0; i < queue_order[queue].size(); i++) begin
      cells.push_back(packet_cells[queue_order[queue][i]][0]);
    end
  endfunction

  task automatic send_chain(int queue, int members);
    int avoid[$];
    queue_cells(queue, avoid);
    pick_chain_cells(members, avoid);
    for (int i = 0; i < chain_cells.size(); i++) begin
      int id = new_packet_at(i, queue, chain_cells[i]);
      check(id >= 0, "chain cell taken");
      if (id >= 0) ids.push_back(id);
    end
  endtask

  // every cell back in the pool, so that directed cells can be chosen
  task automatic cells_home();
    for (int i = 0; i < 100 && free_count != NUM_CELLS; i++) step(1);
    check(free_count == NUM_CELLS, "cells still out before a chain case");
  endtask

  task automatic claim_now(int queue, int named, int beyond, int back);
    int first;
    int seq = claim_seq(queue, back);
    decide_clear();
    if (!form_claim(queue, seq, named, beyond, first)) begin
      check(0, $sformatf("directed claim on queue %0d does not fit", queue));
      return;
    end
    decide_valid[0] = 1'b1;
    decide_port[2:0] = queue / 8;
    decide_named[(queue%8)*5+:5] = named;
    decide_beyond[(queue%8)*7+:7] = beyond;
    decide_first[(queue%8)*CELL_W+:CELL_W] = first;
    decide_seq[(queue%8)*16+:16] = seq;
    claims_open++;
    record_valid_pipe[0] = decide_valid;
    record_port_pipe[0] = decide_port;
    record_named_pipe[0] = decide_named;
    record_beyond_pipe[0] = decide_beyond;
    record_first_pipe[0] = decide_first;
    record_seq_pipe[0] = decide_seq;
  endtask

  function automatic bit expect_events(int expected[$]);
    if (event_id.size() < expected.size()) return 0;
    for (int i = 0; i < expected.size(); i++) begin
      if (event_id[event_id.size()-expected.size()+i] != expected[i]) return 0;
    end
    return 1;
  endfunction

  function automatic bit queue_is(int queue, int expected[$]);
    if (queue_order[queue].size() != expected.size()) return 0;
    for (int i = 0; i < expected.size(); i++) begin
      if (queue_order[queue][i] != expected[i]) return 0;
    end
    return 1;
  endfunction

  // the next step drives random traffic again, so the directed claim stands alone
  task automatic quiet();
    new_rate   = 0;
    start_rate = 0;
    claim_rate = 0;
    stall_rate = 0;
  endtask

  function automatic int evicted_left();
    int left = 0;
    for (int id = 0; id < MAX_PACKETS; id++) if (packet_state[id] == ST_EVICTED) left++;
    return left;
  endfunction

  task automatic drain();
    int waited = 0;
    quiet();
    settle(20000);
    while (waited < 40000) begin
      int left = 0;
      for (int q = 0; q < QUEUES; q++) left += queue_order[q].size();
      for (int p = 0; p < 8; p++) if (port_id[p] >= 0) left++;
      if (left == 0) break;
      start_rate = 100;
      step(1);
      waited++;
    end
    start_rate = 0;
    step(20);

    // the engine's released runs leave through the one free port
    waited = 0;
    while (waited < 20000 && evicted_left() != 0) begin
      step(1);
      waited++;
    end
    check(evicted_left() == 0, $sformatf(
          "%0d evicted packets not freed after the drain", evicted_left()));
    for (int q = 0; q < QUEUES; q++) begin
      check(queue_order[q].size() == 0, $sformatf("queue %0d not drained", q));
      check(!dut.u_queues.present_reg[q], $sformatf("queue %0d still present after drain", q));
    end
  endtask

  // bank tests: a shadow of the run entries, requests held until granted
  logic [RUN_W-1:0] bank_shadow[NUM_CELLS];
  bit bank_written[NUM_CELLS];
  int bank_wait[CLIENTS];
  int bank_expect[READERS][$];
  int bank_longest = 0;
  int bank_full_cycles = 0;
  int bank_conflicts = 0;

  function automatic int bank_of(int address);
    return (address >> 2) % BANKS;
  endfunction

  function automatic int cell_in_bank(int bank, int row);
    return ((row >> 2) << (BANK_W + 2)) | (bank << 2) | (row & 3);
  endfunction

  task automatic bank_request_set(int client, int address);
    bank_request[client] = 1'b1;
    bank_addr[client*CELL_W+:CELL_W] = address;
    if (client < WRITERS) bank_write_data[client*RUN_W+:RUN_W] = {$urandom, $urandom};
  endtask

  // one clock: check the grants and read returns of the cycle that ends
  task automatic bank_clock();
    int banks_asked[BANKS];
    int asked = 0;
    logic [CLIENTS-1:0] granted;
    @(posedge clk);
    granted = bank_grant;
    for (int bank = 0; bank < BANKS; bank++) banks_asked[bank] = 0;
    for (int reader = 0; reader < READERS; reader++) begin
      if (bank_read_valid[reader]) begin
        check(bank_expect[reader].size() != 0, $sformatf("reader %0d returned unasked", reader));
        if (bank_expect[reader].size() != 0) begin
          int address = bank_expect[reader].pop_front();
          check(bank_read_data[reader*RUN_W+:RUN_W] == bank_shadow[address], $sformatf(
                "reader %0d read of cell %0d returned stale data", reader, address));
        end
      end
    end
    for (int client = 0; client < CLIENTS; client++) begin
      int address = bank_addr[client*CELL_W+:CELL_W];
      if (!bank_request[client]) continue;
      asked++;
      banks_asked[bank_of(address)]++;
      if (bank_grant[client]) begin
        if (client < WRITERS) begin
          bank_shadow[address] = bank_write_data[client*RUN_W+:RUN_W];
          bank_written[address] = 1'b1;
        end else begin
          bank_expect[client-WRITERS].push_back(address);
        end
        if (bank_wait[client] > bank_longest) bank_longest = bank_wait[client];
        bank_wait[client] = 0;
      end else begin
        bank_wait[client]++;
        check(bank_wait[client] < CLIENTS, $sformatf(
              "client %0d waited %0d cycles on bank %0d", client, bank_wait[client], bank_of(address)));
      end
    end
    for (int bank = 0; bank < BANKS; bank++) if (banks_asked[bank] > 1) bank_conflicts++;
    if (asked == BANKS && $countones(granted) == BANKS) bank_full_cycles++;
    #1;
    bank_request = bank_request & ~granted;
  endtask

  // reads go to written cells only, so the shadow holds what they must return
  function automatic int bank_written_cell(int bank);
    for (int tries = 0; tries < 64; tries++) begin
      int address = cell_in_bank(bank, $urandom_range(NUM_CELLS / BANKS - 1));
      if (bank_written[address]) return address;
    end
    return -1;
  endfunction

  task automatic bank_tests();
    int order[$];
    bank_request = '0;
    bank_addr = '0;
    bank_write_data = '0;
    for (int client = 0; client < CLIENTS; client++) bank_wait[client] = 0;

    // fill every bank
    for (int row = 0; row < NUM_CELLS / BANKS; row++) begin
      for (int bank = 0; bank < BANKS; bank += WRITERS) begin
        for (int client = 0; client < WRITERS; client++) begin
          bank_request_set(client, cell_in_bank(bank + client, row));
        end
        bank_clock();
        while (bank_request != '0) bank_clock();
      end
    end

    // sixteen clients in one cycle, on sixteen different banks
    for (int round = 0; round < 32; round++) begin
      int first_bank = $urandom_range(BANKS - 1);
      int first_client = $urandom_range(CLIENTS - 1);
      for (int index = 0; index < BANKS; index++) begin
        int client = (first_client + index) % CLIENTS;
        int bank = (first_bank + index) % BANKS;
        if (client < WRITERS) bank_request_set(client, cell_in_bank(bank, $urandom_range(15)));
        else bank_request_set(client, bank_written_cell(bank));
      end
      bank_clock();
      check(bank_request == '0, $sformatf("round %0d: not every client went in one cycle", round));
      while (bank_request != '0) bank_clock();
    end
    check(bank_full_cycles == 32, $sformatf("%0d of 32 cycles granted sixteen clients",
                                            bank_full_cycles));

    // same-bank bursts: one grant a cycle, every client within sixteen cycles
    for (int round = 0; round < 16; round++) begin
      int bank = $urandom_range(BANKS - 1);
      int cycles = 0;
      for (int client = 0; client < CLIENTS; client++) begin
        if (client < WRITERS) bank_request_set(client, cell_in_bank(bank, $urandom_range(15)));
        else bank_request_set(client, bank_written_cell(bank));
      end
      while (bank_request != '0) begin
        logic [CLIENTS-1:0] waiting = bank_request;
        bank_clock();
        check($countones(waiting & ~bank_request) == 1, "a same-bank burst took two grants in a cycle");
        cycles++;
      end
      check(cycles == CLIENTS, $sformatf("same-bank burst took %0d cycles", cycles));
    end

    // random traffic with conflicts
    repeat (4000) begin
      for (int client = 0; client < CLIENTS; client++) begin
        if (!bank_request[client] && $urandom_range(99) < 60) begin
          int bank = $urandom_range(3) == 0 ? 5 : $urandom_range(BANKS - 1);
          if (client < WRITERS) bank_request_set(client, cell_in_bank(bank, $urandom_range(15)));
          else bank_request_set(client, bank_written_cell(bank));
        end
      end
      bank_clock();
    end
    while (bank_request != '0) bank_clock();
    repeat (2) bank_clock();
    for (int reader = 0; reader < READERS; reader++) begin
      check(bank_expect[reader].size() == 0, $sformatf("reader %0d read lost", reader));
    end
    check(bank_conflicts > 1000, $sformatf("only %0d bank conflicts", bank_conflicts));
    $display("run ram banks: %0d conflicts, longest wait %0d cycles", bank_conflicts, bank_longest);
  endtask

  initial begin
    int p0;
    int expected[$];

    free_count = NUM_CELLS;
    for (int i = 0; i < NUM_CELLS; i++) free_cell[i] = 1'b1;
    for (int i = 0; i < MAX_PACKETS; i++) packet_state[i] = ST_FREE;
    for (int q = 0; q < QUEUES; q++) begin
      sent_count[q] = 0;
      spliced_count[q] = 0;
      beyond_open[q] = 0;
      claim_seq_last[q] = 0;
    end
    for (int p = 0; p < 8; p++) begin
      port_id[p] = -1;
      port_read_asked[p] = 1'b0;
      port_read_sent[p] = 1'b0;
    end
    for (int s = 0; s < 3; s++) record_valid_pipe[s] = '0;
    tr_append_valid = '0;
    tr_append_last = '0;
    tr_append_count = '0;
    tr_append_cell0 = '0;
    tr_append_cell1 = '0;
    tr_append_queue = '0;
    tr_append_length = '0;
    occ_start_valid = '0;
    occ_start_queue = '0;
    occ_commit_seq = '0;
    occ_commit_next = '0;
    dq_read_valid = '0;
    dq_read_addr = '0;
    decide_clear();
    adm_claim_valid = '0;
    adm_claim_port = '0;
    adm_claim_named = '0;
    adm_claim_beyond = '0;
    adm_claim_first = '0;
    adm_claim_seq = '0;
    run_stall = '0;
    fc_po_free_ready = 1'b1;

    bank_request = '0;
    bank_addr = '0;
    bank_write_data = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    bank_tests();

    // named walk with newer commits above it
    ids.delete();
    for (int i = 0; i < 6; i++) send(5, 1 + i % 3);
    settle(2000);
    step(1);
    claim_now(5, 2, 0, 2);
    expected = '{ids[3], ids[2]};
    check(expect_events(expected), "named claim expects the two newest below S");
    settle(2000);
    expected = '{ids[0], ids[1], ids[4], ids[5]};
    check(queue_is(5, expected), "named walk left the wrong packets");
    drain();

    // commit to a queue while its tail packet is being evicted
    ids.delete();
    send(6, 2);
    send(6, 40);
    settle(2000);
    step(1);
    claim_now(6, 1, 0, 0);
    stall_rate = 100;
    step(1);
    for (int i = 0; i < 400 && walk_state_of(6) < 4; i++) step(1);
    send(6, 3);
    for (int i = 0; i < 400 && commit_order.size() != 0; i++) step(1);
    check(commit_order.size() == 0, "commit held behind the eviction walk");
    check(walk_state_of(6) >= 0, "walk finished before the commit, the meeting was not exercised");
    stall_rate = 0;
    settle(2000);
    expected = '{ids[0], ids[2]};
    check(queue_is(6, expected), "commit during the tail eviction lost its place");
    drain();

    // commit lands in the cycle the unlink applies, at several offsets
    for (int offset = 0; offset < 6; offset++) begin
      ids.delete();
      send(7, 1);
      send(7, 1);
      settle(2000);
      step(1);
      claim_now(7, 1, 0, 0);
      step(offset);
      send(7, 1 + offset % 2);
      settle(2000);
      expected = '{ids[0], ids[2]};
      check(queue_is(7, expected), $sformatf("offset %0d: splice beside unlink", offset));
      drain();
    end

    // k = 0 walk skips the packets at and above S, then a straddler
    ids.delete();
    for (int i = 0; i < 6; i++) send(17, 2 + i);
    settle(2000);
    step(1);
    claim_now(17, 0, cells_of(ids[2]) + 1, 3);
    expected = '{ids[2], ids[1]};
    check(expect_events(expected), "search claim expects the newest below S and a straddler");
    check(event_surplus[event_surplus.size()-1] == cells_of(ids[1]) - 1, "straddler surplus");
    settle(2000);
    expected = '{ids[0], ids[3], ids[4], ids[5]};
    check(queue_is(17, expected), "search walk left the wrong packets");
    drain();

    // named packets, then beyond cells with a straddler
    ids.delete();
    for (int i = 0; i < 5; i++) send(26, 3);
    settle(2000);
    step(1);
    claim_now(26, 2, 5, 0);
    expected = '{ids[4], ids[3], ids[2], ids[1]};
    check(expect_events(expected), "named plus beyond claim");
    settle(2000);
    expected = '{ids[0]};
    check(queue_is(26, expected), "beyond walk left the wrong packets");
    drain();

    // a claim whose packets are not yet spliced waits for them
    ids.delete();
    for (int i = 0; i < 3; i++) send(35, 4);
    for (int i = 0; i < 400 && pipe_todo[0].size() != 0; i++) step(1);
    check(commit_order.size() != 0, "every packet spliced before the claim, nothing waited");
    claim_now(35, 1, 0, 0);
    settle(2000);
    expected = '{ids[0], ids[1]};
    check(queue_is(35, expected), "claim on a packet committed but not spliced");
    drain();

    // a search settles in the cycle of a splice on its queue, with S at or
    // one below the commits sent, at several claim offsets
    begin
      int meetings;
      meetings = settle_splices;
      for (int back = 0; back < 2; back++) begin
        for (int offset = 0; offset < 8; offset++) begin
          ids.delete();
          for (int i = 0; i < 3; i++) send(30, 1);
          for (int i = 0; i < 400 && pipe_todo[0].size() != 0; i++) step(1);
          step(offset);
          claim_now(30, 0, 1, back);
          if (back == 0) send(30, 1);
          settle(2000);
          expected = (back == 0) ? '{ids[0], ids[1], ids[3]} : '{ids[0], ids[2]};
          check(queue_is(30, expected), $sformatf("back %0d, offset %0d: search beside a splice",
                                                   back, offset));
          drain();
        end
      end
      check(settle_splices > meetings, "no search settled beside a splice of its queue");
      $display("searches settled beside a splice: %0d", settle_splices - meetings);
    end

    // a walk meets the start of its queue's head in one cycle
    for (int shape = 0; shape < 3; shape++) begin
      ids.delete();
      for (int i = 0; i <= shape + 1; i++) send(44, 1 + i);
      settle(2000);
      step(1);
      start_rate = 0;
      occ_start_valid = '0;
      check(lm_head_valid[44], "head not offered before the meeting");
      start_head(44);
      claim_now(44, shape + 1, 0, 0);
      settle(2000);
      step(4);
      check(queue_order[44].size() == 0, $sformatf("shape %0d: start and claim left packets", shape
            ));
      check(!dut.u_queues.present_reg[44], $sformatf("shape %0d: queue not empty", shape));
      drain();
    end

    // splice rate for one-cell packets from four pipes
    begin
      longint begin_cycle;
      int spliced_before;
      beat_rate = 100;
      for (int pipe = 0; pipe < 4; pipe++) begin
        for (int i = 0; i < 16; i++) void'(new_packet(pipe, queue_set[(pipe*3+i)%10], 1));
      end
      spliced_before = committed;
      begin_cycle = cycle;
      settle(2000);
      $display("64 one-cell packets from four pipes spliced in %0d cycles", cycle - begin_cycle);
      check(committed - spliced_before == 64, "burst of one-cell packets spliced");
      check(cycle - begin_cycle <= 40, $sformatf(
            "64 one-cell packets took %0d cycles, more than 40 at four a cycle", cycle - begin_cycle));
      beat_rate = 80;
      drain();
    end

    // Four slots with old tails on record bank 5 (cells 16n + 5), and queues
    // 0 and 1 refilled from two pipes with one-cell packets on that bank, so
    // the refills of slots 0 and 1 keep meeting slots 2 and 3 on it.
    begin
      automatic int deferred = 0;
      automatic int meetings = tail_meetings;
      automatic int tails[4] = '{5, 21, 37, 53};
      automatic int queues[4] = '{0, 1, 2, 9};
      automatic int refills[12] = '{69, 85, 101, 117, 133, 149, 165, 181, 197, 213, 229, 245};
      automatic int placed[4][$];
      for (int i = 0; i < 100 && free_count != NUM_CELLS; i++) step(1);
      check(free_count == NUM_CELLS, "cells still out before the bank 5 case");
      // a queue of one packet keeps its tail record in the head registers
      for (int i = 0; i < 4; i++) begin
        p0 = new_packet_at(i, queues[i], 8 + i);
        check(p0 >= 0, "head cell taken");
        placed[i].push_back(p0);
        p0 = new_packet_at(i, queues[i], tails[i]);
        check(p0 >= 0, "tail cell taken");
        placed[i].push_back(p0);
      end
      settle(2000);
      beat_rate = 100;
      p0 = new_packet_at(2, queues[2], 0);
      check(p0 >= 0, "cell 0 taken");
      placed[2].push_back(p0);
      p0 = new_packet_at(3, queues[3], 4);
      check(p0 >= 0, "cell 4 taken");
      placed[3].push_back(p0);
      for (int i = 0; i < 12; i++) begin
        p0 = new_packet_at(i % 2, queues[i%2], refills[i]);
        check(p0 >= 0, "refill cell taken");
        placed[i%2].push_back(p0);
      end
      for (int i = 0; i < 200 && (commit_order.size() != 0 ||
                                  pipe_todo[0].size() + pipe_todo[1].size() != 0); i++) begin
        step(1);
        deferred += $countones(dut.u_queues.splice_defer);
      end
      settle(2000);
      meetings = tail_meetings - meetings;
      $display("bank 5 refills: %0d cycles with old tails of two queues on one bank, %0d %s",
               meetings, deferred, "slot cycles held back");
      check(meetings >= 3, "the old tails never met on bank 5, the case is void");
      for (int i = 0; i < 4; i++) begin
        check(queue_is(queues[i], placed[i]), $sformatf("bank 5 refills: queue %0d out of order",
                                                        queues[i]));
        check_links(queues[i], "bank 5 refills: ");
      end
      beat_rate = 80;
      drain();
    end

    // chains of two to four packets of one queue in one cycle, on a queue
    // that is empty, holds one packet or holds three
    beat_rate = 100;
    begin
      int shape_reached[4][5];
      for (int members = 2; members <= 4; members++) begin
        for (int held = 0; held <= 3; held++) begin
          int reached;
          if (held == 2) continue;
          ids.delete();
          for (int i = 0; i < held; i++) send(12, 1 + i % 3);
          settle(2000);
          step(1);
          reached = (held == 0) ? chain_empty[members] :
              (held == 1) ? chain_one[members] : chain_longer[members];
          send_chain(12, members);
          settle(2000);
          reached = ((held == 0) ? chain_empty[members] :
                     (held == 1) ? chain_one[members] : chain_longer[members]) - reached;
          shape_reached[held][members] = reached;
          check(reached == 1, $sformatf(
                "chain of %0d on a queue of %0d: %0d cycles with the chain, the case is void",
                members, held, reached));
          check(queue_is(12, ids), $sformatf(
                "chain of %0d on a queue of %0d: list", members, held));
          check_links(12, $sformatf("chain of %0d on a queue of %0d: ", members, held));
          drain();
        end
      end
      for (int held = 0; held <= 3; held++) begin
        if (held == 2) continue;
        $display("chains of two, three and four on a queue of %0d: %0d %0d %0d", held,
                 shape_reached[held][2], shape_reached[held][3], shape_reached[held][4]);
      end
    end

    // a chain lands in the cycle a walk unlinks on its queue, with the tail
    // or the packet below it evicted, at several offsets
    for (int members = 2; members <= 4; members++) begin
      int reached;
      reached = chain_unlink[members];
      for (int back = 0; back < 2; back++) begin
        for (int offset = 0; offset < 10; offset++) begin
          ids.delete();
          for (int i = 0; i < 3; i++) send(13, 1 + i % 2);
          settle(2000);
          step(1);
          claim_now(13, 1, 0, back);
          step(offset);
          send_chain(13, members);
          settle(2000);
          expected = ids;
          expected.delete(2 - back);
          check(queue_is(13, expected), $sformatf(
                "chain of %0d beside an unlink, back %0d, offset %0d", members, back, offset));
          check_links(13, $sformatf("chain of %0d beside an unlink, back %0d, offset %0d: ",
                                    members, back, offset));
          drain();
        end
      end
      reached = chain_unlink[members] - reached;
      $display("chains of %0d in the cycle of an unlink on their queue: %0d", members, reached);
      check(reached > 0, $sformatf("no chain of %0d met an unlink on its queue, the case is void",
                                   members));
    end

    // a chain lands on a queue whose tail is under eviction, so the lead
    // leaves the old tail's record alone and the walk takes the lead as
    // successor, on a queue of two and on a queue of one, whose tail is its head
    for (int held = 2; held >= 1; held--) begin
      int evicted_reached[5];
      for (int members = 2; members <= 4; members++) begin
        int reached;
        ids.delete();
        if (held == 2) send(6, 2);
        send(6, 40);
        settle(2000);
        step(1);
        reached = chain_tail_evicted[members];
        claim_now(6, 1, 0, 0);
        stall_rate = 100;
        step(1);
        for (int i = 0; i < 400 && walk_state_of(6) < 4; i++) step(1);
        send_chain(6, members);
        for (int i = 0; i < 400 && commit_order.size() + pipe_todo[0].size() != 0; i++) step(1);
        check(commit_order.size() == 0, "chain held behind the eviction walk");
        check(walk_state_of(6) >= 0,
              "walk finished before the chain, the meeting was not exercised");
        stall_rate = 0;
        settle(2000);
        reached = chain_tail_evicted[members] - reached;
        evicted_reached[members] = reached;
        check(reached == 1, $sformatf(
              "chain of %0d behind an evicted tail of %0d: %0d cycles as one chain, the case is void",
              members, held, reached));
        expected = ids;
        expected.delete(held - 1);
        check(queue_is(6, expected), $sformatf(
              "chain of %0d behind an evicted tail of %0d: list", members, held));
        check_links(6, $sformatf("chain of %0d behind an evicted tail of %0d: ", members, held));
        drain();
      end
      $display("chains of two, three and four behind an evicted tail, queue of %0d: %0d %0d %0d",
               held, evicted_reached[2], evicted_reached[3], evicted_reached[4]);
    end

    // a chain lands in the cycle its queue's head advances, on queues of one
    // to three packets, at several offsets
    for (int members = 2; members <= 4; members++) begin
      int reached;
      reached = chain_start[members];
      for (int held = 1; held <= 3; held++) begin
        for (int offset = 0; offset < 10; offset++) begin
          ids.delete();
          for (int i = 0; i < held; i++) send(14, 1 + i % 2);
          settle(2000);
          step(1);
          send_chain(14, members);
          step(offset);
          occ_start_valid = '0;
          check(can_start(14), "head not offered before the chain's start");
          start_head(14);
          settle(2000);
          step(1);
          for (int i = 0; i < 40 && dut.u_queues.pending_reg[14]; i++) step(1);
          expected = ids;
          expected.delete(0);
          check(queue_is(14, expected), $sformatf(
                "chain of %0d beside a start on a queue of %0d, offset %0d",
                members, held, offset));
          check_links(14, $sformatf("chain of %0d beside a start on a queue of %0d, offset %0d: ",
                                    members, held, offset));
          drain();
        end
      end
      reached = chain_start[members] - reached;
      $display("chains of %0d in the cycle of a head advance on their queue: %0d", members,
               reached);
      check(reached > 0, $sformatf(
            "no chain of %0d met a head advance on its queue, the case is void", members));
    end

    // A chain lands in the cycle in which a head advance empties its queue of
    // one packet, a walk evicts every packet of its queue, or a head advance
    // makes the tail of a queue of two the head. A walk takes a cycle more
    // when a packet's cells form two runs, so the offsets are swept again
    // while that cycle has not been met.
    begin
      int shape_reached[3][5];
      int first_offset[3][5];
      string shape_label[3];
      shape_label = '{"beside a start that empties a queue of one",
                      "beside a walk that evicts a queue of two",
                      "beside a start to the tail of a queue of two"};
      for (int shape = 0; shape < 3; shape++) begin
        for (int members = 2; members <= 4; members++) begin
          automatic int queue = 22 + shape;
          shape_reached[shape][members] = 0;
          first_offset[shape][members] = -1;
          for (int round = 0; round < 4 && shape_reached[shape][members] == 0; round++) begin
            for (int offset = 0; offset < 12; offset++) begin
              int reached;
              string label;
              label = $sformatf("chain of %0d %s, offset %0d", members, shape_label[shape], offset);
              reached = emptied_count(shape, members);
              ids.delete();
              for (int i = 0; i < ((shape == 0) ? 1 : 2); i++) send(queue, 1 + i % 2);
              settle(2000);
              step(1);
              if (shape == 1) begin
                claim_now(queue, 2, 0, 0);
                step(offset);
                send_chain(queue, members);
              end else begin
                send_chain(queue, members);
                step(offset);
                occ_start_valid = '0;
                check(can_start(queue), $sformatf("%s: head not offered", label));
                start_head(queue);
              end
              settle(2000);
              step(1);
              for (int i = 0; i < 40 && dut.u_queues.pending_reg[queue]; i++) step(1);
              reached = emptied_count(shape, members) - reached;
              shape_reached[shape][members] += reached;
              if (reached != 0 && first_offset[shape][members] < 0) begin
                first_offset[shape][members] = offset;
              end
              expected = ids;
              repeat ((shape == 1) ? 2 : 1) expected.delete(0);
              check(queue_is(queue, expected), $sformatf("%s: list", label));
              check_links(queue, $sformatf("%s: ", label));
              drain();
            end
          end
          check(shape_reached[shape][members] > 0, $sformatf(
                "no chain of %0d landed %s, the case is void", members, shape_label[shape]));
        end
        $display("chains of two, three and four %s: %0d %0d %0d, first at offsets %0d %0d %0d",
                 shape_label[shape], shape_reached[shape][2], shape_reached[shape][3],
                 shape_reached[shape][4], first_offset[shape][2], first_offset[shape][3],
                 first_offset[shape][4]);
      end
    end

    // A chain of three on queue 16 behind an older packet of queue 15. The
    // middle member writes the lead's record (cell 18) on bank 2, where
    // queue 15's old tail (cell 2) is written, so the lead goes alone and the
    // rest waits a cycle. On a queue of two the lead itself writes bank 4.
    begin
      int cut_reached;
      cut_reached = 0;
      for (int held = 1; held <= 2; held++) begin
        int reached;
        int other[$];
        cells_home();
        ids.delete();
        other.delete();
        other.push_back(new_packet_at(0, 15, 1));
        other.push_back(new_packet_at(0, 15, 2));
        for (int i = 0; i < held; i++) ids.push_back(new_packet_at(0, 16, 3 + i));
        settle(2000);
        step(1);
        reached = chain_cut[1];
        other.push_back(new_packet_at(0, 15, 7));
        ids.push_back(new_packet_at(1, 16, 18));
        ids.push_back(new_packet_at(2, 16, 5));
        ids.push_back(new_packet_at(3, 16, 6));
        foreach (other[i]) check(other[i] >= 0, "cell of the cut chain case taken");
        foreach (ids[i]) check(ids[i] >= 0, "cell of the cut chain case taken");
        settle(2000);
        reached = chain_cut[1] - reached;
        cut_reached += reached;
        check(reached == 1, $sformatf(
              "chain of three on a queue of %0d: %0d cycles cut after its lead, the case is void",
              held, reached));
        check(queue_is(15, other) && queue_is(16, ids), $sformatf(
              "cut chain on a queue of %0d: lists", held));
        check_links(15, "cut chain, other queue: ");
        check_links(16, $sformatf("cut chain on a queue of %0d: ", held));
        drain();
      end
      $display("chains of three cut after their lead by an older slot of another queue: %0d",
               cut_reached);
    end
    beat_rate = 80;

    // two addresses a cycle per pipe: two-address beats back to back into every
    // builder, on cells in chunk order as after the sweep and on scattered cells
    for (int mode = 0; mode <= 1; mode++) begin
      longint begin_cycle;
      longint last_cycle;
      int cells_sent;
      beat_rate  = 100;
      pair_rate  = 100;
      alloc_mode = mode;
      for (int pipe = 0; pipe < 4; pipe++) begin
        for (int i = 0; i < 3; i++) void'(new_packet(pipe, queue_set[(pipe * 3 + i) % 10], 18));
      end
      cells_sent  = 0;
      begin_cycle = cycle;
      last_cycle  = cycle;
      while (cycle - begin_cycle < 2000 &&
             pipe_todo[0].size() + pipe_todo[1].size() + pipe_todo[2].size() + pipe_todo[3].size() != 0) begin
        step(1);
        for (int pipe = 0; pipe < 4; pipe++) begin
          if (tr_append_valid[pipe]) cells_sent += tr_append_count[pipe*2+:2];
        end
        last_cycle = cycle;
      end
      $display("%0s cells: %0d addresses in %0d cycles, %0.3f a cycle per pipe",
               (mode == 0) ? "chunk-order" : "scattered", cells_sent, last_cycle - begin_cycle,
               real'(cells_sent) / (4.0 * real'(last_cycle - begin_cycle)));
      if (mode == 0) begin
        check(real'(cells_sent) >= 1.9 * 4.0 * real'(last_cycle - begin_cycle), $sformatf(
              "chunk-order cells took %0d cycles for %0d addresses, below 1.9 a cycle per pipe",
              last_cycle - begin_cycle, cells_sent));
      end
      settle(2000);
      beat_rate  = 80;
      pair_rate  = 50;
      alloc_mode = -1;
      drain();
    end

    // walk rate without stalls: sixteen named packets of one and of four cells
    for (int size = 1; size <= 4; size += 3) begin
      longint begin_cycle;
      ids.delete();
      for (int i = 0; i < 17; i++) send(53, size);
      settle(4000);
      free_rate = 100;
      step(1);
      claim_now(53, 16, 0, 0);
      while (walk_state_of(53) <= 1) step(1);
      begin_cycle = cycle;
      while (walk_state_of(53) >= 0) step(1);
      $display("walk of 16 named %0d-cell packets: %0d cycles", size, cycle - begin_cycle);
      settle(2000);
      expected = '{ids[0]};
      check(queue_is(53, expected), "sixteen named packets evicted");
      free_rate = 80;
      drain();
    end

    // a claim waiting for a free lane leaves its queue's older head startable
    begin
      int older;
      int walked[4];
      walked = '{53, 44, 35, 26};
      ids.delete();
      for (int lane = 0; lane < 4; lane++) begin
        send(walked[lane], 1);
        send(walked[lane], 2);
      end
      send(21, 2);
      send(21, 3);
      settle(4000);
      older = ids[8];
      for (int lane = 0; lane < 4; lane++) begin
        step(1);
        claim_now(walked[lane], 1, 0, 0);
      end
      stall_rate = 100;
      step(1);
      claim_now(21, 1, 0, 0);
      for (int i = 0; i < 400 && walker_state != {4{4'd4}}; i++) step(1);
      step(4);
      check(walker_state == {4{4'd4}}, "four walks not held at their first run");
      check(walk_state_of(21) < 0 && !po_queue_busy[21], "the claim on queue 21 found a lane");
      check(lm_head_valid[21], "head not offered while its queue's claim waits");
      occ_start_valid = '0;
      start_head(21);
      check(port_id[2] == older, "the unclaimed older packet did not start");
      stall_rate = 0;
      settle(4000);
      expected = '{};
      check(queue_is(21, expected), "claimed packet left on queue 21");
      drain();
    end

    // four claims in one cycle walk four queues side by side
    begin
      int walked[4];
      int busy_widest;
      int events_at_once;
      walked = '{9, 17, 44, 63};
      busy_widest = 0;
      events_at_once = 0;
      ids.delete();
      for (int lane = 0; lane < 4; lane++) begin
        for (int i = 0; i < 9; i++) send(walked[lane], 1 + (i + lane) % 2);
      end
      settle(4000);
      free_rate = 100;
      step(1);
      decide_clear();
      for (int lane = 0; lane < 4; lane++) begin
        void'(decide(walked[lane] / 8, walked[lane] % 8, 8, 0, 0, -1, 0, 0, 0));
      end
      record_valid_pipe[0] = decide_valid;
      record_port_pipe[0] = decide_port;
      record_named_pipe[0] = decide_named;
      record_beyond_pipe[0] = decide_beyond;
      record_first_pipe[0] = decide_first;
      record_seq_pipe[0] = decide_seq;
      for (int i = 0; i < 4000 && (claims_open != 0 || event_id.size() != 0); i++) begin
        step(1);
        if ($countones(walker_busy) > busy_widest) busy_widest = $countones(walker_busy);
        if ($countones(m_evict_valid) > events_at_once) events_at_once = $countones(m_evict_valid);
      end
      $display("four claims in one cycle: %0d walks at once, up to %0d events in a cycle",
               busy_widest, events_at_once);
      check(busy_widest == 4, $sformatf("four claims walked at most %0d at once", busy_widest));
      check(events_at_once >= 2, "the four walks never reported in one cycle");
      for (int lane = 0; lane < 4; lane++) begin
        check(queue_order[walked[lane]].size() == 1, $sformatf(
              "queue %0d kept %0d packets", walked[lane], queue_order[walked[lane]].size()));
      end
      free_rate = 80;
      drain();
    end

    // eight starts at once: the heads advance side by side, the claimed queues then walk;
    // the unclaimed ones are offered again one cycle after their bank's last read
    begin
      int middle[8];
      int hidden;
      int bank_heads[int];
      int crowded;
      for (int port = 0; port < 8; port++) begin
        ids.delete();
        for (int i = 0; i < 3; i++) send(port * 8 + 2, 1);
        settle(2000);
        middle[port] = ids[1];
      end
      step(1);
      occ_start_valid = '0;
      for (int port = 0; port < 8; port++) begin
        check(lm_head_valid[port*8+2], "head not offered before the burst of starts");
        start_head(port * 8 + 2);
      end
      decide_clear();
      for (int port = 4; port < 8; port++) begin
        void'(decide(port, 2, 1, 0, 0, -1, 0, 0, 0));
      end
      record_valid_pipe[0] = decide_valid;
      record_port_pipe[0] = decide_port;
      record_named_pipe[0] = decide_named;
      record_beyond_pipe[0] = decide_beyond;
      record_first_pipe[0] = decide_first;
      record_seq_pipe[0] = decide_seq;
      step(1);
      crowded = 0;
      for (int port = 0; port < 8; port++) begin
        automatic int bank = record_bank_of(packet_cells[middle[port]][0]);
        bank_heads[bank] = bank_heads.exists(bank) ? bank_heads[bank] + 1 : 1;
        if (bank_heads[bank] > crowded) crowded = bank_heads[bank];
      end
      hidden = 0;
      while (hidden < 8 && (lm_head_valid & 64'h0404_0404) != 64'h0404_0404) begin
        step(1);
        hidden++;
      end
      check(hidden <= crowded + 1, $sformatf(
            "eight head advances took %0d cycles with up to %0d next records in one bank",
            hidden + 1,
            crowded));
      settle(2000);
      for (int port = 0; port < 8; port++) begin
        check(queue_order[port*8+2].size() == (port >= 4 ? 1 : 2), $sformatf(
              "queue %0d after the burst holds %0d packets",
              port * 8 + 2,
              queue_order[port*8+2].size()
              ));
        check(queue_order[port*8+2][0] == middle[port], $sformatf(
              "queue %0d lost its middle packet", port * 8 + 2));
      end
      drain();
    end

    // a started head's first cell comes back as the new tail of its queue
    // while the head advance still waits for its read, which is held off from
    // before the packets arrive so that it is not read ahead
    begin
      int reused;
      int late;
      ids.delete();
      force dut.u_queues.detach_request = '0;
      send(60, 1);
      send(60, 2);
      send(60, 2);
      settle(2000);
      step(1);
      reused = packet_cells[ids[0]][0];
      occ_start_valid = '0;
      start_head(60);
      for (int i = 0; i < 40 && !free_cell[reused]; i++) step(1);
      check(free_cell[reused], "the started head's cell did not come back");
      late = new_packet(0, 60, 1);
      free_cell[packet_cells[late][0]] = 1'b1;
      free_count++;
      packet_cells[late].delete();
      take_cell(late, reused);
      split_runs(late);
      for (int i = 0; i < 400 && commit_order.size() + pipe_todo[0].size() != 0; i++) step(1);
      check(dut.u_queues.tail_cell_reg[60] == reused && dut.u_queues.pending_reg[60],
            "the reused cell is not the tail of a queue with its head advance pending");
      step(4);
      release dut.u_queues.detach_request;
      step(4);
      expected = '{ids[1], ids[2], late};
      check(queue_is(60, expected), "head advance lost packets when the tail reused its cell");
      check(dut.u_queues.present_reg[60] && dut.u_queues.head_cell_reg[60] == packet_cells[ids[1]][0],
            "head advance emptied the queue or took the wrong head");
      drain();
    end

    // An old packet stays at the bottom of its queue while more than 32,768
    // newer packets commit above it and are evicted by name. A claim with only
    // beyond cells and three newer packets above its number must pass those
    // three and take the old one.
    begin
      int old;
      int newer[$];
      ids.delete();
      send(35, 1);
      settle(2000);
      old = ids[0];
      free_rate = 100;
      while (sent_count[35] <= 32768 + 16) begin
        ids.delete();
        for (int i = 0; i < 16; i++) void'(new_packet(i % 4, 35, 1));
        settle(4000);
        step(1);
        claim_now(35, 16, 0, 0);
        settle(4000);
      end
      expected = '{old};
      check(queue_is(35, expected), "the old packet left its queue while newer ones were evicted");
      ids.delete();
      for (int i = 0; i < 3; i++) send(35, 1);
      newer = ids;
      settle(2000);
      step(1);
      claim_now(35, 0, 1, 3);
      expected = '{old};
      check(expect_events(expected), "the claim beyond the window expects the old packet");
      for (int i = 0; i < 2; i++) send(35, 1);
      settle(4000);
      check(evict_seen[old] == 1, $sformatf(
            "the packet %0d commits below the claim was not evicted", sent_count[35] - 5));
      check(queue_order[35].size() == 5 && queue_order[35][0] == newer[0] &&
              queue_order[35][2] == newer[2], "the search took a newer packet or left the queue");
      free_rate = 80;
      drain();
    end

    // random traffic: appends, starts, claims of every shape, stalls
    new_rate   = 50;
    start_rate = 8;
    claim_rate = 10;
    stall_rate = 20;
    free_rate  = 70;
    random_phase = 1;
    step(30000);
    random_phase = 0;
    drain();
    new_rate   = 80;
    start_rate = 3;
    claim_rate = 25;
    stall_rate = 5;
    random_phase = 1;
    step(30000);
    random_phase = 0;
    drain();

    // Bursts of one-cell and two-cell packets to one of four queues, one on
    // each of four ports, so that the commits of one cycle often fall on one
    // queue and splice as a chain. Starts go to those queues alone.
    queue_set  = '{3, 11, 19, 27};
    short_packets = 1;
    burst_rate = 90;
    start_class = 3;
    new_rate   = 100;
    start_rate = 100;
    claim_rate = 20;
    stall_rate = 10;
    random_phase = 1;
    step(20000);
    random_phase = 0;
    short_packets = 0;
    burst_rate = 0;
    start_class = -1;
    drain();

    check(free_count + returning.size() == NUM_CELLS, $sformatf(
          "%0d cells lost", NUM_CELLS - free_count - returning.size()));
    check(evicted > 100 && beyond_evicted > 10 && straddlers > 5 && search_walks > 5, $sformatf(
          "too little eviction: %0d evicted, %0d beyond, %0d straddlers, %0d searches",
          evicted,
          beyond_evicted,
          straddlers,
          search_walks
          ));
    $display("committed %0d, started %0d, evicted %0d (%0d beyond, %0d straddlers, %0d searches)",
             committed, started, evicted, beyond_evicted, straddlers, search_walks);
    $display("walkers busy %0d lane cycles, %0.2f per evicted packet, %0d cycles held by a start",
             walk_cycles, real'(walk_cycles) / evicted, walk_waits);
    $display("lanes: %0d cycles with two or more walks, %0d with two or more events, at most %0d",
             walks_parallel, events_parallel, events_widest);
    $display("link ram: %0d cycles with two or more accesses, at most %0d in one cycle",
             link_parallel, link_widest);
    $display("unlinks: %0d cycles with two or more, at most %0d in one cycle", unlinks_parallel,
             unlinks_widest);
    check(unlinks_parallel > 100 && unlinks_widest >= 3, "unlinks never applied side by side");
    check(link_parallel > 1000 && link_widest >= 4, "link ram accesses never ran side by side");
    check(walk_waits > 0, "no walk waited for a head advance");
    check(walks_parallel > 1000 && walks_widest == 4, "walks never ran on all four lanes at once");
    $display("chains in random traffic: %0d of two, %0d of three, %0d of four packets",
             chain_random[2], chain_random[3], chain_random[4]);
    check(chain_random[4] > 0, "random traffic never spliced four packets of one queue in a cycle");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_link_mem failed");
    $finish;
  end

  initial begin
    #50_000_000;
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "tb_link_mem timed out");
  end

endmodule
