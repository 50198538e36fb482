`include "sbm_defs.vh"

module admit_cap #(
    parameter DW = `SBM_DELTA_W
) (
    input  wire signed [DW-1:0] least,
    output reg signed  [DW-1:0] capped
);

  localparam [DW-1:0] MAX_CELLS = `SBM_MAX_CELLS;

  always @* begin
    capped = least;
    if (least < $signed({DW{1'b0}})) capped = {DW{1'b0}};
    @LINE@
  end

endmodule
