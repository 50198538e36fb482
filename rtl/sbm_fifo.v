module sbm_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push,
    input  wire [          WIDTH-1:0] push_data,
    input  wire                       pop,
    output wire [          WIDTH-1:0] pop_data,
    output wire                       empty,
    output wire                       full,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);

  localparam SLOTS = 1 << PTR_W;

  // storage rounded up to a power of two so every pointer value indexes a slot
  reg [WIDTH-1:0] store_reg[0:SLOTS-1];
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [CNT_W-1:0] count_reg;

  wire do_push = push && (!full || pop);
  wire do_pop = pop && !empty;

  assign empty = (count_reg == {CNT_W{1'b0}});
  assign full = (count_reg == DEPTH[CNT_W-1:0]);
  assign count = count_reg;
  assign pop_data = store_reg[rd_ptr_reg];

  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] ptr;
    begin
      if (ptr == DEPTH[PTR_W-1:0] - 1'b1) ptr_inc = {PTR_W{1'b0}};
      else ptr_inc = ptr + 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (do_push) wr_ptr_reg <= ptr_inc(wr_ptr_reg);
      if (do_pop) rd_ptr_reg <= ptr_inc(rd_ptr_reg);
      if (do_push && !do_pop) count_reg <= count_reg + 1'b1;
      else if (do_pop && !do_push) count_reg <= count_reg - 1'b1;
    end
  end

  // data storage needs no reset
  always @(posedge clk) begin
    if (do_push) store_reg[wr_ptr_reg] <= push_data;
  end

endmodule
