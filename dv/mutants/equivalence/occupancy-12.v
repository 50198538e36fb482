`include "sbm_defs.vh"

module occupancy_window_count (
    input  wire [`SBM_TRACK_COUNT_W-1:0] track_count_next,
    output reg  [`SBM_WINDOW_COUNT_W-1:0] count_next
);

  localparam ENTRIES = `SBM_WINDOW_PACKETS;
  localparam TRACK_COUNT_W = `SBM_TRACK_COUNT_W;
  localparam COUNT_W = `SBM_WINDOW_COUNT_W;
  localparam [TRACK_COUNT_W-1:0] FULL_WINDOW = ENTRIES;

  always @* begin
    @LINE@
    else count_next = track_count_next[COUNT_W-1:0];
  end

endmodule
