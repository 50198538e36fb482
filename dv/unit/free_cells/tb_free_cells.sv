module tb_free_cells;

  logic clk = 1'b0;
  logic small_done;
  logic large_done;
  logic rate_done;
  int   small_passed;
  int   small_failed;
  int   large_passed;
  int   large_failed;
  int   rate_passed;
  int   rate_failed;

  always #5 clk = ~clk;

  tb_free_cells_bench #(
      .NUM_CELLS(256)
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .passed(small_passed),
      .failed(small_failed)
  );

  tb_free_cells_bench #(
      .NUM_CELLS(1024)
  ) u_large (
      .clk   (clk),
      .done  (large_done),
      .passed(large_passed),
      .failed(large_failed)
  );

  tb_free_cells_bench #(
      .NUM_CELLS  (4096),
      .CHECK_RATES(1'b1)
  ) u_rate (
      .clk   (clk),
      .done  (rate_done),
      .passed(rate_passed),
      .failed(rate_failed)
  );

  initial begin
    fork
      wait (small_done && large_done && rate_done);
      begin
        #50ms;
        $error("timeout");
      end
    join_any
    $display(
        "%0d passed, %0d failed", small_passed + large_passed + rate_passed,
        small_failed + large_failed + rate_failed + ((small_done && large_done && rate_done) ? 0 : 1));
    if (small_failed + large_failed + rate_failed != 0 || !(small_done && large_done && rate_done))
      $fatal(1, "free-cell unit test failed");
    $finish;
  end

endmodule
