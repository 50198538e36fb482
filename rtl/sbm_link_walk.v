`include "sbm_defs.vh"

module sbm_link_walk #(
    parameter CELL_W = 16,
    parameter RUN_W  = `SBM_RUN_W(CELL_W),
    parameter FREE_W = `SBM_FREE_W(CELL_W),
    parameter REC_W  = 34 + 4 * CELL_W
) (
    input wire clk,
    input wire rst_n,

    input  wire                     command_valid,
    output wire                     command_ready,
    input  wire [ `SBM_QUEUE_W-1:0] command_queue,
    input  wire [ `SBM_NAMED_W-1:0] command_named,
    input  wire [`SBM_BEYOND_W-1:0] command_beyond,
    input  wire [       CELL_W-1:0] command_first,
    input  wire [   `SBM_SEQ_W-1:0] command_seq,

    output wire [`SBM_QUEUE_W-1:0] queue,
    output wire [`SBM_QUEUE_W-1:0] queue_next,
    output wire                    busy,
    output wire                    tail_evicted,
    input  wire                    present,
    input  wire [      CELL_W-1:0] head_cell,
    input  wire [       REC_W-1:0] head_record,
    input  wire [      CELL_W-1:0] tail_cell,
    input  wire [       REC_W-1:0] tail_record,
    input  wire [  `SBM_SEQ_W-1:0] splice_seq,
    input  wire [  `SBM_SEQ_W-1:0] commit_seq,
    input  wire                    detach_busy,

    input wire                    snoop_valid,
    input wire [`SBM_QUEUE_W-1:0] snoop_queue,
    input wire [      CELL_W-1:0] snoop_old_tail,
    input wire [      CELL_W-1:0] snoop_cell,

    output wire              record_request,
    output wire [CELL_W-1:0] record_addr,
    input  wire              record_grant,
    input  wire [ REC_W-1:0] record_data,
    input  wire              record_room,

    output wire              link_request,
    output wire [CELL_W-1:0] link_addr,
    input  wire              link_grant,
    // only count and next of a run entry are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ RUN_W-1:0] link_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire              run_valid,
    input  wire              run_ready,
    output wire [FREE_W-1:0] run,

    output wire                        packet_valid,
    output wire [          CELL_W-1:0] packet_cell,
    output wire [`SBM_PKT_CELLS_W-1:0] packet_cells,

    output wire              succ_read,
    output wire              succ_loaded,
    output wire              unlink_request,
    input  wire              unlink_grant,
    output wire              unlink,
    output wire              unlink_pred_valid,
    output wire [CELL_W-1:0] unlink_pred_cell,
    output wire [ REC_W-1:0] unlink_pred_record,
    output wire              unlink_succ_valid,
    output wire [CELL_W-1:0] unlink_succ_cell,
    output wire [ REC_W-1:0] unlink_succ_record
);

  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam LEN_W = `SBM_LEN_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam COUNT_W = `SBM_RUN_COUNT_W;
  localparam SEQ_W = `SBM_SEQ_W;
  localparam NAMED_W = `SBM_NAMED_W;
  localparam BEYOND_W = `SBM_BEYOND_W;
  localparam RUN_NEXT_LSB = `SBM_RUN_NEXT_LSB;
  localparam RUN_COUNT_LSB = `SBM_RUN_COUNT_LSB;

  // packet record fields
  localparam LENGTH_LSB = 0;
  localparam LAST_COUNT_LSB = LENGTH_LSB + LEN_W;
  localparam FIRST_COUNT_LSB = LAST_COUNT_LSB + COUNT_W;
  localparam LAST_LSB = FIRST_COUNT_LSB + COUNT_W;
  localparam SECOND_LSB = LAST_LSB + CELL_W;
  localparam NEXT_LSB = SECOND_LSB + CELL_W;
  localparam PREV_LSB = NEXT_LSB + CELL_W;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_WAIT = 4'd1;
  localparam [STATE_W-1:0] STATE_LOAD = 4'd2;
  localparam [STATE_W-1:0] STATE_LOAD_WAIT = 4'd3;
  localparam [STATE_W-1:0] STATE_RUN = 4'd4;
  localparam [STATE_W-1:0] STATE_NEXT = 4'd5;
  localparam [STATE_W-1:0] STATE_PACKET = 4'd6;
  localparam [STATE_W-1:0] STATE_BELOW = 4'd7;
  localparam [STATE_W-1:0] STATE_SUCC = 4'd8;
  localparam [STATE_W-1:0] STATE_SUCC_WAIT = 4'd9;

  // record of the packet below the one under eviction, fetched during its runs
  localparam BELOW_W = 2;
  localparam [BELOW_W-1:0] BELOW_NONE = 2'd0;
  localparam [BELOW_W-1:0] BELOW_READ = 2'd1;
  localparam [BELOW_W-1:0] BELOW_HELD = 2'd2;

  // entry of the next interior run, read while the current run is presented
  localparam AHEAD_W = 2;
  localparam [AHEAD_W-1:0] AHEAD_NONE = 2'd0;
  localparam [AHEAD_W-1:0] AHEAD_READ = 2'd1;
  localparam [AHEAD_W-1:0] AHEAD_HELD = 2'd2;

  function [CELLS_W-1:0] length_cells;
    input [LEN_W-1:0] length;
    begin
      length_cells = length[LEN_W-1:`SBM_CELL_SHIFT] +
          {{(CELLS_W - 1) {1'b0}}, |length[`SBM_CELL_SHIFT-1:0]};
    end
  endfunction

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg search_reg;
  reg search_next;
  reg [QUEUE_W-1:0] queue_reg;
  reg [NAMED_W-1:0] named_reg;
  reg [NAMED_W-1:0] named_next;
  reg [BEYOND_W-1:0] beyond_reg;
  reg [BEYOND_W-1:0] beyond_next;
  reg [SEQ_W-1:0] seq_reg;
  reg [SEQ_W-1:0] newer_reg;
  reg [SEQ_W-1:0] newer_next;
  reg [CELL_W-1:0] load_addr_reg;
  reg [CELL_W-1:0] load_addr_next;
  reg [CELL_W-1:0] cur_cell_reg;
  reg [CELL_W-1:0] cur_cell_next;
  reg [REC_W-1:0] cur_record_reg;
  reg [REC_W-1:0] cur_record_next;
  reg [BELOW_W-1:0] below_reg;
  reg [BELOW_W-1:0] below_next;
  reg [REC_W-1:0] below_record_reg;
  reg [REC_W-1:0] below_record_next;
  reg [CELL_W-1:0] newest_next_reg;
  reg [CELL_W-1:0] newest_next_next;
  reg newest_tail_reg;
  reg newest_tail_next;
  reg pred_valid_reg;
  reg pred_valid_next;
  reg [CELL_W-1:0] pred_cell_reg;
  reg [CELL_W-1:0] pred_cell_next;
  reg [REC_W-1:0] pred_record_reg;
  reg [REC_W-1:0] pred_record_next;
  reg [CELL_W-1:0] run_cell_reg;
  reg [CELL_W-1:0] run_cell_next;
  reg [COUNT_W-1:0] run_count_reg;
  reg [COUNT_W-1:0] run_count_next;
  reg [CELL_W-1:0] run_link_reg;
  reg [CELL_W-1:0] run_link_next;
  reg run_last_reg;
  reg run_last_next;
  reg [AHEAD_W-1:0] ahead_reg;
  reg [AHEAD_W-1:0] ahead_next;
  reg [COUNT_W-1:0] ahead_count_reg;
  reg [COUNT_W-1:0] ahead_count_next;
  reg [CELL_W-1:0] ahead_link_reg;
  reg [CELL_W-1:0] ahead_link_next;
  reg more_reg;
  reg more_next;

  // a splice after the newest evicted packet becomes its successor; a flag
  // marks that packet as the tail, because its cells may be freed and reused
  // by a new tail before the unlink, so its address cannot be compared
  wire snoop_hit = snoop_valid && (snoop_queue == queue_reg);
  wire newest_spliced = newest_tail_reg && snoop_hit;

  // record source: tail and head registers, else the ram
  wire waiting = (state_reg == STATE_WAIT);
  wire [CELL_W-1:0] load_addr = (waiting && search_reg) ? tail_cell : load_addr_reg;
  wire load_tail = (load_addr == tail_cell);
  wire load_head = (load_addr == head_cell);
  wire load_ram = !load_tail && !load_head;
  wire [REC_W-1:0] load_register_raw = load_tail ? tail_record : head_record;
  reg [REC_W-1:0] load_register;

  always @* begin
    load_register = load_register_raw;
    if (snoop_hit && (snoop_old_tail == load_addr)) load_register[NEXT_LSB+:CELL_W] = snoop_cell;
  end

  wire load_done_ram = (state_reg == STATE_LOAD_WAIT);
  wire [REC_W-1:0] loaded = load_done_ram ? record_data : load_register;

  // Commit numbers wrap, so a record's number is never compared with the
  // claim's. The packets committed since the claim are all live, so fewer
  // than 2^16, and at most 40 commits wait for their splice. Splices since
  // the claim then stay within the commits since the claim exactly when every
  // older packet is spliced, and they count the packets above the claim.
  wire [SEQ_W-1:0] claim_age = commit_seq - seq_reg;
  wire [SEQ_W-1:0] newer_count = splice_seq - seq_reg;

  // every packet older than the claim is spliced and no start is in flight
  wire settled = !detach_busy && present && (newer_count <= claim_age);

  // a search passes the newer packets from the tail down, one record each
  wire passed = waiting ? (splice_seq == seq_reg) : (newer_reg == {SEQ_W{1'b0}});

  // A record in the registers starts the walk in the settled cycle. A search
  // with packets above the claim goes on from the load state.
  wire wait_start = waiting && settled && !load_ram && (!search_reg || passed);
  wire load_done_now = ((state_reg == STATE_LOAD) && !load_ram) || wait_start;
  wire load_done = load_done_now || load_done_ram;

  // packet under eviction
  wire [CELL_W-1:0] cur_last = cur_record_reg[LAST_LSB+:CELL_W];
  wire [CELLS_W-1:0] cur_cells = length_cells(cur_record_reg[LENGTH_LSB+:LEN_W]);
  wire cur_is_head = (cur_cell_reg == head_cell);

  // an interior run goes out in the cycle its entry arrives
  wire ahead_out = (state_reg == STATE_NEXT) && (ahead_reg == AHEAD_READ);
  wire run_take = ((state_reg == STATE_RUN) || ahead_out) && run_ready;

  // the run after the presented one, when it is interior
  wire ahead_want = ((state_reg == STATE_RUN) || (state_reg == STATE_NEXT)) && !run_last_reg &&
      (run_link_reg != cur_last) && (ahead_reg == AHEAD_NONE);
  wire ahead_ready = (ahead_reg == AHEAD_READ) || (ahead_reg == AHEAD_HELD);
  wire [COUNT_W-1:0] ahead_count = (ahead_reg == AHEAD_READ) ?
      link_data[RUN_COUNT_LSB+:COUNT_W] : ahead_count_reg;
  wire [CELL_W-1:0] ahead_link = (ahead_reg == AHEAD_READ) ?
      link_data[RUN_NEXT_LSB+:CELL_W] : ahead_link_reg;

  wire [BEYOND_W-1:0] cells_wide = {{(BEYOND_W - CELLS_W) {1'b0}}, cur_cells};
  wire named_packet = (named_reg != {NAMED_W{1'b0}});
  wire [NAMED_W-1:0] named_after = named_packet ? named_reg - 1'b1 : named_reg;
  wire [BEYOND_W-1:0] beyond_after = named_packet ? beyond_reg :
      (beyond_reg > cells_wide) ? beyond_reg - cells_wide : {BEYOND_W{1'b0}};
  wire more_after = (named_after != {NAMED_W{1'b0}}) || (beyond_after != {BEYOND_W{1'b0}});

  // the packet below: never the tail, and the head only through its register
  wire evicting = (state_reg == STATE_RUN) || (state_reg == STATE_NEXT) ||
      (state_reg == STATE_PACKET) || (state_reg == STATE_BELOW);
  wire [CELL_W-1:0] below_cell = cur_record_reg[PREV_LSB+:CELL_W];
  wire below_head = (below_cell == head_cell);
  wire below_want = evicting && !cur_is_head && (below_reg == BELOW_NONE);
  wire below_request = below_want && !below_head;
  wire below_ready = (below_reg == BELOW_READ) || (below_reg == BELOW_HELD);
  wire [REC_W-1:0] below_record = (below_reg == BELOW_READ) ? record_data : below_record_reg;

  // next packet or the end of the span, once the packet's event is out
  wire resolve_now = ((state_reg == STATE_PACKET) && !cur_is_head && below_ready) ||
      ((state_reg == STATE_BELOW) && below_ready);
  wire resolve_more = (state_reg == STATE_PACKET) ? more_after : more_reg;

  // first run of a packet, from its record
  wire start_packet = (load_done && !(search_reg && !passed)) || (resolve_now && resolve_more);
  wire [CELL_W-1:0] start_cell = load_done ? load_addr : below_cell;
  wire [REC_W-1:0] start_record = load_done ? loaded : below_record;
  wire start_single = (start_cell == start_record[LAST_LSB+:CELL_W]);

  // a successor in the registers unlinks when granted, one read from the ram in the next cycle
  wire succ_in_ram = !newest_tail_reg && (newest_next_reg != tail_cell);
  wire succ_ready = (state_reg == STATE_SUCC) && !succ_in_ram && record_room;
  wire succ_now = succ_ready && unlink_grant;

  always @* begin
    state_next        = state_reg;
    search_next       = search_reg;
    newer_next        = newer_reg;
    named_next        = named_reg;
    beyond_next       = beyond_reg;
    load_addr_next    = load_addr_reg;
    cur_cell_next     = cur_cell_reg;
    cur_record_next   = cur_record_reg;
    below_next        = below_reg;
    below_record_next = below_record_reg;
    newest_next_next  = newest_spliced ? snoop_cell : newest_next_reg;
    newest_tail_next  = newest_tail_reg && !snoop_hit;
    pred_valid_next   = pred_valid_reg;
    pred_cell_next    = pred_cell_reg;
    pred_record_next  = pred_record_reg;
    run_cell_next     = run_cell_reg;
    run_count_next    = run_count_reg;
    run_link_next     = run_link_reg;
    run_last_next     = run_last_reg;
    ahead_next        = ahead_reg;
    ahead_count_next  = ahead_count_reg;
    ahead_link_next   = ahead_link_reg;
    more_next         = more_reg;

    case (state_reg)
      STATE_IDLE: begin
        if (command_valid) begin
          named_next = command_named;
          beyond_next = command_beyond;
          search_next = (command_named == {NAMED_W{1'b0}});
          newest_tail_next = 1'b0;
          state_next = STATE_WAIT;
        end
      end

      STATE_WAIT: begin
        if (settled) begin
          load_addr_next = load_addr;
          newer_next = newer_count;
          state_next = STATE_LOAD;
        end
      end

      STATE_LOAD: if (load_ram && record_grant) state_next = STATE_LOAD_WAIT;

      STATE_RUN: begin
        if (run_take) begin
          if (run_last_reg) begin
            state_next = STATE_PACKET;
          end else if (run_link_reg == cur_last) begin
            run_cell_next  = cur_last;
            run_count_next = cur_record_reg[LAST_COUNT_LSB+:COUNT_W];
            run_last_next  = 1'b1;
          end else begin
            state_next = STATE_NEXT;
          end
        end
      end

      STATE_PACKET: begin
        named_next  = named_after;
        beyond_next = beyond_after;
        more_next   = more_after;
        if (cur_is_head) begin
          pred_valid_next = 1'b0;
          state_next      = STATE_SUCC;
        end else begin
          state_next = STATE_BELOW;
        end
      end

      STATE_SUCC: if (succ_in_ram && record_grant) state_next = STATE_SUCC_WAIT;

      default: ;
    endcase

    // the next interior run is presented once its entry is in
    if (ahead_want && link_grant) begin
      ahead_next = AHEAD_READ;
    end else if (ahead_reg == AHEAD_READ) begin
      ahead_next       = AHEAD_HELD;
      ahead_count_next = link_data[RUN_COUNT_LSB+:COUNT_W];
      ahead_link_next  = link_data[RUN_NEXT_LSB+:CELL_W];
    end
    if (ahead_out && run_take) begin
      ahead_next = AHEAD_NONE;
      if (ahead_link == cur_last) begin
        run_cell_next  = cur_last;
        run_count_next = cur_record_reg[LAST_COUNT_LSB+:COUNT_W];
        run_last_next  = 1'b1;
        state_next     = STATE_RUN;
      end else begin
        run_link_next = ahead_link;
      end
    end else if (ahead_ready && (((state_next == STATE_NEXT) && run_take) ||
        (state_reg == STATE_NEXT))) begin
      run_cell_next  = run_link_reg;
      run_count_next = ahead_count;
      run_link_next  = ahead_link;
      run_last_next  = 1'b0;
      ahead_next     = AHEAD_NONE;
      state_next     = STATE_RUN;
    end

    // packets above the claim are passed over
    if (load_done && search_reg && !passed) begin
      load_addr_next = loaded[PREV_LSB+:CELL_W];
      newer_next     = newer_reg - 1'b1;
      state_next     = STATE_LOAD;
    end

    // prefetch of the packet below
    if (below_want && below_head) begin
      below_next        = BELOW_HELD;
      below_record_next = head_record;
    end else if (below_request && record_grant) begin
      below_next = BELOW_READ;
    end else if (below_reg == BELOW_READ) begin
      below_next        = BELOW_HELD;
      below_record_next = record_data;
    end

    // the span ends above the packet below
    if (resolve_now && !resolve_more) begin
      pred_valid_next  = 1'b1;
      pred_cell_next   = below_cell;
      pred_record_next = below_record;
      below_next       = BELOW_NONE;
      state_next       = STATE_SUCC;
    end

    if (start_packet) begin
      if (load_done) begin
        newest_next_next = loaded[NEXT_LSB+:CELL_W];
        newest_tail_next = load_done_now && load_tail &&
            !(snoop_hit && (snoop_old_tail == load_addr));
      end
      cur_cell_next = start_cell;
      cur_record_next = start_record;
      run_cell_next = start_cell;
      run_count_next  = start_single ? start_record[LAST_COUNT_LSB+:COUNT_W] :
          start_record[FIRST_COUNT_LSB+:COUNT_W];
      run_link_next = start_record[SECOND_LSB+:CELL_W];
      run_last_next = start_single;
      below_next = BELOW_NONE;
      ahead_next = AHEAD_NONE;
      state_next = STATE_RUN;
    end

    if (succ_now || (state_reg == STATE_SUCC_WAIT)) state_next = STATE_IDLE;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= STATE_IDLE;
      search_reg      <= 1'b0;
      newer_reg       <= {SEQ_W{1'b0}};
      queue_reg       <= {QUEUE_W{1'b0}};
      named_reg       <= {NAMED_W{1'b0}};
      beyond_reg      <= {BEYOND_W{1'b0}};
      more_reg        <= 1'b0;
      below_reg       <= BELOW_NONE;
      ahead_reg       <= AHEAD_NONE;
      newest_tail_reg <= 1'b0;
    end else begin
      state_reg       <= state_next;
      search_reg      <= search_next;
      newer_reg       <= newer_next;
      named_reg       <= named_next;
      beyond_reg      <= beyond_next;
      more_reg        <= more_next;
      below_reg       <= below_next;
      ahead_reg       <= ahead_next;
      newest_tail_reg <= newest_tail_next;
      if ((state_reg == STATE_IDLE) && command_valid) queue_reg <= command_queue;
    end
  end

  always @(posedge clk) begin
    if ((state_reg == STATE_IDLE) && command_valid) begin
      seq_reg       <= command_seq;
      load_addr_reg <= command_first;
    end else begin
      load_addr_reg <= load_addr_next;
    end
    cur_cell_reg     <= cur_cell_next;
    cur_record_reg   <= cur_record_next;
    below_record_reg <= below_record_next;
    newest_next_reg  <= newest_next_next;
    pred_valid_reg   <= pred_valid_next;
    pred_cell_reg    <= pred_cell_next;
    pred_record_reg  <= pred_record_next;
    run_cell_reg     <= run_cell_next;
    run_count_reg    <= run_count_next;
    run_link_reg     <= run_link_next;
    run_last_reg     <= run_last_next;
    ahead_count_reg  <= ahead_count_next;
    ahead_link_reg   <= ahead_link_next;
  end

  assign command_ready = (state_reg == STATE_IDLE);
  assign queue = queue_reg;
  // the queue registers are copied for the queue held in the next cycle
  assign queue_next = !rst_n ? {QUEUE_W{1'b0}} :
      ((state_reg == STATE_IDLE) && command_valid) ? command_queue : queue_reg;
  assign busy = (state_reg != STATE_IDLE);

  // The evicted tail's cells may already start a packet of another queue, so
  // a splice after it must not write its record.
  assign tail_evicted = newest_tail_reg && (state_reg != STATE_IDLE);

  // one record read at a time: load, prefetch below, or the successor
  assign record_request = ((state_reg == STATE_LOAD) && load_ram) || below_request ||
      ((state_reg == STATE_SUCC) && succ_in_ram);
  assign record_addr = (state_reg == STATE_SUCC) ? newest_next_reg :
      below_request ? below_cell : load_addr_reg;

  assign link_request = ahead_want;
  assign link_addr = run_link_reg;

  assign run_valid = (state_reg == STATE_RUN) || ahead_out;
  assign run = ahead_out ? {ahead_count, run_link_reg} : {run_count_reg, run_cell_reg};

  assign packet_valid = (state_reg == STATE_PACKET);
  assign packet_cell = cur_cell_reg;
  assign packet_cells = cur_cells;

  assign succ_read = (state_reg == STATE_SUCC) && succ_in_ram;
  assign succ_loaded = (state_reg == STATE_SUCC_WAIT);
  assign unlink_request = succ_ready;

  // unlink before a splice of the same cycle, so the successor is taken from registers
  assign unlink = succ_now || succ_loaded;
  assign unlink_pred_valid = pred_valid_reg;
  assign unlink_pred_cell = pred_cell_reg;
  assign unlink_pred_record = pred_record_reg;
  assign unlink_succ_valid = !newest_tail_reg;
  assign unlink_succ_cell = newest_next_reg;
  assign unlink_succ_record = record_data;

endmodule
