`include "sbm_defs.vh"

module sbm_pushout_checker #(
    parameter  NUM_CELLS = 65536,
    localparam ENTRY_W   = `SBM_PORT_W + `SBM_CLASSES * `SBM_CLAIM_CLASS_W($clog2(NUM_CELLS))
) (
    input logic clk,
    input logic rst_n,
    input logic [`SBM_PIPES-1:0] adm_claim_valid,
    input logic [`SBM_CLAIM_COUNT_W-1:0] count_reg,
    input logic [2:0] push_count,
    input logic [`SBM_CLAIM_PTR_W-1:0] head_reg,
    input logic [`SBM_CLAIM_DEPTH-1:0] head_select_reg,
    input logic [`SBM_CLAIM_PTR_W-1:0] tail_reg,
    input logic [`SBM_CLAIM_WINDOW_W:0] pop_count,
    input logic [`SBM_CLAIM_DEPTH*ENTRY_W-1:0] entry_reg,
    input logic [`SBM_PIPES*`SBM_CLAIM_WINDOW_W-1:0] issue_record,
    input logic [`SBM_CLAIM_WINDOW*ENTRY_W-1:0] window_entry_reg,
    input logic [`SBM_CLAIM_WINDOW*`SBM_CLASSES-1:0] window_wanted_reg,
    input logic [`SBM_CLAIM_WINDOW*`SBM_PORTS-1:0] window_port_reg,
    input logic po_claim_afull,
    input logic [`SBM_QUEUES-1:0] po_queue_busy,
    input logic [`SBM_PIPES-1:0] po_walk_valid,
    input logic [`SBM_PIPES-1:0] lm_walk_ready,
    input logic [`SBM_PIPES*`SBM_QUEUE_W-1:0] po_walk_queue,
    input logic [`SBM_PIPES*`SBM_NAMED_W-1:0] po_walk_named,
    input logic [`SBM_PIPES*`SBM_BEYOND_W-1:0] po_walk_beyond,
    input logic [`SBM_PIPES*$clog2(NUM_CELLS)-1:0] po_walk_first,
    input logic [`SBM_PIPES*`SBM_SEQ_W-1:0] po_walk_seq,
    input logic [`SBM_PIPES-1:0] lm_walk_done,
    input logic [`SBM_PIPES-1:0] command_reg,
    input logic [`SBM_PIPES-1:0] walking_reg,
    input logic [`SBM_PIPES*`SBM_QUEUE_W-1:0] walk_queue_reg,
    input logic [`SBM_PIPES-1:0] lm_evict_run_valid,
    input logic [`SBM_PIPES-1:0] po_evict_run_ready,
    input logic [`SBM_PIPES-1:0] lm_evict_packet_valid,
    input logic [`SBM_PIPES*$clog2(NUM_CELLS)-1:0] lm_evict_packet_cell,
    input logic [`SBM_PIPES*`SBM_PKT_CELLS_W-1:0] lm_evict_packet_cells,
    input logic [`SBM_PIPES-1:0] m_evict_valid,
    input logic [`SBM_PIPES*`SBM_QUEUE_W-1:0] m_evict_queue,
    input logic [`SBM_PIPES*$clog2(NUM_CELLS)-1:0] m_evict_cell,
    input logic [`SBM_PIPES*`SBM_PKT_CELLS_W-1:0] m_evict_cells,
    input logic [`SBM_PIPES-1:0] po_report_valid,
    input logic [`SBM_PIPES*`SBM_QUEUE_W-1:0] po_report_queue,
    input logic [`SBM_PIPES-1:0] po_report_beyond,
    input logic [`SBM_PIPES*`SBM_PKT_CELLS_W-1:0] po_report_covered,
    input logic [`SBM_PIPES*`SBM_PKT_CELLS_W-1:0] po_report_surplus,
    input logic po_free_valid,
    input logic [`SBM_FREE_W($clog2(NUM_CELLS))-1:0] po_free_run,
    input logic fc_po_free_ready,
    input logic [`SBM_PIPE_W-1:0] free_pick,
    input logic [`SBM_PIPES*8-1:0] packet_runs_reg,
    input logic [`SBM_PIPES*8-1:0] released_reg,
    input logic [`SBM_PIPES*8-1:0] run_count,
    input logic [`SBM_PIPES-1:0] run_full,
    input logic [`SBM_PIPES-1:0] issue_void,
    input logic [`SBM_QUEUES*`SBM_BEYOND_W-1:0] carry_reg,
    input logic [`SBM_PIPES*`SBM_WALK_HOLD-1:0] hold_reg,
    input logic [`SBM_PIPES*`SBM_QUEUE_W-1:0] hold_queue_reg,
    input logic [`SBM_PIPES-1:0] occ_credit_valid,
    input logic [`SBM_PIPES*`SBM_QUEUE_W-1:0] occ_credit_queue,
    input logic [`SBM_PIPES*`SBM_SURPLUS_W-1:0] occ_credit_cells
);

  localparam LANES = `SBM_PIPES;
  localparam CW = $clog2(NUM_CELLS);
  localparam QW = `SBM_QUEUE_W;
  localparam NW = `SBM_PKT_CELLS_W;
  localparam NAMED_W = `SBM_NAMED_W;
  localparam BEYOND_W = `SBM_BEYOND_W;
  localparam SW = `SBM_SEQ_W;
  localparam RUN_COUNT_W = 8;
  localparam int CLASSES = `SBM_CLASSES;
  localparam int PW = `SBM_PORT_W;
  localparam int CLASS_ID_W = `SBM_CLASS_W;
  localparam int CLASS_W = `SBM_CLAIM_CLASS_W(CW);
  localparam int SEQ_LSB = `SBM_CLAIM_SEQ_LSB(CW);
  localparam int CLAIM_DEPTH = `SBM_CLAIM_DEPTH;
  localparam int PTR_W = `SBM_CLAIM_PTR_W;
  localparam int WINDOW = `SBM_CLAIM_WINDOW;
  localparam int WINDOW_W = `SBM_CLAIM_WINDOW_W;
  localparam int HOLD = `SBM_WALK_HOLD;

  default clocking cb @(posedge clk);
  endclocking
  // After a reset of one cycle rst_n is high again at the next edge, so disable iff alone lets
  // a property that looks across an edge compare the state that the reset left with the one
  // before. Such properties also take rst_n as sampled.
  default disable iff (!rst_n);

  // claim record fifo
  a_claim_room :
  assert property (count_reg + push_count <= CLAIM_DEPTH);
  a_claim_afull :
  assert property (po_claim_afull == (count_reg > CLAIM_DEPTH - `SBM_CLAIM_AFULL_FREE));
  a_head_select :
  assert property (head_select_reg == CLAIM_DEPTH'(1) << head_reg);

  // The registered window holds the records behind the head. Fields that
  // admission leaves unknown stay unknown in both copies.
  for (genvar record = 0; record < `SBM_CLAIM_WINDOW; record++) begin : g_window
    a_window_record :
    assert property (count_reg > record |->
        window_entry_reg[record*ENTRY_W+:ENTRY_W] === record_at(head_reg + PTR_W'(record)) &&
        window_wanted_reg[record*CLASSES+:CLASSES] ===
        wanted_of(record_at(head_reg + PTR_W'(record))));
    a_window_port :
    assert property (count_reg > record |-> window_port_reg[record*`SBM_PORTS+:`SBM_PORTS] ===
        `SBM_PORTS'(1) << window_entry_reg[record*ENTRY_W+:PW]);
  end

  // slots of this cycle's pushes
  logic [PTR_W-1:0] push_at[`SBM_PIPES];

  always_comb begin
    logic [PTR_W-1:0] offset;
    offset = '0;
    for (int pipe = 0; pipe < `SBM_PIPES; pipe++) begin
      push_at[pipe] = tail_reg + offset;
      offset = offset + PTR_W'(adm_claim_valid[pipe]);
    end
  end

  // lanes and queues
  logic [LANES-1:0] lane_used;
  logic [`SBM_QUEUES-1:0] lanes_busy;

  logic [`SBM_QUEUES-1:0] lanes_held;

  always_comb begin
    lane_used  = command_reg | walking_reg;
    lanes_busy = '0;
    lanes_held = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (walking_reg[lane]) lanes_busy[walk_queue_reg[lane*QW+:QW]] = 1'b1;
      if (hold_reg[lane*HOLD+:HOLD] != 0) lanes_held[hold_queue_reg[lane*QW+:QW]] = 1'b1;
    end
  end

  // A straddler credit reaches the engine while its queue is still walked or
  // held, so the next walk of the queue takes it.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_credit
    a_credit_while_held :
    assert property (occ_credit_valid[lane] |->
        lanes_busy[occ_credit_queue[lane*QW+:QW]] || lanes_held[occ_credit_queue[lane*QW+:QW]])
    else $error("straddler credit of queue %0d after its hold", $sampled(occ_credit_queue[lane*QW+:QW]));
    a_credit_cells :
    assert property (occ_credit_valid[lane] |->
        occ_credit_cells[lane*`SBM_SURPLUS_W+:`SBM_SURPLUS_W] inside {[1 : `SBM_MAX_CELLS - 1]});
  end

  for (genvar queue = 0; queue < `SBM_QUEUES; queue++) begin : g_carry
    a_carry_one_leftover :
    assert property (carry_reg[queue*BEYOND_W+:BEYOND_W] < `SBM_MAX_CELLS);
  end

  a_busy_is_lanes :
  assert property (po_queue_busy == lanes_busy);

  // Dispatch order. The classes issued from each record slot are kept here
  // from the new commands, apart from the engine's own served bits.
  logic [CLASSES-1:0] slot_issued[CLAIM_DEPTH];
  logic [LANES-1:0] issue_lane;
  logic [PTR_W-1:0] issue_slot[LANES];
  logic [CLASS_ID_W-1:0] issue_class[LANES];
  logic [LANES-1:0] issue_matches;
  logic [LANES-1:0] older_waiting;
  logic [CLASSES-1:0] issued_now[WINDOW];
  logic [WINDOW-1:0] left_unissued;
  logic [ENTRY_W-1:0] head_entry;
  logic [CLASSES-1:0] head_wanted;
  logic head_ready;

  function automatic logic [ENTRY_W-1:0] record_at(logic [PTR_W-1:0] slot);
    return entry_reg[slot*ENTRY_W+:ENTRY_W];
  endfunction

  function automatic logic [CLASSES-1:0] wanted_of(logic [ENTRY_W-1:0] entry);
    logic [CLASSES-1:0] wanted;
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      wanted[class_id] = entry[PW+class_id*CLASS_W+`SBM_CLAIM_NAMED_LSB+:NAMED_W] != 0 ||
          entry[PW+class_id*CLASS_W+`SBM_CLAIM_BEYOND_LSB+:BEYOND_W] != 0;
    end
    return wanted;
  endfunction

  always_comb begin
    issue_lane = (po_walk_valid & ~command_reg) | issue_void;
    for (int record = 0; record < WINDOW; record++) issued_now[record] = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ENTRY_W-1:0] entry;
      logic [CLASS_W-1:0] fields;
      logic [PW-1:0] port;
      logic [BEYOND_W-1:0] carry;
      logic [BEYOND_W-1:0] beyond;
      issue_slot[lane] = head_reg + PTR_W'(issue_record[lane*WINDOW_W+:WINDOW_W]);
      issue_class[lane] = po_walk_queue[lane*QW+:CLASS_ID_W];
      port = po_walk_queue[lane*QW+CLASS_ID_W+:PW];
      entry = record_at(issue_slot[lane]);
      fields = entry[PW+issue_class[lane]*CLASS_W+:CLASS_W];
      // the beyond cells less the queue's straddler credit
      carry = carry_reg[po_walk_queue[lane*QW+:QW]*BEYOND_W+:BEYOND_W];
      beyond = fields[`SBM_CLAIM_BEYOND_LSB+:BEYOND_W];
      if (carry > beyond) carry = beyond;
      issue_matches[lane] = entry[PW-1:0] == port &&
          fields[`SBM_CLAIM_NAMED_LSB+:NAMED_W] == po_walk_named[lane*NAMED_W+:NAMED_W] &&
          beyond - carry == po_walk_beyond[lane*BEYOND_W+:BEYOND_W] &&
          issue_void[lane] == (beyond == carry && fields[`SBM_CLAIM_NAMED_LSB+:NAMED_W] == 0) &&
          fields[`SBM_CLAIM_FIRST_LSB+:CW] == po_walk_first[lane*CW+:CW] &&
          fields[SEQ_LSB+:SW] == po_walk_seq[lane*SW+:SW];

      // an older claim on the queue whose class has not gone out
      older_waiting[lane] = 1'b0;
      for (int older = 0; older < WINDOW; older++) begin
        logic [  PTR_W-1:0] slot;
        logic [ENTRY_W-1:0] claim;
        logic [CLASSES-1:0] wanted;
        slot   = head_reg + PTR_W'(older);
        claim  = record_at(slot);
        wanted = wanted_of(claim);
        if (older < issue_record[lane*WINDOW_W+:WINDOW_W] && claim[PW-1:0] == port &&
            wanted[issue_class[lane]] && !slot_issued[slot][issue_class[lane]])
          older_waiting[lane] = 1'b1;
      end
      if (issue_lane[lane])
        issued_now[issue_record[lane*WINDOW_W+:WINDOW_W]][issue_class[lane]] = 1'b1;
    end

    // a record leaves with every wanted class issued
    for (int record = 0; record < WINDOW; record++) begin
      logic [PTR_W-1:0] slot;
      slot = head_reg + PTR_W'(record);
      left_unissued[record] = record < pop_count &&
          (wanted_of(record_at(slot)) & ~slot_issued[slot] & ~issued_now[record]) != 0;
    end

    // the head has a class whose queue no lane holds
    head_entry  = record_at(head_reg);
    head_wanted = wanted_of(head_entry);
    head_ready  = 1'b0;
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      logic on_lane;
      on_lane = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_used[lane] &&
            walk_queue_reg[lane*QW+:QW] == {head_entry[PW-1:0], CLASS_ID_W'(class_id)})
          on_lane = 1'b1;
        if (hold_reg[lane*HOLD+:HOLD] != 0 &&
            hold_queue_reg[lane*QW+:QW] == {head_entry[PW-1:0], CLASS_ID_W'(class_id)})
          on_lane = 1'b1;
      end
      if (count_reg != 0 && head_wanted[class_id] && !slot_issued[head_reg][class_id] && !on_lane)
        head_ready = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < CLAIM_DEPTH; slot++) slot_issued[slot] <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (issue_lane[lane]) slot_issued[issue_slot[lane]][issue_class[lane]] <= 1'b1;
      end
      for (int pipe = 0; pipe < `SBM_PIPES; pipe++) begin
        if (adm_claim_valid[pipe]) slot_issued[push_at[pipe]] <= '0;
      end
    end
  end

  a_pop_in_window :
  assert property (pop_count <= count_reg && pop_count <= WINDOW);
  a_pop_all_issued :
  assert property (left_unissued == 0);

  // the head issues whenever it can, which the eviction deadline rests on
  a_head_progress :
  assert property (head_ready && !(&lane_used) |-> issued_now[0] != 0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_issue
    a_issue_in_window :
    assert property (issue_lane[lane] |-> issue_record[lane*WINDOW_W+:WINDOW_W] < count_reg);
    a_issue_from_record :
    assert property (issue_lane[lane] |-> issue_matches[lane]);
    a_issue_once :
    assert property (issue_lane[lane] |-> !slot_issued[issue_slot[lane]][issue_class[lane]]);
    a_claim_order :
    assert property (issue_lane[lane] |-> !older_waiting[lane])
    else
      $error(
          "lane %0d issued queue %0d while an older claim on it waits",
          lane,
          $sampled(
              po_walk_queue[lane*QW+:QW]
          )
      );
    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      a_issues_apart :
      assert property (issue_lane[lane] && issue_lane[other] |->
          po_walk_queue[lane*QW+:QW] != po_walk_queue[other*QW+:QW]);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // walk commands
    a_walk_held :
    assert property (rst_n && po_walk_valid[lane] && !lm_walk_ready[lane] |=> po_walk_valid[lane] &&
        $stable(
        {
          po_walk_queue[lane*QW+:QW],
          po_walk_named[lane*NAMED_W+:NAMED_W],
          po_walk_beyond[lane*BEYOND_W+:BEYOND_W],
          po_walk_first[lane*CW+:CW],
          po_walk_seq[lane*SW+:SW]
        }
    ));
    a_walk_wants_cells :
    assert property (po_walk_valid[lane] |->
        po_walk_named[lane*NAMED_W+:NAMED_W] != 0 || po_walk_beyond[lane*BEYOND_W+:BEYOND_W] != 0);
    a_walk_named_range :
    assert property (po_walk_valid[lane] |->
        po_walk_named[lane*NAMED_W+:NAMED_W] <= `SBM_WINDOW_PACKETS);
    a_walk_lane_queue :
    assert property (rst_n && po_walk_valid[lane] |=> walk_queue_reg[lane*QW+:QW] == $past(
        po_walk_queue[lane*QW+:QW]
    ));
    a_one_walk :
    assert property (po_walk_valid[lane] |-> !walking_reg[lane]);
    a_done_in_walk :
    assert property (lm_walk_done[lane] |->
        walking_reg[lane] && po_queue_busy[walk_queue_reg[lane*QW+:QW]]);
    a_packet_in_walk :
    assert property (lm_evict_packet_valid[lane] |-> walking_reg[lane]);
    a_run_in_walk :
    assert property (lm_evict_run_valid[lane] |-> walking_reg[lane]);

    // no two lanes on one queue, from the issue to the unlink
    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      a_lanes_apart :
      assert property (command_reg[lane] || walking_reg[lane] |->
          !(command_reg[other] || walking_reg[other]) ||
          walk_queue_reg[lane*QW+:QW] != walk_queue_reg[other*QW+:QW]);
    end

    // a new command names a queue no lane is on
    for (genvar other = 0; other < LANES; other++) begin : g_taken
      if (other != lane) begin : g_apart
        a_walk_queue_free :
        assert property (po_walk_valid[lane] && !command_reg[lane] |->
            !(command_reg[other] || walking_reg[other]) ||
            walk_queue_reg[other*QW+:QW] != po_walk_queue[lane*QW+:QW]);
      end
    end

    // events and reports of the lane's own packet ends
    a_event_packet :
    assert property ($past(rst_n) && m_evict_valid[lane] |-> m_evict_queue[lane*QW+:QW] == $past(
        walk_queue_reg[lane*QW+:QW]
    ) && m_evict_cell[lane*CW+:CW] == $past(
        lm_evict_packet_cell[lane*CW+:CW]
    ) && m_evict_cells[lane*NW+:NW] == $past(
        lm_evict_packet_cells[lane*NW+:NW]
    ));
    a_event_cells_range :
    assert property (m_evict_valid[lane] |->
        m_evict_cells[lane*NW+:NW] >= 1 && m_evict_cells[lane*NW+:NW] <= `SBM_MAX_CELLS);
    a_named_report_plain :
    assert property (po_report_valid[lane] && !po_report_beyond[lane] |->
        po_report_covered[lane*NW+:NW] == 0 && po_report_surplus[lane*NW+:NW] == 0);
    a_beyond_report_sums :
    assert property (po_report_valid[lane] && po_report_beyond[lane] |->
        po_report_covered[lane*NW+:NW] + po_report_surplus[lane*NW+:NW] ==
        m_evict_cells[lane*NW+:NW] && po_report_covered[lane*NW+:NW] != 0);

    // runs, held until their packet's event
    a_run_room :
    assert property (lm_evict_run_valid[lane] && po_evict_run_ready[lane] |-> !run_full[lane]);
    a_run_apart_from_event :
    assert property (lm_evict_packet_valid[lane] |->
        !(lm_evict_run_valid[lane] && po_evict_run_ready[lane]));
    a_release_counts :
    assert property (run_count[lane*RUN_COUNT_W+:RUN_COUNT_W] ==
        packet_runs_reg[lane*RUN_COUNT_W+:RUN_COUNT_W] +
        released_reg[lane*RUN_COUNT_W+:RUN_COUNT_W]);
    a_release_at_event :
    assert property ($past(rst_n) && released_reg[lane*RUN_COUNT_W+:RUN_COUNT_W] > $past(
        released_reg[lane*RUN_COUNT_W+:RUN_COUNT_W]
    ) |-> $past(
        lm_evict_packet_valid[lane]
    ));
  end

  // one event per lane and cycle, a cycle after the lane's packet end
  a_event_follows_packet :
  assert property ($past(rst_n) |-> m_evict_valid == $past(lm_evict_packet_valid));
  a_report_matches_event :
  assert property (po_report_valid == m_evict_valid && po_report_queue == m_evict_queue);

  // frees of released runs
  a_free_held :
  assert property (rst_n && po_free_valid && !fc_po_free_ready |=> po_free_valid && $stable(
      po_free_run));
  a_free_released :
  assert property (po_free_valid |-> released_reg[free_pick*RUN_COUNT_W+:RUN_COUNT_W] != 0);

  // a lane with released runs is passed over by at most three frees of other lanes
  logic [LANES-1:0] release_waiting;
  int passed_over[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      release_waiting[lane] = released_reg[lane*RUN_COUNT_W+:RUN_COUNT_W] != 0 &&
          run_count[lane*RUN_COUNT_W+:RUN_COUNT_W] != 0;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n || !release_waiting[lane] ||
          (po_free_valid && fc_po_free_ready && free_pick == lane)) begin
        passed_over[lane] <= 0;
      end else if (po_free_valid && fc_po_free_ready) begin
        passed_over[lane] <= passed_over[lane] + 1;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_turn
    a_free_turns :
    assert property (passed_over[lane] < LANES);
  end

  // Eviction deadline. Each record slot counts the cycles since its push, and
  // a lane takes the count of the record whose class is issued to it, so
  // every walk of a record ends within the window of the record's push.
  localparam int unsigned EVICT_WINDOW = `SBM_EVICT_WINDOW(NUM_CELLS);

  logic [CLAIM_DEPTH-1:0] slot_live;
  int unsigned slot_age[CLAIM_DEPTH];
  logic [LANES-1:0] lane_live;
  int unsigned lane_age[LANES];

  // ages saturate rather than wrap
  function automatic int unsigned older(int unsigned age);
    return (age == '1) ? age : age + 1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_live <= '0;
      lane_live <= '0;
    end else begin
      for (int slot = 0; slot < CLAIM_DEPTH; slot++) begin
        if (slot_live[slot]) slot_age[slot] <= older(slot_age[slot]);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (issue_lane[lane] && !issue_void[lane]) begin
          lane_live[lane] <= 1'b1;
          lane_age[lane]  <= older(slot_age[issue_slot[lane]]);
        end else if (lm_walk_done[lane]) begin
          lane_live[lane] <= 1'b0;
        end else if (lane_live[lane]) begin
          lane_age[lane] <= older(lane_age[lane]);
        end
      end
      for (int record = 0; record < WINDOW; record++) begin
        if (record < pop_count) slot_live[head_reg+PTR_W'(record)] <= 1'b0;
      end
      for (int pipe = 0; pipe < `SBM_PIPES; pipe++) begin
        if (adm_claim_valid[pipe]) begin
          slot_live[push_at[pipe]] <= 1'b1;
          slot_age[push_at[pipe]]  <= 1;
        end
      end
    end
  end

  // ages rise by one a cycle, so a late record or walk is reported once
  for (genvar slot = 0; slot < CLAIM_DEPTH; slot++) begin : g_slot_window
    a_evict_window_issue :
    assert property (!(slot_live[slot] && slot_age[slot] == EVICT_WINDOW + 1))
    else
      $error(
          "claim record in slot %0d has classes to issue after EVICT_WINDOW (%0d cycles)",
          slot,
          EVICT_WINDOW
      );
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_window
    a_evict_window_walk :
    assert property (!(lane_live[lane] && lane_age[lane] == EVICT_WINDOW + 1))
    else
      $error(
          "walk on lane %0d of queue %0d not done within EVICT_WINDOW (%0d cycles) of its claim's push",
          lane,
          walk_queue_reg[lane*QW+:QW],
          EVICT_WINDOW
      );
  end

endmodule

bind sbm_pushout sbm_pushout_checker #(.NUM_CELLS(NUM_CELLS)) pushout_checker (.*);
