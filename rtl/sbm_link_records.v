`include "sbm_defs.vh"

module sbm_link_records #(
    parameter CELL_W      = 16,
    parameter REC_W       = 34 + 4 * CELL_W,
    parameter BANK_W      = `SBM_LINK_BANK_W(CELL_W),
    parameter WRITE_DEPTH = 8,
    parameter PUSHES      = 3
) (
    input wire clk,
    input wire rst_n,

    input  wire [       PUSHES-1:0] push,
    input  wire [PUSHES*CELL_W-1:0] push_cell,
    input  wire [ PUSHES*REC_W-1:0] push_record,
    output wire                     write_room,

    input  wire [       `SBM_QUEUES-1:0] detach_request,
    input  wire [`SBM_QUEUES*CELL_W-1:0] detach_addr,
    output wire [       `SBM_QUEUES-1:0] detach_grant,

    input  wire [       `SBM_PIPES-1:0] walk_request,
    input  wire [`SBM_PIPES*CELL_W-1:0] walk_addr,
    output wire [       `SBM_PIPES-1:0] walk_grant,

    output wire [(1<<BANK_W)*REC_W-1:0] read_data,
    output wire [ `SBM_PIPES*REC_W-1:0] walk_data
);

  localparam QUEUES = `SBM_QUEUES;
  localparam LANES = `SBM_PIPES;
  localparam BANKS = 1 << BANK_W;
  localparam ROW_W = CELL_W - BANK_W;
  localparam BANK_LSB = `SBM_RECORD_BANK_LSB;
  localparam PTR_W = $clog2(WRITE_DEPTH);
  localparam COUNT_W = PTR_W + 1;
  // One splice and the unlink writing the bank, plus a splice between a read
  // and its unlink. Unlinks of one cycle write distinct banks.
  localparam [COUNT_W-1:0] ROOM_LIMIT = WRITE_DEPTH - 4;

  wire [BANKS*QUEUES-1:0] bank_detach_grant;
  wire [BANKS*LANES-1:0] bank_walk_grant;
  wire [BANKS-1:0] bank_room;
  // write queue fill, watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS*COUNT_W-1:0] bank_count;
  wire [BANKS*COUNT_W-1:0] bank_push_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANKS*REC_W-1:0] bank_read_data;

  // bank and row of every address
  wire [LANES*ROW_W-1:0] walk_row;
  wire [QUEUES*ROW_W-1:0] detach_row;
  wire [PUSHES*ROW_W-1:0] push_row;

  genvar entry;
  generate
    for (entry = 0; entry < QUEUES; entry = entry + 1) begin : g_detach_row
      // the bank bits are left out of the row
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CELL_W-1:0] address = detach_addr[entry*CELL_W+:CELL_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign detach_row[entry*ROW_W+:ROW_W] = `SBM_RECORD_ROW(address, CELL_W, BANK_W);
    end
    for (entry = 0; entry < LANES; entry = entry + 1) begin : g_walk_row
      // the bank bits are left out of the row
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CELL_W-1:0] address = walk_addr[entry*CELL_W+:CELL_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign walk_row[entry*ROW_W+:ROW_W] = `SBM_RECORD_ROW(address, CELL_W, BANK_W);
    end
    for (entry = 0; entry < PUSHES; entry = entry + 1) begin : g_push_row
      // the bank bits are left out of the row
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CELL_W-1:0] address = push_cell[entry*CELL_W+:CELL_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign push_row[entry*ROW_W+:ROW_W] = `SBM_RECORD_ROW(address, CELL_W, BANK_W);
    end
  endgenerate

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_INDEX = bank;

      // write queue
      reg [ROW_W-1:0] queue_row_reg[0:WRITE_DEPTH-1];
      reg [REC_W-1:0] queue_record_reg[0:WRITE_DEPTH-1];
      reg [PTR_W-1:0] queue_head_reg;
      reg [PTR_W-1:0] queue_tail_reg;
      reg [COUNT_W-1:0] queue_count_reg;

      // reads from the walkers and the head advances
      reg turn_walk_reg;
      reg forward_reg;
      reg [REC_W-1:0] forward_record_reg;
      reg [LANES-1:0] walk_here;
      reg [QUEUES-1:0] detach_here;
      reg [PUSHES-1:0] push_here;

      always @* begin : sort
        integer index;
        for (index = 0; index < LANES; index = index + 1) begin
          walk_here[index] = walk_request[index] &&
              (walk_addr[index*CELL_W+BANK_LSB+:BANK_W] == BANK_INDEX);
        end
        for (index = 0; index < QUEUES; index = index + 1) begin
          detach_here[index] = detach_request[index] &&
              (detach_addr[index*CELL_W+BANK_LSB+:BANK_W] == BANK_INDEX);
        end
        for (index = 0; index < PUSHES; index = index + 1) begin
          push_here[index] = push[index] &&
              (push_cell[index*CELL_W+BANK_LSB+:BANK_W] == BANK_INDEX);
        end
      end

      // a bank above the room limit writes first, so room returns within a few cycles
      wire drain = (queue_count_reg > ROOM_LIMIT);
      wire walk_any = |walk_here;
      wire detach_any = |detach_here;
      wire [QUEUES-1:0] detach_pick;
      wire [LANES-1:0] walk_pick;

      sbm_link_arbiter #(
          .CLIENTS(QUEUES)
      ) u_detach_arbiter (
          .clk    (clk),
          .rst_n  (rst_n),
          .request(detach_here & {QUEUES{!drain && !(walk_any && turn_walk_reg)}}),
          .grant  (detach_pick)
      );

      // the walkers and the head advances alternate when both wait
      wire walk_take = walk_any && !drain && (turn_walk_reg || !detach_any);
      wire read = walk_take || (detach_any && !drain);

      sbm_link_arbiter #(
          .CLIENTS(LANES)
      ) u_walk_arbiter (
          .clk    (clk),
          .rst_n  (rst_n),
          .request(walk_here & {LANES{walk_take}}),
          .grant  (walk_pick)
      );

      assign bank_detach_grant[bank*QUEUES+:QUEUES] = detach_pick;
      assign bank_walk_grant[bank*LANES+:LANES] = walk_pick;

      reg [ROW_W-1:0] read_row;

      always @* begin : address
        integer queue;
        integer lane;
        read_row = {ROW_W{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          read_row = read_row | (walk_row[lane*ROW_W+:ROW_W] & {ROW_W{walk_pick[lane]}});
        end
        for (queue = 0; queue < QUEUES; queue = queue + 1) begin
          read_row = read_row | (detach_row[queue*ROW_W+:ROW_W] & {ROW_W{detach_pick[queue]}});
        end
      end

      // a queued write to the row read is forwarded, the newest one last
      reg forward;
      reg [REC_W-1:0] forward_record;

      always @* begin : newest
        integer age;
        reg [PTR_W-1:0] slot;
        forward = 1'b0;
        forward_record = queue_record_reg[queue_head_reg];
        for (age = 0; age < WRITE_DEPTH; age = age + 1) begin
          slot = queue_head_reg + age[PTR_W-1:0];
          if ((age < queue_count_reg) && (queue_row_reg[slot] == read_row)) begin
            forward = 1'b1;
            forward_record = queue_record_reg[slot];
          end
        end
      end

      // reads go first unless the bank drains
      wire pop = (queue_count_reg != {COUNT_W{1'b0}}) && !read;

      reg [PTR_W-1:0] push_slot[0:PUSHES-1];
      reg [COUNT_W-1:0] push_count;

      always @* begin : slots
        integer index;
        reg [PTR_W-1:0] slot;
        slot = queue_tail_reg;
        push_count = {COUNT_W{1'b0}};
        for (index = 0; index < PUSHES; index = index + 1) begin
          push_slot[index] = slot;
          slot = slot + {{(PTR_W - 1) {1'b0}}, push_here[index]};
          push_count = push_count + {{(COUNT_W - 1) {1'b0}}, push_here[index]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          queue_head_reg  <= {PTR_W{1'b0}};
          queue_tail_reg  <= {PTR_W{1'b0}};
          queue_count_reg <= {COUNT_W{1'b0}};
          turn_walk_reg   <= 1'b0;
          forward_reg     <= 1'b0;
        end else begin
          queue_tail_reg <= queue_tail_reg + push_count[PTR_W-1:0];
          if (pop) queue_head_reg <= queue_head_reg + 1'b1;
          queue_count_reg <= queue_count_reg + push_count - {{(COUNT_W - 1) {1'b0}}, pop};
          if (walk_any && detach_any && !drain) turn_walk_reg <= !walk_take;
          forward_reg <= read && forward;
        end
      end

      always @(posedge clk) begin : fill
        integer index;
        for (index = 0; index < PUSHES; index = index + 1) begin
          if (push_here[index]) begin
            queue_row_reg[push_slot[index]] <= push_row[index*ROW_W+:ROW_W];
            queue_record_reg[push_slot[index]] <= push_record[index*REC_W+:REC_W];
          end
        end
        if (read) forward_record_reg <= forward_record;
      end

      wire [REC_W-1:0] ram_read_data;

      sbm_ram_sp #(
          .WIDTH(REC_W),
          .DEPTH(1 << ROW_W)
      ) u_ram (
          .clk       (clk),
          .enable    (read || pop),
          .write     (!read),
          .addr      (read ? read_row : queue_row_reg[queue_head_reg]),
          .write_data(queue_record_reg[queue_head_reg]),
          .read_data (ram_read_data)
      );

      assign bank_room[bank] = (queue_count_reg <= ROOM_LIMIT);
      assign bank_count[bank*COUNT_W+:COUNT_W] = queue_count_reg;
      assign bank_push_count[bank*COUNT_W+:COUNT_W] = push_count;
      assign bank_read_data[bank*REC_W+:REC_W] = forward_reg ? forward_record_reg : ram_read_data;
    end
  endgenerate

  // grants, and each walker's data from the bank it was granted on
  reg [QUEUES-1:0] detach_granted;
  reg [ LANES-1:0] walk_granted;

  always @* begin : collect
    integer index;
    detach_granted = {QUEUES{1'b0}};
    walk_granted   = {LANES{1'b0}};
    for (index = 0; index < BANKS; index = index + 1) begin
      detach_granted = detach_granted | bank_detach_grant[index*QUEUES+:QUEUES];
      walk_granted   = walk_granted | bank_walk_grant[index*LANES+:LANES];
    end
  end

  generate
    for (entry = 0; entry < LANES; entry = entry + 1) begin : g_walk_data
      reg [BANKS-1:0] bank_reg;
      reg [BANKS-1:0] bank_grant;
      reg [REC_W-1:0] gather;

      always @* begin : pick
        integer index;
        gather = {REC_W{1'b0}};
        for (index = 0; index < BANKS; index = index + 1) begin
          bank_grant[index] = bank_walk_grant[index*LANES+entry];
          gather = gather | (bank_read_data[index*REC_W+:REC_W] & {REC_W{bank_reg[index]}});
        end
      end

      always @(posedge clk) begin
        if (!rst_n) bank_reg <= {BANKS{1'b0}};
        else bank_reg <= bank_grant;
      end

      assign walk_data[entry*REC_W+:REC_W] = gather;
    end
  endgenerate

  assign detach_grant = detach_granted;
  assign walk_grant = walk_granted;
  assign write_room = &bank_room;
  assign read_data = bank_read_data;

endmodule
