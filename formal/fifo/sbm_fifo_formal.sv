module sbm_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             mark_first,
    input logic             mark_second
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  // token states
  localparam logic [1:0] TOKEN_IDLE = 2'd0;
  localparam logic [1:0] TOKEN_INSIDE = 2'd1;
  localparam logic [1:0] TOKEN_DONE = 2'd2;

  logic [WIDTH-1:0] pop_data;
  logic             empty;
  logic             full;
  logic [CNT_W-1:0] count;

  sbm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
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

  // reset in the first cycle
  logic init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @* begin
    if (init_reg) assume (!rst_n);
  end

  wire push_taken = push && (!full || pop);
  wire pop_taken = pop && !empty;

  // reference count
  logic [CNT_W-1:0] model_count;

  always @(posedge clk) begin
    if (!rst_n) model_count <= '0;
    else model_count <= model_count + CNT_W'(push_taken) - CNT_W'(pop_taken);
  end

  // two symbolic tokens, the second pushed after the first
  logic [1:0] first_state;
  logic [WIDTH-1:0] first_data;
  logic [CNT_W-1:0] first_ahead;
  logic [1:0] second_state;
  logic [WIDTH-1:0] second_data;
  logic [CNT_W-1:0] second_ahead;

  wire first_push = push_taken && mark_first && first_state == TOKEN_IDLE;
  wire second_push = push_taken && mark_second && !first_push && first_state != TOKEN_IDLE &&
      second_state == TOKEN_IDLE;
  wire first_pop = pop_taken && first_state == TOKEN_INSIDE && first_ahead == '0;
  wire second_pop = pop_taken && second_state == TOKEN_INSIDE && second_ahead == '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_state  <= TOKEN_IDLE;
      first_data   <= '0;
      first_ahead  <= '0;
      second_state <= TOKEN_IDLE;
      second_data  <= '0;
      second_ahead <= '0;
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

  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      // count and flags
      assert (count == model_count);
      assert (count <= DEPTH);
      assert (empty == (model_count == '0));
      assert (full == (model_count == CNT_W'(DEPTH)));

      // each token leaves once, with its data, in push order
      if (first_pop) assert (pop_data == first_data);
      if (second_pop) assert (pop_data == second_data);
      if (second_pop) assert (first_state == TOKEN_DONE);
      if (first_state == TOKEN_INSIDE) assert (first_ahead < model_count);
      if (second_state == TOKEN_INSIDE) assert (second_ahead < model_count);
      if (second_state == TOKEN_INSIDE && first_state == TOKEN_INSIDE)
        assert (first_ahead < second_ahead);
    end
  end

endmodule
