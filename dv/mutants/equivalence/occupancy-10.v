module occupancy_retire #(
    parameter NUM_CELLS = 65536
) (
    input  wire [       NW-1:0] count,
    input  wire [REPORTS_W-1:0] unreported,
    output reg  [REPORTS_W-1:0] retired
);

  localparam NW = $clog2(NUM_CELLS) + 1;
  localparam REPORTS_W = 3;

  always @* begin : retire
    integer batch;
    reg [NW-1:0] counts;
    batch  = 0;
    counts = count;
    @LINE@
        counts[batch*NW+:REPORTS_W] : unreported;
  end

endmodule
