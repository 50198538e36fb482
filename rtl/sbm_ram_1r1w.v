module sbm_ram_1r1w #(
    parameter WIDTH = 8,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     read_enable,
    input  wire [$clog2(DEPTH)-1:0] read_addr,
    output reg  [        WIDTH-1:0] read_data,
    input  wire                     write_enable,
    input  wire [$clog2(DEPTH)-1:0] write_addr,
    input  wire [        WIDTH-1:0] write_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // a read of the address being written returns the old contents
  always @(posedge clk) begin
    if (read_enable) read_data <= mem[read_addr];
    if (write_enable) mem[write_addr] <= write_data;
  end

endmodule
