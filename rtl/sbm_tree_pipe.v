`include "sbm_defs.vh"

module sbm_tree_pipe #(
    parameter NUM_CELLS = 65536,
    parameter CELL_W = $clog2(NUM_CELLS)
) (
    input wire clk,
    input wire rst_n,

    input  wire                        adm_valid,
    input  wire [    `SBM_QUEUE_W-1:0] adm_queue,
    input  wire [`SBM_PKT_CELLS_W-1:0] adm_cells,
    input  wire [      `SBM_LEN_W-1:0] adm_length,
    output wire                        request_afull_next,

    output wire [             1:0] tr_alloc_count,
    output wire [`SBM_QUEUE_W-1:0] tr_alloc_queue,
    input  wire [             1:0] fc_alloc_grant,
    input  wire [             1:0] fc_alloc_valid,
    input  wire [    2*CELL_W-1:0] fc_alloc_cell,

    output wire              m_wr_valid,
    input  wire              m_wr_ready,
    output wire [       1:0] m_wr_count,
    output wire [CELL_W-1:0] m_wr_cell0,
    output wire [CELL_W-1:0] m_wr_cell1,
    output wire              m_wr_last,

    input  wire                    lm_append_ready,
    output wire                    tr_append_valid,
    output wire [`SBM_QUEUE_W-1:0] tr_append_queue,
    output wire [  `SBM_LEN_W-1:0] tr_append_length
);

  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam LEN_W = `SBM_LEN_W;
  localparam REQUEST_W = QUEUE_W + CELLS_W + LEN_W;
  localparam INFO_W = QUEUE_W + LEN_W;
  localparam REQUEST_DEPTH = 16;
  localparam REQUEST_COUNT_W = 5;
  // admissions keep arriving for VERDICT_LATENCY + 1 cycles after a cycle without the flag,
  // through the flag register, the descriptor ready register and the decision pipeline
  localparam REQUEST_HEADROOM = `SBM_VERDICT_LATENCY + 1;
  localparam INFO_DEPTH = 8;
  localparam ADDR_DEPTH = 16;
  localparam ADDR_PTR_W = 4;
  localparam ADDR_COUNT_W = 5;
  localparam BEAT_NONE = 2'd0;
  localparam BEAT_ONE = 2'd1;
  localparam BEAT_TWO = 2'd2;

  // status read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       request_full;
  wire                       info_empty;
  wire [                3:0] info_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // request queue
  wire [      REQUEST_W-1:0] request_head;
  wire                       request_empty;
  wire [REQUEST_COUNT_W-1:0] request_count;
  wire                       request_pop;

  sbm_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(REQUEST_DEPTH)
  ) u_request_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (adm_valid),
      .push_data({adm_queue, adm_cells, adm_length}),
      .pop      (request_pop),
      .pop_data (request_head),
      .empty    (request_empty),
      .full     (request_full),
      .count    (request_count)
  );

  // the late pop only selects between two compares made without it
  wire [REQUEST_COUNT_W-1:0] request_count_pushed = request_count +
      {{(REQUEST_COUNT_W - 1) {1'b0}}, adm_valid};
  wire request_afull_kept = (request_count_pushed > (REQUEST_DEPTH - REQUEST_HEADROOM));
  wire request_afull_popped = (request_count_pushed > (REQUEST_DEPTH - REQUEST_HEADROOM + 1));

  assign request_afull_next = request_pop ? request_afull_popped : request_afull_kept;

  wire [     QUEUE_W-1:0] head_queue = request_head[REQUEST_W-1-:QUEUE_W];
  wire [     CELLS_W-1:0] head_cells = request_head[LEN_W+:CELLS_W];
  wire [       LEN_W-1:0] head_length = request_head[LEN_W-1:0];

  // cell requests for the head packet, two at most and only into reserved room
  reg  [     CELLS_W-1:0] granted_cells_reg;
  wire                    grant_first = (granted_cells_reg == {CELLS_W{1'b0}});
  wire [     CELLS_W-1:0] cells_left = head_cells - granted_cells_reg;

  wire                    info_full;
  wire [      INFO_W-1:0] info_head;
  wire                    info_pop;

  reg  [ADDR_COUNT_W-1:0] reserved_count_reg;
  wire [ADDR_COUNT_W-1:0] room = ADDR_DEPTH[ADDR_COUNT_W-1:0] - reserved_count_reg;
  wire                    request_open = !request_empty && (!grant_first || !info_full);
  wire                    want_two = (cells_left > 1) && (room > 1);
  wire                    want_one = (room != {ADDR_COUNT_W{1'b0}});

  assign tr_alloc_count = !request_open ? BEAT_NONE : want_two ? BEAT_TWO :
      want_one ? BEAT_ONE : BEAT_NONE;
  assign tr_alloc_queue = head_queue;

  wire alloc_taken = (fc_alloc_grant != BEAT_NONE);
  wire left_one = (cells_left == {{(CELLS_W - 1) {1'b0}}, 1'b1});
  wire left_two = (cells_left == {{(CELLS_W - 2) {1'b0}}, BEAT_TWO});
  wire grant_last = (fc_alloc_grant == BEAT_ONE && left_one) ||
      (fc_alloc_grant == BEAT_TWO && left_two);
  assign request_pop = grant_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      granted_cells_reg <= {CELLS_W{1'b0}};
    end else if (alloc_taken) begin
      granted_cells_reg <= grant_last ? {CELLS_W{1'b0}} :
          granted_cells_reg + {{(CELLS_W - 2) {1'b0}}, fc_alloc_grant};
    end
  end

  // packet info for beats, queued at the first grant
  sbm_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (alloc_taken && grant_first),
      .push_data({head_queue, head_length}),
      .pop      (info_pop),
      .pop_data (info_head),
      .empty    (info_empty),
      .full     (info_full),
      .count    (info_count)
  );

  // address queue: slots are reserved with their last-cell flag at the grant and filled in
  // grant order when the cells arrive
  reg [CELL_W-1:0] addr_cell_reg[0:ADDR_DEPTH-1];
  reg [ADDR_DEPTH-1:0] addr_last_reg;
  reg [ADDR_PTR_W-1:0] addr_read_reg;
  reg [ADDR_PTR_W-1:0] addr_reserve_reg;
  reg [ADDR_PTR_W-1:0] addr_fill_reg;
  reg [ADDR_COUNT_W-1:0] addr_count_reg;

  wire [ADDR_PTR_W-1:0] addr_next = addr_read_reg + 1'b1;
  wire [CELL_W-1:0] entry0_cell = addr_cell_reg[addr_read_reg];
  wire [CELL_W-1:0] entry1_cell = addr_cell_reg[addr_next];
  wire entry0_last = addr_last_reg[addr_read_reg];
  wire entry1_last = addr_last_reg[addr_next];
  wire [ADDR_COUNT_W-1:0] delivered = {{(ADDR_COUNT_W - 1) {1'b0}}, fc_alloc_valid[0]} +
      {{(ADDR_COUNT_W - 1) {1'b0}}, fc_alloc_valid[1]};

  // beat register
  reg beat_valid_reg;
  reg [1:0] beat_count_reg;
  reg [CELL_W-1:0] beat_cell0_reg;
  reg [CELL_W-1:0] beat_cell1_reg;
  reg beat_last_reg;
  reg [QUEUE_W-1:0] beat_queue_reg;
  reg [LEN_W-1:0] beat_length_reg;

  // the link memory lowers its ready only after one of these appends
  assign m_wr_valid = beat_valid_reg && lm_append_ready;
  wire handshake = m_wr_valid && m_wr_ready;

  wire beat_load = (!beat_valid_reg || handshake) && (addr_count_reg != {ADDR_COUNT_W{1'b0}});
  wire beat_pair = (addr_count_reg > 1) && !entry0_last;
  wire beat_ends = beat_pair ? entry1_last : entry0_last;
  wire [ADDR_COUNT_W-1:0] beat_take = beat_pair ? 5'd2 : 5'd1;
  wire [ADDR_COUNT_W-1:0] consumed = beat_load ? beat_take : {ADDR_COUNT_W{1'b0}};

  assign info_pop = beat_load && beat_ends;

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_read_reg      <= {ADDR_PTR_W{1'b0}};
      addr_reserve_reg   <= {ADDR_PTR_W{1'b0}};
      addr_fill_reg      <= {ADDR_PTR_W{1'b0}};
      addr_count_reg     <= {ADDR_COUNT_W{1'b0}};
      reserved_count_reg <= {ADDR_COUNT_W{1'b0}};
      addr_last_reg      <= {ADDR_DEPTH{1'b0}};
    end else begin
      if (alloc_taken) begin
        addr_reserve_reg <= addr_reserve_reg + {{(ADDR_PTR_W - 2) {1'b0}}, fc_alloc_grant};
        if (fc_alloc_grant == BEAT_TWO) begin
          addr_last_reg[addr_reserve_reg]      <= 1'b0;
          addr_last_reg[addr_reserve_reg+1'b1] <= grant_last;
        end else begin
          addr_last_reg[addr_reserve_reg] <= grant_last;
        end
      end
      addr_fill_reg <= addr_fill_reg + delivered[ADDR_PTR_W-1:0];
      if (beat_load) addr_read_reg <= addr_read_reg + beat_take[ADDR_PTR_W-1:0];
      addr_count_reg <= addr_count_reg + delivered - consumed;
      reserved_count_reg <= reserved_count_reg + {{(ADDR_COUNT_W - 2) {1'b0}}, fc_alloc_grant} -
          consumed;
    end
  end

  // address storage needs no reset
  always @(posedge clk) begin
    if (fc_alloc_valid[0]) addr_cell_reg[addr_fill_reg] <= fc_alloc_cell[CELL_W-1:0];
    if (fc_alloc_valid[1]) addr_cell_reg[addr_fill_reg+1'b1] <= fc_alloc_cell[2*CELL_W-1:CELL_W];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg  <= 1'b0;
      beat_count_reg  <= BEAT_ONE;
      beat_cell0_reg  <= {CELL_W{1'b0}};
      beat_cell1_reg  <= {CELL_W{1'b0}};
      beat_last_reg   <= 1'b0;
      beat_queue_reg  <= {QUEUE_W{1'b0}};
      beat_length_reg <= {LEN_W{1'b0}};
    end else if (beat_load) begin
      beat_valid_reg  <= 1'b1;
      beat_count_reg  <= beat_pair ? BEAT_TWO : BEAT_ONE;
      beat_cell0_reg  <= entry0_cell;
      beat_cell1_reg  <= beat_pair ? entry1_cell : {CELL_W{1'b0}};
      beat_last_reg   <= beat_ends;
      beat_queue_reg  <= info_head[INFO_W-1-:QUEUE_W];
      beat_length_reg <= info_head[LEN_W-1:0];
    end else if (handshake) begin
      beat_valid_reg <= 1'b0;
    end
  end

  assign m_wr_count = beat_count_reg;
  assign m_wr_cell0 = beat_cell0_reg;
  assign m_wr_cell1 = beat_cell1_reg;
  assign m_wr_last = beat_last_reg;

  assign tr_append_valid = handshake;
  assign tr_append_queue = beat_queue_reg;
  assign tr_append_length = beat_length_reg;

endmodule
