`include "sbm_defs.vh"

module sbm_link_mem_sva #(
    parameter int NUM_CELLS = 65536,
    parameter int CELL_W = $clog2(NUM_CELLS),
    parameter int REC_W = `SBM_SEQ_W + 4 * CELL_W + 2 * `SBM_RUN_COUNT_W + `SBM_LEN_W
) (
    input logic clk,
    input logic rst_n,

    input logic [         3:0] tr_append_valid,
    input logic [         7:0] tr_append_count,
    input logic [4*CELL_W-1:0] tr_append_cell0,
    input logic [4*CELL_W-1:0] tr_append_cell1,
    input logic [         3:0] tr_append_last,
    input logic [        23:0] tr_append_queue,
    input logic [        55:0] tr_append_length,

    input logic [          7:0] occ_start_valid,
    input logic [         47:0] occ_start_queue,
    input logic [         63:0] lm_head_valid,
    input logic [64*CELL_W-1:0] lm_head_first_cell,
    input logic [     64*7-1:0] lm_head_cells,

    input logic [         3:0] po_walk_valid,
    input logic [         3:0] lm_walk_ready,
    input logic [        23:0] po_walk_queue,
    input logic [        19:0] po_walk_named,
    input logic [        27:0] po_walk_beyond,
    input logic [4*CELL_W-1:0] po_walk_first,
    input logic [        63:0] po_walk_seq,
    input logic [         3:0] lm_walk_done,

    input logic [           3:0] lm_evict_run_valid,
    input logic [           3:0] po_evict_run_ready,
    input logic [4*CELL_W+7:0] lm_evict_run,
    input logic [           3:0] lm_evict_packet_valid,
    input logic [  4*CELL_W-1:0] lm_evict_packet_cell,
    input logic [          27:0] lm_evict_packet_cells,

    input logic [         3:0] splice,
    input logic [        23:0] splice_queue,
    input logic [        31:0] splice_ticket,
    input logic [4*CELL_W-1:0] splice_first_cell,

    input logic [        63:0] present,
    input logic [        63:0] pending,
    input logic [  CELL_W-1:0] head_cell   [64],
    input logic [64*REC_W-1:0] head_records,
    input logic [  CELL_W-1:0] tail_cell   [64],
    input logic [64*REC_W-1:0] tail_records,
    input logic [        15:0] splice_seq  [64],

    input logic [63:0] detach_apply,
    input logic [ 3:0] unlink,
    input logic [23:0] unlink_queue,

    input logic [        11:0] record_push,
    input logic [12*CELL_W-1:0] push_cell,
    input logic [ 12*REC_W-1:0] push_record,
    input logic [         3:0] unlink_request,
    input logic [         3:0] unlink_grant,
    input logic [         3:0] read_held,
    input logic [         3:0] walk_read,
    input logic [4*CELL_W-1:0] walk_read_addr,
    input logic [ 4*REC_W-1:0] walk_read_data,
    input logic [        63:0] detach_read,
    input logic [64*CELL_W-1:0] detach_read_addr,
    input logic [ 64*REC_W-1:0] detach_read_data
);

  localparam int CELLS = NUM_CELLS;
  localparam int QUEUES = 64;
  localparam int LANES = 4;
  localparam int FREE_W = CELL_W + 2;
  localparam int LEN_W = `SBM_LEN_W;
  localparam int SEQ_W = `SBM_SEQ_W;

  // packet record fields
  localparam int LENGTH_LSB = 0;
  localparam int NEXT_LSB = LEN_W + 2 * `SBM_RUN_COUNT_W + 2 * CELL_W;
  localparam int PREV_LSB = NEXT_LSB + CELL_W;
  localparam int SEQ_LSB = PREV_LSB + CELL_W;

  // ghost packet states
  localparam logic [2:0] PACKET_NONE = 3'd0;
  localparam logic [2:0] PACKET_SENT = 3'd1;
  localparam logic [2:0] PACKET_SPLICED = 3'd2;
  localparam logic [2:0] PACKET_STARTED = 3'd3;
  localparam logic [2:0] PACKET_EVICTED = 3'd4;

  function automatic logic [6:0] length_cells(input logic [LEN_W-1:0] length);
    return length[LEN_W-1:`SBM_CELL_SHIFT] + 7'(|length[`SBM_CELL_SHIFT-1:0]);
  endfunction

  // ghost commit numbers are wide enough never to wrap in a run
  localparam int GHOST_SEQ_W = 32;

  // ghost packets, under their first cell
  logic [            2:0] packet_state      [ CELLS];
  logic [            5:0] packet_queue      [ CELLS];
  logic [GHOST_SEQ_W-1:0] packet_seq        [ CELLS];
  logic [       6:0] packet_cells           [ CELLS];

  // cells: in use, owner, handed back by the current walk
  logic [ CELLS-1:0] cell_used;
  logic [CELL_W-1:0] cell_owner             [ CELLS];
  logic [ CELLS-1:0] cell_returned;

  // packets being appended
  logic [       3:0] pipe_sending;
  logic [CELL_W-1:0] pipe_first             [     4];

  // per queue: commits, splices and the number of the last walk
  logic [GHOST_SEQ_W-1:0] commit_count      [QUEUES];
  logic [GHOST_SEQ_W-1:0] splice_count      [QUEUES];
  logic [GHOST_SEQ_W-1:0] claim_seq_last    [QUEUES];

  // The claim's number is the commit count of its queue at the decision,
  // which is never above the count here and, because every packet committed
  // since is live, less than 2^16 below it.
  function automatic logic [GHOST_SEQ_W-1:0] claim_seq(input logic [5:0] queue,
                                                        input logic [SEQ_W-1:0] seq);
    return commit_count[queue] - GHOST_SEQ_W'(SEQ_W'(commit_count[queue][SEQ_W-1:0] - seq));
  endfunction

  // views for the properties, rebuilt after every change
  logic [CELL_W-1:0] expected_head          [QUEUES];
  logic [CELL_W-1:0] expected_tail          [QUEUES];
  logic [QUEUES-1:0] expected_any;
  logic [ LANES-1:0] walk_expected_valid;
  logic [CELL_W-1:0] walk_expected_cell     [ LANES];

  // per lane: the walk and the packet under eviction
  logic [ LANES-1:0] walk_open;
  logic [       5:0] walk_queue             [ LANES];
  logic [       4:0] named_left             [ LANES];
  logic [       6:0] beyond_left            [ LANES];
  logic [GHOST_SEQ_W-1:0] walk_seq          [ LANES];
  logic [ LANES-1:0] runs_open;
  logic [CELL_W-1:0] runs_owner             [ LANES];
  logic [       6:0] runs_cells             [ LANES];

  // logical contents of the record ram, as queued for writing
  logic [ REC_W-1:0] shadow_record          [ CELLS];
  logic [ CELLS-1:0] shadow_written;
  logic [QUEUES+LANES-1:0] read_check;
  logic [QUEUES+LANES-1:0] read_written;
  logic [     REC_W-1:0] read_expected[QUEUES+LANES];

  // results of the cycle's list walk and command check
  logic [QUEUES-1:0] links_bad;
  logic [ LANES-1:0] command_legal;

  // counts for the report
  int                walks = 0;
  int                evictions = 0;
  int                meet_splice_unlink = 0;
  int                meet_splice_detach = 0;
  int                meet_all = 0;
  int                unlinks_together = 0;
  int                splices_together = 0;
  int                chains_listed = 0;
  int                chains_empty = 0;
  int                walks_together = 0;
  int                evictions_together = 0;
  int                unlinks_held = 0;
  int                reads_held = 0;
  int                reads_together = 0;
  int                evictions_most = 0;

  // starts granted this cycle, by queue
  logic [QUEUES-1:0] granted;

  always_comb begin
    granted = '0;
    for (int port = 0; port < 8; port++) begin
      if (occ_start_valid[port]) granted[occ_start_queue[port*6+:6]] = 1'b1;
    end
  end

  // queues whose list is not settled: a start or a walk is under way
  logic [QUEUES-1:0] walking;

  always_comb begin
    walking = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (walk_open[lane]) walking[walk_queue[lane]] = 1'b1;
    end
  end

  wire  [QUEUES-1:0] settled = ~pending & ~walking;

  // This cycle's chains, by commit number: per slot the packets of its queue
  // spliced before it and its neighbours in the chain.
  logic [CELL_W-1:0] splice_cell            [     4];
  logic [       1:0] splice_rank            [     4];
  logic [       3:0] chain_has_prev;
  logic [       3:0] chain_has_next;
  logic [CELL_W-1:0] chain_prev             [     4];
  logic [CELL_W-1:0] chain_next             [     4];
  logic [       2:0] chain_count            [QUEUES];

  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) chain_count[queue] = '0;
    for (int slot = 0; slot < 4; slot++) begin
      splice_cell[slot] = splice_first_cell[slot*CELL_W+:CELL_W];
      if (splice[slot]) chain_count[splice_queue[slot*6+:6]]++;
    end
    for (int slot = 0; slot < 4; slot++) begin
      splice_rank[slot] = '0;
      chain_has_prev[slot] = 1'b0;
      chain_has_next[slot] = 1'b0;
      chain_prev[slot] = '0;
      chain_next[slot] = '0;
      for (int other = 0; other < 4; other++) begin
        if (other != slot && splice[slot] && splice[other] &&
            splice_queue[other*6+:6] == splice_queue[slot*6+:6]) begin
          if (packet_seq[splice_cell[other]] < packet_seq[splice_cell[slot]]) splice_rank[slot]++;
          if (packet_seq[splice_cell[other]] + 1 == packet_seq[splice_cell[slot]]) begin
            chain_has_prev[slot] = 1'b1;
            chain_prev[slot] = splice_cell[other];
          end
          if (packet_seq[splice_cell[slot]] + 1 == packet_seq[splice_cell[other]]) begin
            chain_has_next[slot] = 1'b1;
            chain_next[slot] = splice_cell[other];
          end
        end
      end
    end
  end

  // the chains of the cycle before and the registers and records they left
  logic              chain_check;
  logic [       3:0] chain_valid;
  logic [       5:0] chain_queue            [     4];
  logic [CELL_W-1:0] chain_cell             [     4];
  logic [GHOST_SEQ_W-1:0] chain_seq         [     4];
  logic [       3:0] chain_prev_valid;
  logic [CELL_W-1:0] chain_prev_cell        [     4];
  logic [       3:0] chain_next_valid;
  logic [CELL_W-1:0] chain_next_cell        [     4];
  logic [       3:0] chain_listed;
  logic [ SEQ_W-1:0] chain_seq_expected     [QUEUES];
  logic [       3:0] chain_tail_ok;
  logic [       3:0] chain_record_ok;

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      logic [5:0] queue;
      logic [REC_W-1:0] tail;
      logic [REC_W-1:0] record;
      logic in_head;
      queue = chain_queue[slot];
      tail = tail_records[queue*REC_W+:REC_W];
      in_head = (head_cell[queue] == chain_cell[slot]);
      record = in_head ? head_records[queue*REC_W+:REC_W] : shadow_record[chain_cell[slot]];
      chain_tail_ok[slot] = (tail_cell[queue] == chain_cell[slot]) &&
          (tail[SEQ_LSB+:SEQ_W] == chain_seq[slot][SEQ_W-1:0]) &&
          (!chain_prev_valid[slot] || tail[PREV_LSB+:CELL_W] == chain_prev_cell[slot]);
      // a lead on an empty queue keeps its record in the head registers
      chain_record_ok[slot] = (in_head ? (!chain_prev_valid[slot] && !chain_listed[slot]) :
          shadow_written[chain_cell[slot]]) &&
          (record[NEXT_LSB+:CELL_W] == chain_next_cell[slot]) &&
          (record[SEQ_LSB+:SEQ_W] == chain_seq[slot][SEQ_W-1:0]) &&
          (!chain_prev_valid[slot] || record[PREV_LSB+:CELL_W] == chain_prev_cell[slot]);
    end
  end

  // per lane: the evicted run and packet
  wire  [ LANES-1:0] run_take = lm_evict_run_valid & po_evict_run_ready;
  wire  [ LANES-1:0] walk_issue = po_walk_valid & lm_walk_ready;
  logic [CELL_W-1:0] run_first              [ LANES];
  logic [       1:0] run_extra              [ LANES];
  logic [CELL_W-1:0] run_owner              [ LANES];
  logic [ LANES-1:0] run_ok;
  logic [CELL_W-1:0] evict_cell             [ LANES];
  logic [       6:0] evict_cells            [ LANES];
  logic [       6:0] evict_cover            [ LANES];
  logic [ LANES-1:0] evict_named;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      run_first[lane] = lm_evict_run[lane*FREE_W+:CELL_W];
      run_extra[lane] = lm_evict_run[lane*FREE_W+CELL_W+:2];
      run_owner[lane] = runs_open[lane] ? runs_owner[lane] : cell_owner[run_first[lane]];
      run_ok[lane] = (packet_state[run_owner[lane]] == PACKET_SPLICED) &&
          (packet_queue[run_owner[lane]] == walk_queue[lane]) &&
          (packet_seq[run_owner[lane]] < walk_seq[lane]);
      for (int step = 0; step < 4; step++) begin
        logic [CELL_W-1:0] slot;
        slot = run_first[lane] + CELL_W'(step);
        if (step <= run_extra[lane]) begin
          run_ok[lane] = run_ok[lane] && cell_used[slot] && !cell_returned[slot] &&
              (cell_owner[slot] == run_owner[lane]);
        end
      end
      evict_cell[lane] = lm_evict_packet_cell[lane*CELL_W+:CELL_W];
      evict_cells[lane] = packet_cells[evict_cell[lane]];
      evict_cover[lane] = (evict_cells[lane] < beyond_left[lane]) ? evict_cells[lane] :
          beyond_left[lane];
      evict_named[lane] = (named_left[lane] != '0);
    end
  end

  // per queue: the listed packets and the committed ones, in commit order
  int unsigned listed[QUEUES][$];
  int unsigned committed[QUEUES][$];

  task automatic rebuild(input int queue);
    expected_any[queue]  <= (listed[queue].size() != 0);
    expected_head[queue] <= (listed[queue].size() != 0) ? CELL_W'(listed[queue][0]) : '0;
    expected_tail[queue] <= (listed[queue].size() != 0) ? CELL_W'(listed[queue][$]) : '0;
  endtask

  function automatic void drop(input int queue, input int unsigned slot);
    for (int index = 0; index < listed[queue].size(); index++) begin
      if (listed[queue][index] == slot) begin
        listed[queue].delete(index);
        break;
      end
    end
    for (int index = 0; index < committed[queue].size(); index++) begin
      if (committed[queue][index] == slot) begin
        committed[queue].delete(index);
        break;
      end
    end
  endfunction

  // ghost updates, in the order of the cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < CELLS; slot++) packet_state[slot] <= PACKET_NONE;
      cell_used <= '0;
      cell_returned <= '0;
      shadow_written <= '0;
      pipe_sending <= '0;
      for (int queue = 0; queue < QUEUES; queue++) begin
        commit_count[queue] <= '0;
        splice_count[queue] <= '0;
        claim_seq_last[queue] <= '0;
        listed[queue].delete();
        committed[queue].delete();
      end
      expected_any <= '0;
      walk_open <= '0;
      runs_open <= '0;
      read_check <= '0;
      walk_expected_valid <= '0;
      chain_check <= 1'b0;
      chain_valid <= '0;
    end else begin
      logic [GHOST_SEQ_W-1:0] commits[QUEUES];
      logic [QUEUES-1:0] touched;
      commits = commit_count;
      touched = '0;

      // appends, and commits in pipe order
      for (int pipe = 0; pipe < 4; pipe++) begin
        if (tr_append_valid[pipe]) begin
          logic [CELL_W-1:0] cell0;
          logic [CELL_W-1:0] first;
          logic [5:0] queue;
          cell0 = tr_append_cell0[pipe*CELL_W+:CELL_W];
          first = pipe_sending[pipe] ? pipe_first[pipe] : cell0;
          queue = tr_append_queue[pipe*6+:6];
          cell_used[cell0] <= 1'b1;
          cell_owner[cell0] <= first;
          cell_returned[cell0] <= 1'b0;
          if (tr_append_count[pipe*2+:2] == 2'd2) begin
            cell_used[tr_append_cell1[pipe*CELL_W+:CELL_W]] <= 1'b1;
            cell_owner[tr_append_cell1[pipe*CELL_W+:CELL_W]] <= first;
            cell_returned[tr_append_cell1[pipe*CELL_W+:CELL_W]] <= 1'b0;
          end
          pipe_first[pipe]   <= first;
          pipe_sending[pipe] <= !tr_append_last[pipe];
          if (tr_append_last[pipe]) begin
            packet_state[first] <= PACKET_SENT;
            packet_queue[first] <= queue;
            packet_seq[first] <= commits[queue];
            packet_cells[first] <= length_cells(tr_append_length[pipe*LEN_W+:LEN_W]);
            shadow_written[first] <= 1'b0;
            committed[queue].push_back(first);
            commits[queue] = commits[queue] + 1'b1;
          end
        end
      end
      commit_count <= commits;

      // what this cycle's chains must leave, seen from the queues before them
      chain_check <= 1'b1;
      for (int queue = 0; queue < QUEUES; queue++) begin
        chain_seq_expected[queue] <= splice_seq[queue] + SEQ_W'(chain_count[queue]);
      end
      for (int slot = 0; slot < 4; slot++) begin
        logic [5:0] queue;
        queue = splice_queue[slot*6+:6];
        chain_valid[slot] <= splice[slot];
        chain_queue[slot] <= queue;
        chain_cell[slot] <= splice_cell[slot];
        chain_seq[slot] <= packet_seq[splice_cell[slot]];
        chain_prev_valid[slot] <= chain_has_prev[slot];
        chain_prev_cell[slot] <= chain_prev[slot];
        chain_next_valid[slot] <= chain_has_next[slot];
        chain_next_cell[slot] <= chain_next[slot];
        chain_listed[slot] <= (listed[queue].size() != 0);
        if (splice[slot] && chain_has_next[slot] && !chain_has_prev[slot]) begin
          if (listed[queue].size() != 0) chains_listed++;
          else chains_empty++;
        end
      end

      // splices: the slots of one queue go in as a chain, oldest commit first
      for (int rank = 0; rank < 4; rank++) begin
        for (int slot = 0; slot < 4; slot++) begin
          if (splice[slot] && splice_rank[slot] == rank) begin
            logic [5:0] queue;
            queue = splice_queue[slot*6+:6];
            packet_state[splice_cell[slot]] <= PACKET_SPLICED;
            listed[queue].push_back(splice_cell[slot]);
            touched[queue] = 1'b1;
          end
        end
      end
      for (int queue = 0; queue < QUEUES; queue++) begin
        splice_count[queue] <= splice_count[queue] + chain_count[queue];
      end

      // starts
      for (int port = 0; port < 8; port++) begin
        if (occ_start_valid[port]) begin
          logic [5:0] queue;
          logic [CELL_W-1:0] head;
          queue = occ_start_queue[port*6+:6];
          head  = lm_head_first_cell[queue*CELL_W+:CELL_W];
          packet_state[head] <= PACKET_STARTED;
          for (int slot = 0; slot < CELLS; slot++) begin
            if (cell_used[slot] && cell_owner[slot] == head) cell_used[slot] <= 1'b0;
          end
          drop(queue, head);
          touched[queue] = 1'b1;
        end
      end

      // walks, lane by lane
      for (int lane = 0; lane < LANES; lane++) begin
        if (walk_issue[lane]) begin
          walk_open[lane] <= 1'b1;
          walk_queue[lane] <= po_walk_queue[lane*6+:6];
          named_left[lane] <= po_walk_named[lane*5+:5];
          beyond_left[lane] <= po_walk_beyond[lane*7+:7];
          walk_seq[lane] <= claim_seq(po_walk_queue[lane*6+:6], po_walk_seq[lane*SEQ_W+:SEQ_W]);
          claim_seq_last[po_walk_queue[lane*6+:6]] <= claim_seq(
              po_walk_queue[lane*6+:6], po_walk_seq[lane*SEQ_W+:SEQ_W]
          );
          walks++;
        end

        if (run_take[lane]) begin
          runs_open[lane]  <= 1'b1;
          runs_owner[lane] <= run_owner[lane];
          runs_cells[lane] <= (runs_open[lane] ? runs_cells[lane] : 7'd0) +
              7'(run_extra[lane]) + 7'd1;
          for (int step = 0; step < 4; step++) begin
            if (step <= run_extra[lane]) cell_returned[run_first[lane]+CELL_W'(step)] <= 1'b1;
          end
        end

        if (lm_evict_packet_valid[lane]) begin
          runs_open[lane] <= 1'b0;
          packet_state[evict_cell[lane]] <= PACKET_EVICTED;
          if (evict_named[lane]) named_left[lane] <= named_left[lane] - 1'b1;
          else beyond_left[lane] <= beyond_left[lane] - evict_cover[lane];
          for (int slot = 0; slot < CELLS; slot++) begin
            if (cell_used[slot] && cell_owner[slot] == evict_cell[lane]) cell_used[slot] <= 1'b0;
          end
          drop(walk_queue[lane], evict_cell[lane]);
          touched[walk_queue[lane]] = 1'b1;
          evictions++;
        end

        if (lm_walk_done[lane]) walk_open[lane] <= 1'b0;
      end

      // record writes as queued, in queue order
      for (int slot = 0; slot < 12; slot++) begin
        if (record_push[slot]) begin
          shadow_record[push_cell[slot*CELL_W+:CELL_W]]  <= push_record[slot*REC_W+:REC_W];
          shadow_written[push_cell[slot*CELL_W+:CELL_W]] <= 1'b1;
        end
      end
      // reads: the head advances by queue, then the walkers by lane
      for (int reader = 0; reader < QUEUES + LANES; reader++) begin
        logic [CELL_W-1:0] address;
        address = (reader >= QUEUES) ? walk_read_addr[(reader-QUEUES)*CELL_W+:CELL_W] :
            detach_read_addr[reader*CELL_W+:CELL_W];
        read_check[reader] <= (reader >= QUEUES) ? walk_read[reader-QUEUES] : detach_read[reader];
        read_written[reader] <= shadow_written[address];
        read_expected[reader] <= shadow_record[address];
      end

      for (int queue = 0; queue < QUEUES; queue++) begin
        if (touched[queue]) rebuild(queue);
      end

      // the next packet each open walk must evict
      for (int lane = 0; lane < LANES; lane++) begin
        logic [5:0] queue;
        logic [GHOST_SEQ_W-1:0] seq;
        logic open;
        open  = (walk_open[lane] && !lm_walk_done[lane]) || walk_issue[lane];
        queue = walk_issue[lane] ? po_walk_queue[lane*6+:6] : walk_queue[lane];
        seq   = walk_issue[lane] ? claim_seq(queue, po_walk_seq[lane*SEQ_W+:SEQ_W]) :
            walk_seq[lane];
        walk_expected_valid[lane] <= 1'b0;
        if (open) begin
          for (int index = listed[queue].size() - 1; index >= 0; index--) begin
            if (packet_seq[listed[queue][index]] < seq) begin
              walk_expected_valid[lane] <= 1'b1;
              walk_expected_cell[lane]  <= CELL_W'(listed[queue][index]);
              break;
            end
          end
        end
      end

      // counts
      for (int slot = 0; slot < 4; slot++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (splice[slot] && unlink[lane] && splice_queue[slot*6+:6] == unlink_queue[lane*6+:6])
            meet_splice_unlink++;
        end
        if (splice[slot] && detach_apply[splice_queue[slot*6+:6]]) meet_splice_detach++;
      end
      if ((|splice) && (|detach_apply) && (|unlink)) meet_all++;
      if ($countones(splice) > 1) splices_together++;
      if ($countones(unlink) > 1) unlinks_together++;
      if ($countones(walk_open) > 1) walks_together++;
      if ($countones(lm_evict_packet_valid) > 1) evictions_together++;
      if (unlink_request & ~unlink_grant) unlinks_held++;
      if (read_held) reads_held++;
      if ($countones(walk_read) > 1) reads_together++;
      if ($countones(lm_evict_packet_valid) > evictions_most)
        evictions_most = $countones(lm_evict_packet_valid);
    end
  end

  // the record of a listed packet: head and tail from registers, the rest
  // as written to the ram
  function automatic logic [REC_W-1:0] record_of(input int queue, input int unsigned slot);
    if (CELL_W'(slot) == head_cell[queue]) return head_records[queue*REC_W+:REC_W];
    if (CELL_W'(slot) == tail_cell[queue]) return tail_records[queue*REC_W+:REC_W];
    return shadow_record[slot];
  endfunction

  // mid-cycle: the lists of settled queues, and the legality of a command
  always @(negedge clk) begin
    links_bad = '0;
    if (rst_n) begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        if (settled[queue]) begin
          int count;
          count = listed[queue].size();
          for (int index = 0; index < count; index++) begin
            int unsigned slot;
            logic [REC_W-1:0] record;
            slot   = listed[queue][index];
            record = record_of(queue, slot);
            if (record[SEQ_LSB+:SEQ_W] != packet_seq[slot][SEQ_W-1:0]) links_bad[queue] = 1'b1;
            if (length_cells(record[LENGTH_LSB+:LEN_W]) != packet_cells[slot])
              links_bad[queue] = 1'b1;
            if (index > 0 && record[PREV_LSB+:CELL_W] != CELL_W'(listed[queue][index-1]))
              links_bad[queue] = 1'b1;
            if (index < count - 1 && record[NEXT_LSB+:CELL_W] != CELL_W'(listed[queue][index+1]))
              links_bad[queue] = 1'b1;
          end
        end
      end
    end

    // the k newest committed packets below S that are not started this cycle,
    // the newest of them first, then at most the cells below them
    for (int lane = 0; lane < LANES; lane++) begin
      command_legal[lane] = 1'b1;
      if (rst_n && po_walk_valid[lane]) begin
        int unsigned below[$];
        int cells_below;
        logic [5:0] queue;
        logic [4:0] named;
        logic [6:0] beyond;
        logic [GHOST_SEQ_W-1:0] seq;
        queue  = po_walk_queue[lane*6+:6];
        named  = po_walk_named[lane*5+:5];
        beyond = po_walk_beyond[lane*7+:7];
        seq    = claim_seq(queue, po_walk_seq[lane*SEQ_W+:SEQ_W]);
        below.delete();
        for (int index = 0; index < committed[queue].size(); index++) begin
          int unsigned slot;
          slot = committed[queue][index];
          if (packet_seq[slot] < seq &&
              !(granted[queue] && CELL_W'(slot) == lm_head_first_cell[queue*CELL_W+:CELL_W]))
            below.push_back(slot);
        end
        cells_below = 0;
        for (int index = 0; index + named < below.size(); index++) begin
          cells_below += packet_cells[below[index]];
        end
        if (named == '0 && beyond == '0) command_legal[lane] = 1'b0;
        // the commit count that S samples never falls
        if (seq < claim_seq_last[queue]) command_legal[lane] = 1'b0;
        if (named > below.size()) command_legal[lane] = 1'b0;
        else if (named != '0 && po_walk_first[lane*CELL_W+:CELL_W] != CELL_W'(below[$]))
          command_legal[lane] = 1'b0;
        if (beyond > cells_below) command_legal[lane] = 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // legal environment: per lane, and never two lanes on one queue
  for (genvar lane = 0; lane < LANES; lane++) begin : g_command
    m_command_legal :
    assume property (po_walk_valid[lane] |-> command_legal[lane]);

    m_command_held :
    assume property (po_walk_valid[lane] && !lm_walk_ready[lane] |=> po_walk_valid[lane] && $stable(
        {
          po_walk_queue[lane*6+:6],
          po_walk_named[lane*5+:5],
          po_walk_beyond[lane*7+:7],
          po_walk_first[lane*CELL_W+:CELL_W],
          po_walk_seq[lane*SEQ_W+:SEQ_W]
        }
    ));

    m_one_walk :
    assume property (po_walk_valid[lane] |-> !walk_open[lane]);

    m_queue_free :
    assume property (walk_issue[lane] |-> !walking[po_walk_queue[lane*6+:6]]);

    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      m_queue_apart :
      assume property (walk_issue[lane] && walk_issue[other] |->
          po_walk_queue[lane*6+:6] != po_walk_queue[other*6+:6]);
    end
  end

  for (genvar port = 0; port < 8; port++) begin : g_start
    m_start_on_head :
    assume property (occ_start_valid[port] |-> lm_head_valid[occ_start_queue[port*6+:6]]);

    // a start takes the oldest listed packet
    a_start_oldest :
    assert property (occ_start_valid[port] |-> expected_any[occ_start_queue[port*6+:6]] &&
        lm_head_first_cell[occ_start_queue[port*6+:6]*CELL_W+:CELL_W] ==
        expected_head[occ_start_queue[port*6+:6]]);
  end

  // Splices in commit order, each packet once. The packets of a queue spliced
  // together are its next ones in commit order, and the older ticket holds
  // the older packet.
  for (genvar slot = 0; slot < 4; slot++) begin : g_splice
    a_splice_sent :
    assert property (splice[slot] |->
        packet_state[splice_cell[slot]] == PACKET_SENT &&
        packet_queue[splice_cell[slot]] == splice_queue[slot*6+:6]);

    a_splice_order :
    assert property (splice[slot] |-> packet_seq[splice_cell[slot]] ==
        splice_count[splice_queue[slot*6+:6]] + splice_rank[slot]);

    for (genvar other = 0; other < 4; other++) begin : g_other
      if (other != slot) begin : g_pair
        wire [7:0] age = splice_ticket[other*8+:8] - splice_ticket[slot*8+:8];
        a_splice_ticket_order :
        assert property (splice[slot] && splice[other] &&
            splice_queue[other*6+:6] == splice_queue[slot*6+:6] |->
            age[7] == (packet_seq[splice_cell[other]] < packet_seq[splice_cell[slot]]));
      end
    end

    // the youngest packet of a chain is the tail, and every other one has its
    // record queued with the next packet (or in the head registers, as the
    // lead on an empty queue)
    a_chain_tail :
    assert property (chain_valid[slot] && !chain_next_valid[slot] |-> chain_tail_ok[slot]);

    a_chain_record :
    assert property (chain_valid[slot] && chain_next_valid[slot] |-> chain_record_ok[slot]);
  end

  // runs, events and the unlink belong to the open walk of their lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_run_in_walk :
    assert property (lm_evict_run_valid[lane] |-> walk_open[lane]);

    a_run_cells :
    assert property (run_take[lane] |-> run_ok[lane]);

    a_evict_in_walk :
    assert property (lm_evict_packet_valid[lane] |-> walk_open[lane]);

    a_evict_not_started :
    assert property (lm_evict_packet_valid[lane] |->
        packet_state[evict_cell[lane]] != PACKET_STARTED);

    a_evict_before_claim :
    assert property (lm_evict_packet_valid[lane] |-> packet_seq[evict_cell[lane]] < walk_seq[lane]);

    a_evict_newest :
    assert property (lm_evict_packet_valid[lane] |-> walk_expected_valid[lane] &&
        evict_cell[lane] == walk_expected_cell[lane]);

    a_evict_whole :
    assert property (lm_evict_packet_valid[lane] |->
        lm_evict_packet_cells[lane*7+:7] == evict_cells[lane] && runs_open[lane] &&
        runs_owner[lane] == evict_cell[lane] && runs_cells[lane] == evict_cells[lane]);

    a_evict_needed :
    assert property (lm_evict_packet_valid[lane] && !evict_named[lane] |-> beyond_left[lane] != '0);

    a_walk_complete :
    assert property (lm_walk_done[lane] |-> walk_open[lane] && named_left[lane] == '0 &&
        beyond_left[lane] == '0);

    a_unlink_walk_queue :
    assert property (lm_walk_done[lane] |-> unlink[lane] &&
        unlink_queue[lane*6+:6] == walk_queue[lane]);

    // unlinks apart from starts and head advance of their queues, and from each other
    a_unlink_no_start :
    assert property (unlink[lane] |-> !pending[unlink_queue[lane*6+:6]] &&
        !granted[unlink_queue[lane*6+:6]]);

    a_unlink_apart :
    assert property (unlink[lane] |-> !detach_apply[unlink_queue[lane*6+:6]]);

    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      a_unlink_queues_apart :
      assert property (unlink[lane] && unlink[other] |->
          unlink_queue[lane*6+:6] != unlink_queue[other*6+:6]);
    end
  end

  a_unlink_done :
  assert property (unlink == lm_walk_done);

  // record reads return what was written
  for (genvar lane = 0; lane < LANES; lane++) begin : g_read
    a_walk_read :
    assert property (read_check[QUEUES+lane] |-> read_written[QUEUES+lane] &&
        walk_read_data[lane*REC_W+:REC_W] == read_expected[QUEUES+lane]);
  end

  // settled queues: head and tail name the oldest and newest listed packets,
  // and every record links its neighbours
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    a_queue_ends :
    assert property (settled[queue] |-> present[queue] == expected_any[queue] &&
        (!expected_any[queue] || (head_cell[queue] == expected_head[queue] &&
        tail_cell[queue] == expected_tail[queue])));

    a_queue_seq :
    assert property (settled[queue] |-> splice_seq[queue] == splice_count[queue][SEQ_W-1:0]);

    // the splice count rises by the packets spliced
    a_chain_count :
    assert property (chain_check |-> splice_seq[queue] == chain_seq_expected[queue]);

    a_queue_links :
    assert property (!links_bad[queue]);

    a_detach_read :
    assert property (read_check[queue] |-> read_written[queue] &&
        detach_read_data[queue*REC_W+:REC_W] == read_expected[queue]);
  end

  // the testbench must have reached the meetings
  final begin
    $display(
        "link memory checker: %0d walks, %0d evictions, splice beside unlink %0d, %0s %0d, %0s %0d",
        walks, evictions, meet_splice_unlink, "splice beside head advance", meet_splice_detach,
        "all three", meet_all);
    $display("link memory checker: %0d cycles with two or more walks, %0d with two or more %0s",
             walks_together, evictions_together, "evictions");
    $display("link memory checker: %0d unlinks held behind another, %0d successor reads held",
             unlinks_held, reads_held);
    $display("link memory checker: %0d cycles with two or more unlinks", unlinks_together);
    $display("link memory checker: %0d cycles with two or more splices", splices_together);
    $display("link memory checker: %0d chains after a listed tail, %0d on an empty queue",
             chains_listed, chains_empty);
    $display("link memory checker: %0d cycles with two or more record reads of walkers",
             reads_together);
    $display("link memory checker: at most %0d evictions in one cycle", evictions_most);
    if (walks < 100 || evictions < 100 || meet_splice_unlink < 10 || meet_splice_detach < 10 ||
        meet_all < 1 || walks_together < 100 || evictions_together < 10 || unlinks_held < 10 ||
        reads_held < 10 || reads_together < 10 || unlinks_together < 10 || splices_together < 10 ||
        chains_listed < 10 || chains_empty < 1)
      $error("link memory checker: too few walks, evictions or meetings");
  end

endmodule

bind sbm_link_mem sbm_link_mem_sva #(
    .NUM_CELLS(NUM_CELLS),
    .CELL_W   (CELL_W),
    .REC_W    (REC_W)
) u_link_mem_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tr_append_valid      (tr_append_valid),
    .tr_append_count      (tr_append_count),
    .tr_append_cell0      (tr_append_cell0),
    .tr_append_cell1      (tr_append_cell1),
    .tr_append_last       (tr_append_last),
    .tr_append_queue      (tr_append_queue),
    .tr_append_length     (tr_append_length),
    .occ_start_valid      (occ_start_valid),
    .occ_start_queue      (occ_start_queue),
    .lm_head_valid        (lm_head_valid),
    .lm_head_first_cell   (lm_head_first_cell),
    .lm_head_cells        (lm_head_cells),
    .po_walk_valid        (po_walk_valid),
    .lm_walk_ready        (lm_walk_ready),
    .po_walk_queue        (po_walk_queue),
    .po_walk_named        (po_walk_named),
    .po_walk_beyond       (po_walk_beyond),
    .po_walk_first        (po_walk_first),
    .po_walk_seq          (po_walk_seq),
    .lm_walk_done         (lm_walk_done),
    .lm_evict_run_valid   (lm_evict_run_valid),
    .po_evict_run_ready   (po_evict_run_ready),
    .lm_evict_run         (lm_evict_run),
    .lm_evict_packet_valid(lm_evict_packet_valid),
    .lm_evict_packet_cell (lm_evict_packet_cell),
    .lm_evict_packet_cells(lm_evict_packet_cells),
    .splice               (splice),
    .splice_queue         (splice_queue),
    .splice_ticket        (splice_ticket),
    .splice_first_cell    (splice_first_cell),
    .present              (u_queues.present_reg),
    .pending              (u_queues.pending_reg),
    .head_cell            (u_queues.head_cell_reg),
    .head_records         (u_queues.head_record_reg),
    .tail_cell            (u_queues.tail_cell_reg),
    .tail_records         (u_queues.tail_record_reg),
    .splice_seq           (u_queues.splice_seq_reg),
    .detach_apply         (u_queues.detach_apply),
    .unlink               (u_queues.unlink),
    .unlink_queue         (u_queues.walk_queue),
    .record_push          (u_queues.push),
    .push_cell            (u_queues.push_cell),
    .push_record          (u_queues.push_record),
    .unlink_request       (walk_unlink_request),
    .unlink_grant         (walk_unlink_grant),
    .read_held            (read_held),
    .walk_read            (u_queues.walk_read_grant),
    .walk_read_addr       (u_queues.walk_read_addr),
    .walk_read_data       (u_queues.record_read_data),
    .detach_read          (u_queues.detach_grant),
    .detach_read_addr     (u_queues.detach_addr),
    .detach_read_data     (u_queues.detach_read_record)
);
