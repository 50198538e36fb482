module tb_fifo_sva;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // a power-of-two and an odd depth
  logic       push_small;
  logic [3:0] push_data_small;
  logic       pop_small;
  logic [3:0] pop_data_small;
  logic       empty_small;
  logic       full_small;
  logic [2:0] count_small;

  logic       push_odd;
  logic [7:0] push_data_odd;
  logic       pop_odd;
  logic [7:0] pop_data_odd;
  logic       empty_odd;
  logic       full_odd;
  logic [2:0] count_odd;

  sbm_fifo #(
      .WIDTH(4),
      .DEPTH(4)
  ) u_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_small),
      .push_data(push_data_small),
      .pop      (pop_small),
      .pop_data (pop_data_small),
      .empty    (empty_small),
      .full     (full_small),
      .count    (count_small)
  );

  sbm_fifo #(
      .WIDTH(8),
      .DEPTH(5)
  ) u_odd (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_odd),
      .push_data(push_data_odd),
      .pop      (pop_odd),
      .pop_data (pop_data_odd),
      .empty    (empty_odd),
      .full     (full_odd),
      .count    (count_odd)
  );

  // random traffic with a changing push bias and the odd reset
  initial begin
    int bias;
    rst_n = 1'b0;
    {push_small, pop_small, push_odd, pop_odd} = '0;
    push_data_small = '0;
    push_data_odd = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    bias = 50;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) bias = 20 + $urandom_range(60);
      rst_n <= ($urandom_range(4999) != 0);
      push_small <= ($urandom_range(99) < bias);
      pop_small <= ($urandom_range(99) >= bias - 10);
      push_data_small <= 4'($urandom);
      push_odd <= ($urandom_range(99) < bias);
      pop_odd <= ($urandom_range(99) >= bias - 10);
      push_data_odd <= 8'($urandom);
      @(posedge clk);
    end

    // the checkers must have followed tokens through both queues
    if (u_small.u_fifo_sva.pairs_checked < 100 || u_odd.u_fifo_sva.pairs_checked < 100)
      $error(
          "fifo tokens checked: %0d and %0d, too few",
          u_small.u_fifo_sva.pairs_checked,
          u_odd.u_fifo_sva.pairs_checked
      );
    else
      $display(
          "fifo tokens checked: %0d and %0d pairs",
          u_small.u_fifo_sva.pairs_checked,
          u_odd.u_fifo_sva.pairs_checked
      );
    $finish;
  end

endmodule
