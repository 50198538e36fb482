module occupancy_limit #(
    parameter NUM_CELLS = 65536
) (
    input  wire [NW-1:0] below,
    input  wire [NW-1:0] left,
    output reg  [NW-1:0] cells
);

  localparam NW = $clog2(NUM_CELLS) + 1;

  always @* begin
    cells = below;
    @LINE@
  end

endmodule
