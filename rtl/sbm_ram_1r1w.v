module sbm_ram_1r1w #(
    parameter WIDTH = 8,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     read_enable,
    input  wire [$clog2(DEPTH)-1:0] read_addr,
    output wire [        WIDTH-1:0] read_data,
    input  wire                     write_enable,
    input  wire [$clog2(DEPTH)-1:0] write_addr,
    input  wire [        WIDTH-1:0] write_data
);

  localparam ADDR_W = $clog2(DEPTH);

  // arrays above this size are refused as flops by the synthesis flow
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACROS = (WIDTH * DEPTH) > FLOP_MAX_BITS;

  // Narrow entries are packed several to a macro word and written through the bit
  // mask, which keeps the macro count down for deep, narrow arrays.
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam LANES = (WIDTH > 32) ? 1 : (WIDTH > 16) ? 2 : (WIDTH > 8) ? 4 : (WIDTH > 4) ? 8 :
      (WIDTH > 2) ? 16 : (WIDTH > 1) ? 32 : 64;
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 0;
  localparam WORD_ADDR_W = ADDR_W - LANE_W;
  localparam WORDS = (DEPTH + LANES - 1) / LANES;
  localparam ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (LANES * WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WIDE_W = COLUMNS * MACRO_WIDTH;
  localparam PACKED_W = LANES * WIDTH;
  localparam FULL_ADDR_W = MACRO_ADDR_W + ROW_W;

  genvar row;
  genvar column;
  genvar lane;

  generate
    if (!USE_MACROS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] read_data_reg;

      // a read of the address being written returns the old contents
      always @(posedge clk) begin
        if (read_enable) read_data_reg <= mem[read_addr];
        if (write_enable) mem[write_addr] <= write_data;
      end

      assign read_data = read_data_reg;
    end else begin : g_macros
      wire [FULL_ADDR_W-1:0] full_read_addr;
      wire [FULL_ADDR_W-1:0] full_write_addr;
      wire [LANES-1:0] read_lane;
      wire [LANES-1:0] write_lane;
      wire [WIDE_W-1:0] wide_write_data;
      wire [WIDE_W-1:0] wide_write_mask;
      wire [ROWS-1:0] read_row;
      wire [ROWS-1:0] write_row;
      wire [ROWS*WIDE_W-1:0] row_read_data;
      reg [ROWS-1:0] read_rows_reg;
      reg [LANES-1:0] read_lanes_reg;
      reg [WIDE_W-1:0] wide_read_data;
      reg [WIDTH-1:0] lane_read_data;
      reg [WIDTH-1:0] hold_data_reg;
      integer i;

      // word address and lane
      assign full_read_addr[WORD_ADDR_W-1:0]  = read_addr[ADDR_W-1:LANE_W];
      assign full_write_addr[WORD_ADDR_W-1:0] = write_addr[ADDR_W-1:LANE_W];
      if (FULL_ADDR_W > WORD_ADDR_W) begin : g_addr_pad
        assign full_read_addr[FULL_ADDR_W-1:WORD_ADDR_W]  = {(FULL_ADDR_W - WORD_ADDR_W) {1'b0}};
        assign full_write_addr[FULL_ADDR_W-1:WORD_ADDR_W] = {(FULL_ADDR_W - WORD_ADDR_W) {1'b0}};
      end

      if (LANES > 1) begin : g_lane_decode
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          localparam [LANE_W-1:0] LANE_INDEX = lane;

          assign read_lane[lane]  = read_addr[LANE_W-1:0] == LANE_INDEX;
          assign write_lane[lane] = write_addr[LANE_W-1:0] == LANE_INDEX;
        end
      end else begin : g_one_lane
        assign read_lane  = 1'b1;
        assign write_lane = 1'b1;
      end

      // write data copied to every lane, masked to the addressed one
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_data
        assign wide_write_data[lane*WIDTH+:WIDTH] = write_data;
        assign wide_write_mask[lane*WIDTH+:WIDTH] = {WIDTH{write_lane[lane]}};
      end
      if (WIDE_W > PACKED_W) begin : g_data_pad
        wire [WIDE_W-PACKED_W-1:0] unused_read_bits = wide_read_data[WIDE_W-1:PACKED_W];
        assign wide_write_data[WIDE_W-1:PACKED_W] = {(WIDE_W - PACKED_W) {1'b0}};
        assign wide_write_mask[WIDE_W-1:PACKED_W] = {(WIDE_W - PACKED_W) {1'b0}};
      end

      // macro array, rows in depth and columns in width
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;

        assign read_row[row] = read_enable &&
            (full_read_addr[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_INDEX);
        assign write_row[row] = write_enable &&
            (full_write_addr[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (read_row[row]),
              .raddr_in (full_read_addr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_read_data[row*WIDE_W+column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (write_row[row]),
              .waddr_in (full_write_addr[MACRO_ADDR_W-1:0]),
              .wdata_in (wide_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wide_write_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // row and lane select
      always @(*) begin
        wide_read_data = {WIDE_W{1'b0}};
        for (i = 0; i < ROWS; i = i + 1) begin
          wide_read_data = wide_read_data |
              (row_read_data[i*WIDE_W+:WIDE_W] & {WIDE_W{read_rows_reg[i]}});
        end
        lane_read_data = {WIDTH{1'b0}};
        for (i = 0; i < LANES; i = i + 1) begin
          lane_read_data = lane_read_data |
              (wide_read_data[i*WIDTH+:WIDTH] & {WIDTH{read_lanes_reg[i]}});
        end
      end

      // the macro outputs are undefined after an idle cycle, so the last read is held here
      always @(posedge clk) begin
        read_rows_reg <= read_row;
        if (read_enable) read_lanes_reg <= read_lane;
        if (|read_rows_reg) hold_data_reg <= lane_read_data;
      end

      assign read_data = (|read_rows_reg) ? lane_read_data : hold_data_reg;
    end
  endgenerate

endmodule
