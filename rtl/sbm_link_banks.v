`include "sbm_defs.vh"

module sbm_link_banks #(
    parameter CELL_W  = 16,
    parameter RUN_W   = `SBM_RUN_W(CELL_W),
    parameter BANK_W  = `SBM_LINK_BANK_W(CELL_W),
    parameter WRITERS = 4,
    parameter READERS = 12
) (
    input wire clk,
    input wire rst_n,

    input  wire [         WRITERS+READERS-1:0] request,
    input  wire [(WRITERS+READERS)*CELL_W-1:0] request_addr,
    input  wire [           WRITERS*RUN_W-1:0] write_data,
    output wire [         WRITERS+READERS-1:0] grant,

    output wire [      READERS-1:0] read_valid,
    output wire [READERS*RUN_W-1:0] read_data
);

  localparam CLIENTS = WRITERS + READERS;
  localparam BANKS = 1 << BANK_W;
  localparam ROW_W = CELL_W - BANK_W;
  localparam CHUNK_SHIFT = `SBM_CHUNK_SHIFT;

  // requests by bank, which the low chunk bits of the address select
  reg [CLIENTS-1:0] bank_request[0:BANKS-1];

  always @* begin : sort
    integer bank_index;
    integer client;
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      for (client = 0; client < CLIENTS; client = client + 1) begin
        bank_request[bank_index][client] = request[client] &&
            (request_addr[client*CELL_W+CHUNK_SHIFT+:BANK_W] == bank_index[BANK_W-1:0]);
      end
    end
  end

  // row of every request inside its bank
  wire [CLIENTS*ROW_W-1:0] request_row;

  genvar entry;
  generate
    for (entry = 0; entry < CLIENTS; entry = entry + 1) begin : g_row
      // the bank bits are left out of the row
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CELL_W-1:0] address = request_addr[entry*CELL_W+:CELL_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign request_row[entry*ROW_W+:ROW_W] = `SBM_LINK_ROW(address, CELL_W, BANK_W);
    end
  endgenerate

  wire [BANKS*CLIENTS-1:0] bank_grant;
  wire [  BANKS*RUN_W-1:0] bank_read_data;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [CLIENTS-1:0] granted = bank_grant[bank*CLIENTS+:CLIENTS];
      reg write;
      reg [ROW_W-1:0] row;
      reg [RUN_W-1:0] data;

      sbm_link_arbiter #(
          .CLIENTS(CLIENTS)
      ) u_arbiter (
          .clk    (clk),
          .rst_n  (rst_n),
          .request(bank_request[bank]),
          .grant  (bank_grant[bank*CLIENTS+:CLIENTS])
      );

      // one-hot grant selects the address and the write data
      always @* begin : select
        integer client;
        write = |granted[WRITERS-1:0];
        row   = {ROW_W{1'b0}};
        data  = {RUN_W{1'b0}};
        for (client = 0; client < CLIENTS; client = client + 1) begin
          row = row | (request_row[client*ROW_W+:ROW_W] & {ROW_W{granted[client]}});
        end
        for (client = 0; client < WRITERS; client = client + 1) begin
          data = data | (write_data[client*RUN_W+:RUN_W] & {RUN_W{granted[client]}});
        end
      end

      sbm_ram_sp #(
          .WIDTH(RUN_W),
          .DEPTH(1 << ROW_W)
      ) u_ram (
          .clk       (clk),
          .enable    (|granted),
          .write     (write),
          .addr      (row),
          .write_data(data),
          .read_data (bank_read_data[bank*RUN_W+:RUN_W])
      );
    end
  endgenerate

  // grants and the bank each reader was granted on
  reg [CLIENTS-1:0] granted_any;
  reg [READERS*BANKS-1:0] read_bank_reg;
  reg [READERS*BANKS-1:0] read_bank_next;

  always @* begin : collect
    integer bank_index;
    integer reader_index;
    granted_any = {CLIENTS{1'b0}};
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      granted_any = granted_any | bank_grant[bank_index*CLIENTS+:CLIENTS];
      for (reader_index = 0; reader_index < READERS; reader_index = reader_index + 1) begin
        read_bank_next[reader_index*BANKS+bank_index] =
            bank_grant[bank_index*CLIENTS+WRITERS+reader_index];
      end
    end
  end

  assign grant = granted_any;

  always @(posedge clk) begin
    if (!rst_n) read_bank_reg <= {(READERS * BANKS) {1'b0}};
    else read_bank_reg <= read_bank_next;
  end

  // read return, one cycle after the grant
  genvar reader;
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_reader
      wire [BANKS-1:0] from_bank = read_bank_reg[reader*BANKS+:BANKS];
      reg  [RUN_W-1:0] data;

      always @* begin : gather
        integer source;
        data = {RUN_W{1'b0}};
        for (source = 0; source < BANKS; source = source + 1) begin
          data = data | (bank_read_data[source*RUN_W+:RUN_W] & {RUN_W{from_bank[source]}});
        end
      end

      assign read_valid[reader] = |from_bank;
      assign read_data[reader*RUN_W+:RUN_W] = data;
    end
  endgenerate

endmodule
