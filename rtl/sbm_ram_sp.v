module sbm_ram_sp #(
    parameter WIDTH = 8,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     enable,
    input  wire                     write,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] write_data,
    output wire [        WIDTH-1:0] read_data
);

  localparam ADDR_W = $clog2(DEPTH);

  // arrays above this size are refused as flops by the synthesis flow
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACROS = (WIDTH * DEPTH) > FLOP_MAX_BITS;

  // macro tiling
  localparam SMALL_MACRO = DEPTH <= 256;
  localparam MACRO_DEPTH = SMALL_MACRO ? 256 : 2048;
  localparam MACRO_WIDTH = SMALL_MACRO ? 32 : 39;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WIDE_W = COLUMNS * MACRO_WIDTH;
  localparam FULL_ADDR_W = MACRO_ADDR_W + ROW_W;

  genvar row;
  genvar column;

  generate
    if (!USE_MACROS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] read_data_reg;

      // read returns the old contents on a write cycle, like the macros
      always @(posedge clk) begin
        if (enable) begin
          if (write) mem[addr] <= write_data;
          else read_data_reg <= mem[addr];
        end
      end

      assign read_data = read_data_reg;
    end else begin : g_macros
      wire [FULL_ADDR_W-1:0] full_addr;
      wire [WIDE_W-1:0] wide_write_data;
      wire [ROWS-1:0] row_enable;
      wire [ROWS*WIDE_W-1:0] row_read_data;
      reg [ROWS-1:0] read_rows_reg;
      reg [WIDE_W-1:0] wide_read_data;
      reg [WIDTH-1:0] hold_data_reg;
      integer i;

      // address and data padding
      assign full_addr[ADDR_W-1:0] = addr;
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
        assign full_addr[FULL_ADDR_W-1:ADDR_W] = {(FULL_ADDR_W - ADDR_W) {1'b0}};
      end

      assign wide_write_data[WIDTH-1:0] = write_data;
      if (WIDE_W > WIDTH) begin : g_data_pad
        wire [WIDE_W-WIDTH-1:0] unused_read_bits = wide_read_data[WIDE_W-1:WIDTH];
        assign wide_write_data[WIDE_W-1:WIDTH] = {(WIDE_W - WIDTH) {1'b0}};
      end

      // macro array, rows in depth and columns in width
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;

        assign row_enable[row] = enable && (full_addr[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (SMALL_MACRO) begin : g_small
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (write),
                .addr_in(full_addr[MACRO_ADDR_W-1:0]),
                .wd_in  (wide_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_read_data[row*WIDE_W+column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_large
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (write),
                .addr_in(full_addr[MACRO_ADDR_W-1:0]),
                .wd_in  (wide_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_read_data[row*WIDE_W+column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // row select
      always @(*) begin
        wide_read_data = {WIDE_W{1'b0}};
        for (i = 0; i < ROWS; i = i + 1) begin
          wide_read_data = wide_read_data |
              (row_read_data[i*WIDE_W+:WIDE_W] & {WIDE_W{read_rows_reg[i]}});
        end
      end

      // the macro outputs are undefined after a write or an idle cycle, so the last
      // read is held here
      always @(posedge clk) begin
        read_rows_reg <= write ? {ROWS{1'b0}} : row_enable;
        if (|read_rows_reg) hold_data_reg <= wide_read_data[WIDTH-1:0];
      end

      assign read_data = (|read_rows_reg) ? wide_read_data[WIDTH-1:0] : hold_data_reg;
    end
  endgenerate

endmodule
