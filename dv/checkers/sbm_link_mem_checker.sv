`include "sbm_defs.vh"

module sbm_link_mem_checker #(
    parameter NUM_CELLS = 65536,
    parameter CELL_W    = $clog2(NUM_CELLS),
    parameter BANK_W    = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              3:0] lm_append_ready,
    input logic [              3:0] tr_append_valid,
    input logic [              3:0] tr_append_last,
    input logic [              7:0] dq_read_valid,
    input logic [     8*CELL_W-1:0] dq_read_addr,
    input logic [              7:0] lm_read_ready,
    input logic [              3:0] walk_busy,
    input logic [             23:0] walk_queue,
    input logic [              3:0] walk_record_request,
    input logic [              3:0] walk_record_grant,
    input logic [              3:0] walk_succ_read,
    input logic [              3:0] walk_succ_loaded,
    input logic [              3:0] walk_unlink_request,
    input logic [              3:0] unlink_offer,
    input logic [              3:0] walk_unlink_grant,
    input logic [              3:0] walk_pred_valid,
    input logic [              3:0] walk_succ_valid,
    input logic [     4*CELL_W-1:0] walk_pred_cell,
    input logic [              3:0] lm_walk_done,
    input logic [              3:0] po_walk_valid,
    input logic [              3:0] lm_walk_ready,
    input logic [             23:0] po_walk_queue,
    input logic [              3:0] lm_evict_run_valid,
    input logic [              3:0] po_evict_run_ready,
    input logic [ 4*(CELL_W+2)-1:0] lm_evict_run,
    input logic [              3:0] beat_valid,
    input logic [              3:0] beat_pop,
    input logic [              7:0] build_write_valid,
    input logic [              7:0] build_write_grant,
    input logic [     8*CELL_W-1:0] build_write_addr,
    input logic [              3:0] done_valid,
    input logic [              3:0] done_take,
    input logic [             31:0] done_ticket,
    input logic [              3:0] commit_busy,
    input logic [              3:0] slot_take,
    input logic [              3:0] splice,
    input logic [             23:0] splice_queue,
    input logic [             31:0] splice_ticket,
    input logic [             15:0] slot_older_reg,
    input logic                     record_room
);

  localparam int LANES = 4;
  localparam int FREE_W = CELL_W + 2;

  default clocking cb @(posedge clk);
  endclocking
  // After a reset of one cycle rst_n is high again at the next edge, so disable iff alone lets
  // an attempt at the reset edge check the state that the reset left. Properties that look
  // across an edge also take rst_n as sampled, and waits end at a reset edge.
  default disable iff (!rst_n);

  wire [LANES-1:0] walk_issue = po_walk_valid & lm_walk_ready;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // runs and the unlink come from a walk in progress
    a_runs_in_walk :
    assert property (lm_evict_run_valid[lane] |-> walk_busy[lane]);
    a_done_in_walk :
    assert property (lm_walk_done[lane] |-> walk_busy[lane]);

    // requests hold until taken
    a_walk_held :
    assert property (rst_n && po_walk_valid[lane] && !lm_walk_ready[lane] |=> po_walk_valid[lane] &&
        $stable(
        po_walk_queue[lane*6+:6]
    ));
    a_run_held :
    assert property (rst_n && lm_evict_run_valid[lane] && !po_evict_run_ready[lane] |=>
        lm_evict_run_valid[lane] && $stable(lm_evict_run[lane*FREE_W+:FREE_W]));

    // a successor read is followed by its unlink
    a_loaded_unlinks :
    assert property (walk_succ_loaded[lane] |-> lm_walk_done[lane]);

    // no two lanes on one queue, from the command to the unlink
    for (genvar other = 0; other < LANES; other++) begin : g_other
      if (other != lane) begin : g_pair
        a_command_queue_free :
        assert property (walk_issue[lane] |-> !(walk_busy[other] &&
            walk_queue[other*6+:6] == po_walk_queue[lane*6+:6]) && !(walk_issue[other] &&
            po_walk_queue[other*6+:6] == po_walk_queue[lane*6+:6]));
        a_queue_one_lane :
        assert property (walk_busy[lane] && walk_busy[other] |->
            walk_queue[lane*6+:6] != walk_queue[other*6+:6]);
      end
    end
  end

  // one successor read only in a cycle without an unlink, and its unlink alone
  wire [LANES-1:0] succ_granted = walk_record_grant & walk_succ_read;

  a_loaded_unlink_alone :
  assert property (|walk_succ_loaded |-> lm_walk_done == walk_succ_loaded);
  a_record_granted :
  assert property ((walk_record_grant & ~walk_record_request) == '0);
  a_one_succ_read :
  assert property ($onehot0(succ_granted));
  a_succ_read_alone :
  assert property (|succ_granted |-> !(|lm_walk_done));

  // Successor reads and register unlinks alternate, and the reads rotate, so
  // a pending read goes no later than the eighth of these (three other reads,
  // each after at most one unlink, then an unlink and its own).
  localparam int SUCC_TURNS = 2 * LANES;
  // four read and unlink pairs of R + 6 + 3 cycles each
  localparam int UNLINK_BOUND = LANES * (2 * LANES * 7 + 6 + 3);

  wire [LANES-1:0] succ_pending = walk_record_request & walk_succ_read;
  wire register_unlink = |(lm_walk_done & ~walk_succ_loaded);
  int succ_turns[LANES];

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n || !succ_pending[lane] || succ_granted[lane]) succ_turns[lane] <= 0;
      else succ_turns[lane] <= succ_turns[lane] + int'(|succ_granted) + int'(register_unlink);
    end
  end

  // A register unlink yields only to an offered walker ahead of it, and the
  // first walker leads next, so it is granted within four offered cycles.
  int unlink_yields[LANES];

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n || !walk_unlink_request[lane] || walk_unlink_grant[lane]) unlink_yields[lane] <= 0;
      else unlink_yields[lane] <= unlink_yields[lane] + int'(unlink_offer[lane]);
    end
  end

  // a register unlink is held back only by another on its queue or its record bank
  wire [LANES-1:0] pred_write = walk_pred_valid & walk_succ_valid;
  logic [LANES-1:0] unlink_blocked;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unlink_blocked[lane] = 1'b0;
      for (int other = 0; other < LANES; other++) begin
        if (other != lane && unlink_offer[other] &&
            (walk_queue[other*6+:6] == walk_queue[lane*6+:6] ||
            (pred_write[lane] && pred_write[other] &&
            walk_pred_cell[other*CELL_W+`SBM_RECORD_BANK_LSB+:BANK_W] ==
            walk_pred_cell[lane*CELL_W+`SBM_RECORD_BANK_LSB+:BANK_W])))
          unlink_blocked[lane] = 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_succ
    a_unlink_held_for_cause :
    assert property (unlink_offer[lane] && !walk_unlink_grant[lane] |-> unlink_blocked[lane]);
    a_unlink_yields :
    assert property (unlink_offer[lane] |-> unlink_yields[lane] < LANES - 1 ||
        walk_unlink_grant[lane]);
    a_succ_turns :
    assert property (succ_pending[lane] |-> succ_turns[lane] < SUCC_TURNS);
    a_succ_unlink_bound :
    assert property (walk_succ_read[lane] |-> ##[0:UNLINK_BOUND] (lm_walk_done[lane] || !rst_n));
    a_register_unlink_bound :
    assert property (walk_unlink_request[lane] |-> ##[0:UNLINK_BOUND] (lm_walk_done[lane] || !rst_n));
  end

  for (genvar port = 0; port < 8; port++) begin : g_port
    a_read_held :
    assert property (rst_n && dq_read_valid[port] && !lm_read_ready[port] |=> dq_read_valid[port] &&
        $stable(
        dq_read_addr[port*CELL_W+:CELL_W]
    ));
    // a bank serves its sixteen clients in rotating order
    a_read_granted :
    assert property (dq_read_valid[port] |-> ##[0:15] (lm_read_ready[port] || !rst_n));
  end

  // Packets are spliced within the splice bound of their last beats. A splice
  // is counted against the oldest last beat not yet matched, which is no later
  // than its own.
  longint cycle = 0;
  longint ticket_cycle[$];
  longint splice_longest = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      ticket_cycle.delete();
    end else begin
      for (int slot = 0; slot < 4; slot++) begin
        if (splice[slot]) begin
          a_splice_ticket : assert (ticket_cycle.size() != 0);
          if (ticket_cycle.size() != 0) begin
            longint waited;
            waited = cycle - ticket_cycle.pop_front();
            a_splice_bound : assert (waited <= `SBM_START_SPLICE_BOUND);
            if (waited > splice_longest) splice_longest = waited;
          end
        end
      end
      for (int pipe = 0; pipe < 4; pipe++) begin
        if (tr_append_valid[pipe] && tr_append_last[pipe]) ticket_cycle.push_back(cycle);
      end
    end
  end

  final $display("link memory: longest splice %0d cycles after the last beat", splice_longest);

  // append fifo never overflows
  for (genvar pipe = 0; pipe < 4; pipe++) begin : g_pipe
    a_append_room :
    assert property (tr_append_valid[pipe] |-> lm_append_ready[pipe]);

    // a builder takes a whole beat a cycle while its ports and finished slot are free
    a_beat_taken :
    assert property (beat_valid[pipe] && !(|build_write_valid[2*pipe+:2]) && !done_valid[pipe]
        |-> beat_pop[pipe]);
    a_pop_valid :
    assert property (beat_pop[pipe] |-> beat_valid[pipe]);

    // run writes hold until granted
    for (genvar port = 0; port < 2; port++) begin : g_port
      a_write_held :
      assert property (rst_n && build_write_valid[2*pipe+port] &&
          !build_write_grant[2*pipe+port] |=> build_write_valid[2*pipe+port] &&
          $stable(build_write_addr[(2*pipe+port)*CELL_W+:CELL_W]));
      a_write_granted :
      assert property (build_write_grant[2*pipe+port] |-> build_write_valid[2*pipe+port]);
    end

    // a finished packet holds until taken, and is taken with no write left
    a_done_held :
    assert property (rst_n && done_valid[pipe] && !done_take[pipe] |=> done_valid[pipe] &&
        $stable(done_ticket[pipe*8+:8]));
    a_take_done :
    assert property (done_take[pipe] |-> done_valid[pipe] && !(|build_write_valid[2*pipe+:2]));
  end

  // packets are spliced from busy slots, and a slot is refilled only when free
  wire [3:0] slot_held = commit_busy & ~splice;

  a_splice_busy :
  assert property ((splice & ~commit_busy) == '0);
  a_take_free :
  assert property ((slot_take & slot_held) == '0);
  a_take_counted :
  assert property ($countones(slot_take) == $countones(done_take));

  // A busy slot is held back with record room only by an older slot on its old
  // tail's bank, and every such cycle splices one of those, so a slot is held
  // back in at most three cycles with room.
  localparam int SLOT_WAIT = 3;
  int slot_wait[4];

  always @(posedge clk) begin
    for (int slot = 0; slot < 4; slot++) begin
      if (!rst_n || slot_take[slot]) slot_wait[slot] <= 0;
      else if (commit_busy[slot] && record_room && !splice[slot])
        slot_wait[slot] <= slot_wait[slot] + 1;
    end
  end

  for (genvar slot = 0; slot < 4; slot++) begin : g_slot
    a_slot_wait :
    assert property (commit_busy[slot] && record_room && !splice[slot] |->
        slot_wait[slot] < SLOT_WAIT);

    // a packet of a queue is spliced only with every older packet of that queue in the slots
    for (genvar other = 0; other < 4; other++) begin : g_other
      if (other != slot) begin : g_pair
        wire [7:0] age = splice_ticket[other*8+:8] - splice_ticket[slot*8+:8];
        // the order registered at the fills matches the tickets of the filled slots
        a_slot_order :
        assert property (commit_busy[slot] && commit_busy[other] |->
            slot_older_reg[slot*4+other] == age[7]);
        a_splice_ticket_order :
        assert property (splice[slot] && commit_busy[other] && age[7] &&
            splice_queue[other*6+:6] == splice_queue[slot*6+:6] |-> splice[other]);
      end
    end
  end

endmodule

module sbm_link_queues_checker #(
    parameter CELL_W  = 16,
    parameter REC_W   = 34 + 4 * CELL_W,
    parameter BANK_W  = 4,
    parameter SPLICES = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] present_reg,
    input logic [64*REC_W-1:0] head_record_reg,
    input logic [64*REC_W-1:0] tail_record_reg,
    input logic [64*CELL_W-1:0] head_cell_next,
    input logic [64*CELL_W-1:0] tail_cell_next,
    input logic [64*16-1:0] splice_seq_next,
    input logic [23:0] walk_queue_next,
    input logic [ 3:0] walk_present,
    input logic [4*CELL_W-1:0] walk_head_cell,
    input logic [4*REC_W-1:0] walk_head_record,
    input logic [4*CELL_W-1:0] walk_tail_cell,
    input logic [4*REC_W-1:0] walk_tail_record,
    input logic [4*16-1:0] walk_splice_seq,
    input logic [63:0] pending_reg,
    input logic [63:0] lm_head_valid,
    input logic [63:0] po_queue_busy,
    input logic [63:0] detach_apply,
    input logic [63:0] detach_wait_reg,
    input logic [63:0] ahead_valid_reg,
    input logic [63:0] detach_request,
    input logic [63:0] detach_grant,
    input logic [ 3:0] unlink,
    input logic [23:0] walk_queue,
    input logic [8+SPLICES-1:0] push,
    input logic [(8+SPLICES)*CELL_W-1:0] push_cell,
    input logic [SPLICES-1:0] splice,
    input logic [ 7:0] occ_start_valid,
    input logic [47:0] occ_start_queue
);

  // the head advance term of the start bound counts from the start
  localparam int DETACH_BOUND = `SBM_START_HEAD_BOUND - 2;
  longint cycle = 0;
  longint pending_since[64];
  longint detach_longest = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int queue = 0; queue < 64; queue++) begin
      if (rst_n && pending_reg[queue] && !$past(pending_reg[queue])) pending_since[queue] = cycle;
      if (rst_n && detach_apply[queue] && cycle - pending_since[queue] > detach_longest)
        detach_longest = cycle - pending_since[queue];
    end
  end

  final $display("link memory: longest head advance %0d cycles after the pending start",
                 detach_longest);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // head advance and unlink never meet on one queue
  for (genvar lane = 0; lane < 4; lane++) begin : g_unlink
    wire [5:0] queue = walk_queue[lane*6+:6];

    a_detach_unlink_apart :
    assert property (unlink[lane] |-> !detach_apply[queue]);
    a_unlink_no_pending :
    assert property (unlink[lane] |-> !pending_reg[queue]);
    a_unlink_present :
    assert property (unlink[lane] |-> present_reg[queue]);
    a_unlink_under_claim :
    assert property (unlink[lane] |-> po_queue_busy[queue]);

    // unlinks of one cycle are on distinct queues and write distinct record banks
    for (genvar other = lane + 1; other < 4; other++) begin : g_other
      a_unlink_queues_apart :
      assert property (unlink[lane] && unlink[other] |-> queue != walk_queue[other*6+:6]);
      for (genvar slot = 0; slot < 2; slot++) begin : g_slot
        for (genvar other_slot = 0; other_slot < 2; other_slot++) begin : g_other_slot
          a_unlink_banks_apart :
          assert property (push[2*lane+slot] && push[2*other+other_slot] |->
              bank_of(push_cell[(2*lane+slot)*CELL_W+:CELL_W]) !=
              bank_of(push_cell[(2*other+other_slot)*CELL_W+:CELL_W]));
        end
      end
    end
  end

  function automatic logic [BANK_W-1:0] bank_of(input logic [CELL_W-1:0] address);
    return address[`SBM_RECORD_BANK_LSB+:BANK_W];
  endfunction

  // the old tails of one cycle's splices go to distinct banks
  for (genvar slot = 0; slot < SPLICES; slot++) begin : g_splice
    a_push_spliced :
    assert property (push[8+slot] |-> splice[slot]);
    for (genvar other = slot + 1; other < SPLICES; other++) begin : g_other
      a_splice_banks_apart :
      assert property (push[8+slot] && push[8+other] |->
          bank_of(push_cell[(8+slot)*CELL_W+:CELL_W]) != bank_of(push_cell[(8+other)*CELL_W+:CELL_W]));
    end
  end

  // Every walker's copy of its queue's registers matches them from the cycle
  // after reset, the cells and records while the queue holds packets. A
  // record can hold unknown bits from a read of the RAM model, so they are
  // compared as they are.
  logic [64*CELL_W-1:0] head_cells;
  logic [64*CELL_W-1:0] tail_cells;
  logic [  64*16-1:0] splice_seqs;

  always @(posedge clk) begin
    head_cells  <= head_cell_next;
    tail_cells  <= tail_cell_next;
    splice_seqs <= splice_seq_next;
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_view
    wire [5:0] queue = walk_queue[lane*6+:6];

    a_view_queue :
    assert property (rst_n && $past(rst_n) |-> queue == $past(walk_queue_next[lane*6+:6]));
    a_view_present :
    assert property (walk_present[lane] == present_reg[queue]);
    a_view_splice_seq :
    assert property (rst_n && $past(rst_n) |->
        walk_splice_seq[lane*16+:16] == splice_seqs[queue*16+:16]);
    a_view_head :
    assert property (rst_n && $past(rst_n) && walk_present[lane] |->
        walk_head_cell[lane*CELL_W+:CELL_W] === head_cells[queue*CELL_W+:CELL_W] &&
        walk_head_record[lane*REC_W+:REC_W] === head_record_reg[queue*REC_W+:REC_W]);
    a_view_tail :
    assert property (rst_n && $past(rst_n) && walk_present[lane] |->
        walk_tail_cell[lane*CELL_W+:CELL_W] === tail_cells[queue*CELL_W+:CELL_W] &&
        walk_tail_record[lane*REC_W+:REC_W] === tail_record_reg[queue*REC_W+:REC_W]);
  end

  // a head is offered only when it is the queue's settled oldest packet
  a_head_valid :
  assert property (lm_head_valid == (present_reg & ~pending_reg & ~po_queue_busy));

  for (genvar queue = 0; queue < 64; queue++) begin : g_queue
    a_detach_pending :
    assert property (detach_apply[queue] |-> pending_reg[queue] && present_reg[queue]);
    a_grant_requested :
    assert property (detach_grant[queue] |-> detach_request[queue]);
    a_wait_one_cycle :
    assert property (detach_wait_reg[queue] && pending_reg[queue] |-> detach_apply[queue]);
    a_request_held :
    assert property (rst_n && detach_request[queue] && !detach_grant[queue] |=>
        detach_request[queue] || po_queue_busy[queue]);
    a_ahead_present :
    assert property (ahead_valid_reg[queue] |-> present_reg[queue]);
    a_ahead_not_walked :
    assert property (rst_n && po_queue_busy[queue] && !pending_reg[queue] |=>
        !ahead_valid_reg[queue]);
    a_detach_bound :
    assert property ($rose(pending_reg[queue]) |-> ##[0:DETACH_BOUND] (detach_apply[queue] || !rst_n));
  end

  for (genvar port = 0; port < 8; port++) begin : g_grant
    a_grant_on_head :
    assert property (occ_start_valid[port] |-> lm_head_valid[occ_start_queue[port*6+:6]]);
  end

endmodule

module sbm_link_banks_checker #(
    parameter BANK_W  = 4,
    parameter WRITERS = 4,
    parameter READERS = 9
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [           WRITERS+READERS-1:0] request,
    input logic [           WRITERS+READERS-1:0] grant,
    input logic [(1<<BANK_W)*(WRITERS+READERS)-1:0] bank_grant
);

  localparam int CLIENTS = WRITERS + READERS;
  localparam int BANKS = 1 << BANK_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_grant_requested :
  assert property ((grant & ~request) == '0);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_one_per_bank :
    assert property ($onehot0(bank_grant[bank*CLIENTS+:CLIENTS]));
  end

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    a_one_bank :
    assert property ($onehot0(bank_grant_of(client)));
  end

  function automatic logic [BANKS-1:0] bank_grant_of(input int client);
    for (int bank = 0; bank < BANKS; bank++) bank_grant_of[bank] = bank_grant[bank*CLIENTS+client];
  endfunction

endmodule

module sbm_link_records_checker #(
    parameter BANK_W      = 4,
    parameter WRITE_DEPTH = 8
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [                                   3:0] walk_request,
    input logic [                                   3:0] walk_grant,
    input logic [                   (1<<BANK_W)*4-1:0] bank_walk_grant,
    input logic [                  (1<<BANK_W)*64-1:0] bank_detach_grant,
    input logic [(1<<BANK_W)*($clog2(WRITE_DEPTH)+1)-1:0] bank_count,
    input logic [(1<<BANK_W)*($clog2(WRITE_DEPTH)+1)-1:0] bank_push_count
);

  localparam int BANKS = 1 << BANK_W;
  localparam int LANES = 4;
  localparam int COUNT_W = $clog2(WRITE_DEPTH) + 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_walk_granted :
  assert property ((walk_grant & ~walk_request) == '0);

  // a walker is served by one bank at a time
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    wire [BANKS-1:0] lane_banks;
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign lane_banks[bank] = bank_walk_grant[bank*LANES+lane];
    end
    a_walk_one_bank :
    assert property ($onehot0(lane_banks));
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // one read a bank and a cycle, from one walker or one head advance
    a_one_read :
    assert property ($onehot0(
        {bank_walk_grant[bank*LANES+:LANES], bank_detach_grant[bank*64+:64]}
    ));

    // one unlink writes a bank in a cycle, beside the old tail of a splice
    a_pushes_per_bank :
    assert property (bank_push_count[bank*COUNT_W+:COUNT_W] <= 3);

    // a bank's write queue never overflows
    a_write_fits :
    assert property (bank_count[bank*COUNT_W+:COUNT_W] + bank_push_count[bank*COUNT_W+:COUNT_W]
        <= WRITE_DEPTH);
  end

endmodule

module sbm_link_walk_checker #(
    parameter CELL_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              packet_valid,
    input logic              busy,
    input logic              search_reg,
    input logic              waiting,
    input logic              settled,
    input logic              load_done,
    input logic              passed,
    input logic [      15:0] newer_count,
    input logic [      15:0] newer_reg,
    input logic [      15:0] seq_reg,
    input logic [34+4*CELL_W-1:0] loaded,
    input logic              snoop_hit,
    input logic [      15:0] commit_seq,
    input logic [      15:0] splice_seq,
    input logic              more_after,
    input logic              cur_is_head,
    input logic [CELL_W-1:0] load_addr,
    input logic [CELL_W-1:0] load_addr_reg,
    input logic [CELL_W-1:0] head_cell,
    input logic [CELL_W-1:0] tail_cell,
    input logic [CELL_W-1:0] snoop_old_tail,
    input logic              run_valid,
    input logic              run_ready,
    input logic [CELL_W+1:0] run,
    input logic              detach_busy,
    input logic              record_grant,
    input logic              succ_read,
    input logic              succ_loaded,
    input logic              unlink_grant,
    input logic              unlink,
    input logic              wait_start,
    input logic              present,
    input logic              ahead_out,
    input logic              link_request,
    input logic              link_grant
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // packets with a commit ticket, at most ten a pipe
  localparam int SPLICE_LAG = 4 * 10;

  // The settle test and the newer count are exact only while the commits
  // not yet spliced are few, and no splice runs ahead of the commit count.
  a_splice_lag :
  assert property (busy |-> 16'(commit_seq - splice_seq) <= SPLICE_LAG);

  // Only the newer packets lie above the claim's newest named packet, so it
  // is the tail exactly when there are none.
  a_named_place :
  assert property (waiting && settled && !search_reg |->
      (load_addr == tail_cell) == (newer_count == '0));

  // A search samples P and the tail in its settle cycle, both before that
  // cycle's splice. Each record it passes then carries the commit number
  // S + newer_reg - 1, the first being the sampled tail with P - 1, and a
  // splice in the settle cycle lands above the tail it sampled.
  a_search_from_tail :
  assert property (load_done && search_reg && !passed |->
      loaded[$bits(loaded)-1-:16] == 16'(seq_reg + newer_reg - 16'd1));
  a_settle_splice_above :
  assert property (waiting && settled && snoop_hit |-> snoop_old_tail == tail_cell);

  // a search never passes the head, so it ends inside its queue
  a_search_finds :
  assert property (load_done && search_reg && !passed |-> load_addr_reg != head_cell);
  a_claim_covered :
  assert property (packet_valid && more_after |-> !cur_is_head);
  a_run_held :
  assert property (rst_n && run_valid && !run_ready |=> run_valid && $stable(run));
  a_unlink_no_start :
  assert property (unlink |-> !detach_busy);
  // the successor read and the unlink in consecutive cycles, a register
  // successor only when granted
  a_succ_read_unlinks :
  assert property (rst_n && record_grant && succ_read |=> succ_loaded && unlink);
  a_unlink_granted :
  assert property (unlink |-> succ_loaded || unlink_grant);

  // a walk starts in its queue check only on a settled queue
  a_start_settled :
  assert property (wait_start |-> present && !detach_busy);
  // an interior run goes out with the entry granted in the cycle before
  a_interior_entry :
  assert property ($past(rst_n) && ahead_out |-> $past(link_request && link_grant));
  // the event cycle carries no run, as the lane counts runs per packet
  a_event_alone :
  assert property (packet_valid |-> !run_valid);

endmodule

bind sbm_link_mem sbm_link_mem_checker #(
    .NUM_CELLS(NUM_CELLS),
    .CELL_W   (CELL_W),
    .BANK_W   (BANK_W)
) u_checker (.*);

bind sbm_link_queues sbm_link_queues_checker #(
    .CELL_W (CELL_W),
    .REC_W  (REC_W),
    .BANK_W (BANK_W),
    .SPLICES(SPLICES)
) u_queues_checker (.*);

bind sbm_link_walk sbm_link_walk_checker #(.CELL_W(CELL_W)) u_walk_checker (.*);

bind sbm_link_banks sbm_link_banks_checker #(
    .BANK_W (BANK_W),
    .WRITERS(WRITERS),
    .READERS(READERS)
) u_banks_checker (.*);

bind sbm_link_records sbm_link_records_checker #(
    .BANK_W     (BANK_W),
    .WRITE_DEPTH(WRITE_DEPTH)
) u_records_checker (.*);
