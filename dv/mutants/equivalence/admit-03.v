module admit_take #(
    parameter WW = 19
) (
    input  wire [WW-1:0] offer,
    input  wire [WW-1:0] rest,
    output reg  [WW-1:0] part
);

  always @* begin
    @LINE@
  end

endmodule
