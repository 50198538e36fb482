module occupancy_retire #(
    parameter NUM_CELLS = 65536
) (
    input  wire [NW-1:0] count,
    input  wire [NW-1:0] unreported,
    output reg  [NW-1:0] retired
);

  localparam NW = $clog2(NUM_CELLS) + 1;

  always @* begin : retire
    integer batch;
    reg [NW-1:0] batch_count_next;
    batch = 0;
    batch_count_next = count;
    @LINE@
        batch_count_next[batch*NW+:NW] : unreported;
  end

endmodule
