module sbm_link_arbiter #(
    parameter CLIENTS = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [CLIENTS-1:0] request,
    output wire [CLIENTS-1:0] grant
);

  // clients above the last grant go first
  reg  [CLIENTS-1:0] above_reg;

  wire [CLIENTS-1:0] masked = request & above_reg;
  wire [CLIENTS-1:0] masked_grant = masked & (~masked + 1'b1);
  wire [CLIENTS-1:0] plain_grant = request & (~request + 1'b1);

  assign grant = (|masked) ? masked_grant : plain_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {CLIENTS{1'b1}};
    end else if (|request) begin
      above_reg <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
