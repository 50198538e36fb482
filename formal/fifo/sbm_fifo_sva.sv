module sbm_fifo_sva #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic [WIDTH-1:0] pop_data,
    input logic             empty,
    input logic             full,
    input logic [CNT_W-1:0] count
);

  // token states
  localparam logic [1:0] TOKEN_IDLE = 2'd0;
  localparam logic [1:0] TOKEN_INSIDE = 2'd1;
  localparam logic [1:0] TOKEN_DONE = 2'd2;

  wire push_taken = push && (!full || pop);
  wire pop_taken = pop && !empty;

  // reference count
  logic [CNT_W-1:0] model_count;

  always_ff @(posedge clk) begin
    if (!rst_n) model_count <= '0;
    else model_count <= model_count + CNT_W'(push_taken) - CNT_W'(pop_taken);
  end

  // token choice, from a free-running LFSR in place of the proof's free inputs
  logic [15:0] lfsr;

  always_ff @(posedge clk) begin
    if (!rst_n) lfsr <= 16'hACE1;
    else lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  end

  wire mark_first = lfsr[0] && lfsr[3];
  wire mark_second = lfsr[1] && lfsr[5];

  // two tokens, the second pushed after the first, rearmed once both are out
  logic [1:0] first_state;
  logic [WIDTH-1:0] first_data;
  logic [CNT_W-1:0] first_ahead;
  logic [1:0] second_state;
  logic [WIDTH-1:0] second_data;
  logic [CNT_W-1:0] second_ahead;
  int unsigned pairs_checked = 0;

  wire first_push = push_taken && mark_first && first_state == TOKEN_IDLE;
  wire second_push = push_taken && mark_second && !first_push && first_state != TOKEN_IDLE &&
      second_state == TOKEN_IDLE;
  wire first_pop = pop_taken && first_state == TOKEN_INSIDE && first_ahead == '0;
  wire second_pop = pop_taken && second_state == TOKEN_INSIDE && second_ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_state  <= TOKEN_IDLE;
      first_data   <= '0;
      first_ahead  <= '0;
      second_state <= TOKEN_IDLE;
      second_data  <= '0;
      second_ahead <= '0;
    end else if (first_state == TOKEN_DONE && second_state == TOKEN_DONE) begin
      first_state   <= TOKEN_IDLE;
      second_state  <= TOKEN_IDLE;
      pairs_checked <= pairs_checked + 1;
    end else begin
      if (first_push) begin
        first_state <= TOKEN_INSIDE;
        first_data  <= push_data;
        first_ahead <= model_count - CNT_W'(pop_taken);
      end else if (first_pop) begin
        first_state <= TOKEN_DONE;
      end else if (first_state == TOKEN_INSIDE && pop_taken) begin
        first_ahead <= first_ahead - 1'b1;
      end

      if (second_push) begin
        second_state <= TOKEN_INSIDE;
        second_data  <= push_data;
        second_ahead <= model_count - CNT_W'(pop_taken);
      end else if (second_pop) begin
        second_state <= TOKEN_DONE;
      end else if (second_state == TOKEN_INSIDE && pop_taken) begin
        second_ahead <= second_ahead - 1'b1;
      end
    end
  end

  // count and flags
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count && count <= DEPTH);

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (model_count == '0));

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (model_count == CNT_W'(DEPTH)));

  // each token leaves once, with its data, in push order
  a_first_data :
  assert property (@(posedge clk) disable iff (!rst_n) first_pop |-> pop_data == first_data);

  a_second_data :
  assert property (@(posedge clk) disable iff (!rst_n) second_pop |-> pop_data == second_data);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) second_pop |-> first_state == TOKEN_DONE);

  a_first_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_state == TOKEN_INSIDE |-> first_ahead < model_count);

  a_second_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_state == TOKEN_INSIDE |-> second_ahead < model_count);

  a_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_state == TOKEN_INSIDE && second_state == TOKEN_INSIDE |-> first_ahead < second_ahead);

endmodule

bind sbm_fifo sbm_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .full     (full),
    .count    (count)
);
