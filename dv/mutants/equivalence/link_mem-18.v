module link_mem_unlink_select #(
    parameter LANES = 4,
    parameter REC_W = 8
) (
    input  wire [      LANES-1:0] walk_unlink,
    input  wire [LANES*REC_W-1:0] walk_pred_record,
    input  wire [      LANES-1:0] walk_succ_valid,
    output wire [      REC_W-1:0] seen_pred_record,
    output wire                   seen_succ_valid
);

  integer i;
  reg [REC_W-1:0] unlink_pred_record;
  reg unlink_succ_valid;
  wire unlink = |walk_unlink;

  always @* begin
    unlink_pred_record = {REC_W{1'b0}};
    @LINE@
    for (i = 0; i < LANES; i = i + 1) begin
      if (walk_unlink[i]) begin
        unlink_pred_record = walk_pred_record[i*REC_W+:REC_W];
        unlink_succ_valid  = walk_succ_valid[i];
      end
    end
  end

  // sbm_link_queues reads both only in a cycle with an unlink
  assign seen_pred_record = unlink ? unlink_pred_record : {REC_W{1'b0}};
  assign seen_succ_valid = unlink && unlink_succ_valid;

endmodule
