module sbm_ram_sp #(
    parameter WIDTH = 8,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     enable,
    input  wire                     write,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] write_data,
    output reg  [        WIDTH-1:0] read_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // read returns the old contents on a write cycle, like the macros
  always @(posedge clk) begin
    if (enable) begin
      if (write) mem[addr] <= write_data;
      else read_data <= mem[addr];
    end
  end

endmodule
