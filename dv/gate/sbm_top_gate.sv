`timescale 1ns / 1ps

// The flops of the cell models change their outputs in the same time step as the clock edge
// at which the testbench samples the ports. The outputs are delayed by OUTPUT_DELAY, as by a
// clock-to-output delay, so that the testbench reads the values of the cycle that ends.
module sbm_top #(
    parameter PUSHOUT = 1,
    parameter NUM_CELLS = 65536,
    parameter READ_LATENCY = 4,
    parameter CELL_W = $clog2(NUM_CELLS),
    parameter realtime OUTPUT_DELAY = 0.1ns
) (
    input wire clk,
    input wire rst_n,

    input  wire [ 3:0] s_desc_valid,
    output wire [ 3:0] s_desc_ready,
    input  wire [11:0] s_desc_port,
    input  wire [11:0] s_desc_class,
    input  wire [55:0] s_desc_length,

    output wire [ 3:0] m_verdict_valid,
    output wire [11:0] m_verdict_code,
    output wire [11:0] m_verdict_victim_port,
    output wire [11:0] m_verdict_victim_class,

    output wire [         3:0] m_wr_valid,
    input  wire [         3:0] m_wr_ready,
    output wire [         7:0] m_wr_count,
    output wire [4*CELL_W-1:0] m_wr_cell0,
    output wire [4*CELL_W-1:0] m_wr_cell1,
    output wire [         3:0] m_wr_last,

    input  wire [ 7:0] s_deq_valid,
    output wire [ 7:0] s_deq_ready,
    input  wire [23:0] s_deq_class,

    output wire [         7:0] m_deq_valid,
    input  wire [         7:0] m_deq_ready,
    output wire [8*CELL_W-1:0] m_deq_cell,
    output wire [         7:0] m_deq_first,
    output wire [         7:0] m_deq_last,
    output wire [       111:0] m_deq_length,
    output wire [         7:0] m_deq_empty,
    output wire [         7:0] m_deq_start,

    output wire [63:0] m_queue_nonempty,

    output wire [         3:0] m_evict_valid,
    output wire [        23:0] m_evict_queue,
    output wire [4*CELL_W-1:0] m_evict_cell,
    output wire [        27:0] m_evict_cells,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    output wire irq
);

  wire [         3:0] units_s_desc_ready;
  wire [         3:0] units_m_verdict_valid;
  wire [        11:0] units_m_verdict_code;
  wire [        11:0] units_m_verdict_victim_port;
  wire [        11:0] units_m_verdict_victim_class;
  wire [         3:0] units_m_wr_valid;
  wire [         7:0] units_m_wr_count;
  wire [4*CELL_W-1:0] units_m_wr_cell0;
  wire [4*CELL_W-1:0] units_m_wr_cell1;
  wire [         3:0] units_m_wr_last;
  wire [         7:0] units_s_deq_ready;
  wire [         7:0] units_m_deq_valid;
  wire [8*CELL_W-1:0] units_m_deq_cell;
  wire [         7:0] units_m_deq_first;
  wire [         7:0] units_m_deq_last;
  wire [       111:0] units_m_deq_length;
  wire [         7:0] units_m_deq_empty;
  wire [         7:0] units_m_deq_start;
  wire [        63:0] units_m_queue_nonempty;
  wire [         3:0] units_m_evict_valid;
  wire [        23:0] units_m_evict_queue;
  wire [4*CELL_W-1:0] units_m_evict_cell;
  wire [        27:0] units_m_evict_cells;
  wire                units_s_apb_pready;
  wire [        31:0] units_s_apb_prdata;
  wire                units_s_apb_pslverr;
  wire                units_irq;

  // the RTL top with the unit netlists in place of the unit RTL
  sbm_top_units #(
      .PUSHOUT     (PUSHOUT),
      .NUM_CELLS   (NUM_CELLS),
      .READ_LATENCY(READ_LATENCY)
  ) units (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_desc_valid          (s_desc_valid),
      .s_desc_ready          (units_s_desc_ready),
      .s_desc_port           (s_desc_port),
      .s_desc_class          (s_desc_class),
      .s_desc_length         (s_desc_length),
      .m_verdict_valid       (units_m_verdict_valid),
      .m_verdict_code        (units_m_verdict_code),
      .m_verdict_victim_port (units_m_verdict_victim_port),
      .m_verdict_victim_class(units_m_verdict_victim_class),
      .m_wr_valid            (units_m_wr_valid),
      .m_wr_ready            (m_wr_ready),
      .m_wr_count            (units_m_wr_count),
      .m_wr_cell0            (units_m_wr_cell0),
      .m_wr_cell1            (units_m_wr_cell1),
      .m_wr_last             (units_m_wr_last),
      .s_deq_valid           (s_deq_valid),
      .s_deq_ready           (units_s_deq_ready),
      .s_deq_class           (s_deq_class),
      .m_deq_valid           (units_m_deq_valid),
      .m_deq_ready           (m_deq_ready),
      .m_deq_cell            (units_m_deq_cell),
      .m_deq_first           (units_m_deq_first),
      .m_deq_last            (units_m_deq_last),
      .m_deq_length          (units_m_deq_length),
      .m_deq_empty           (units_m_deq_empty),
      .m_deq_start           (units_m_deq_start),
      .m_queue_nonempty      (units_m_queue_nonempty),
      .m_evict_valid         (units_m_evict_valid),
      .m_evict_queue         (units_m_evict_queue),
      .m_evict_cell          (units_m_evict_cell),
      .m_evict_cells         (units_m_evict_cells),
      .s_apb_psel            (s_apb_psel),
      .s_apb_penable         (s_apb_penable),
      .s_apb_pwrite          (s_apb_pwrite),
      .s_apb_paddr           (s_apb_paddr),
      .s_apb_pwdata          (s_apb_pwdata),
      .s_apb_pstrb           (s_apb_pstrb),
      .s_apb_pprot           (s_apb_pprot),
      .s_apb_pready          (units_s_apb_pready),
      .s_apb_prdata          (units_s_apb_prdata),
      .s_apb_pslverr         (units_s_apb_pslverr),
      .irq                   (units_irq)
  );

  // outputs after the edge
  assign #(OUTPUT_DELAY) s_desc_ready = units_s_desc_ready;
  assign #(OUTPUT_DELAY) m_verdict_valid = units_m_verdict_valid;
  assign #(OUTPUT_DELAY) m_verdict_code = units_m_verdict_code;
  assign #(OUTPUT_DELAY) m_verdict_victim_port = units_m_verdict_victim_port;
  assign #(OUTPUT_DELAY) m_verdict_victim_class = units_m_verdict_victim_class;
  assign #(OUTPUT_DELAY) m_wr_valid = units_m_wr_valid;
  assign #(OUTPUT_DELAY) m_wr_count = units_m_wr_count;
  assign #(OUTPUT_DELAY) m_wr_cell0 = units_m_wr_cell0;
  assign #(OUTPUT_DELAY) m_wr_cell1 = units_m_wr_cell1;
  assign #(OUTPUT_DELAY) m_wr_last = units_m_wr_last;
  assign #(OUTPUT_DELAY) s_deq_ready = units_s_deq_ready;
  assign #(OUTPUT_DELAY) m_deq_valid = units_m_deq_valid;
  assign #(OUTPUT_DELAY) m_deq_cell = units_m_deq_cell;
  assign #(OUTPUT_DELAY) m_deq_first = units_m_deq_first;
  assign #(OUTPUT_DELAY) m_deq_last = units_m_deq_last;
  assign #(OUTPUT_DELAY) m_deq_length = units_m_deq_length;
  assign #(OUTPUT_DELAY) m_deq_empty = units_m_deq_empty;
  assign #(OUTPUT_DELAY) m_deq_start = units_m_deq_start;
  assign #(OUTPUT_DELAY) m_queue_nonempty = units_m_queue_nonempty;
  assign #(OUTPUT_DELAY) m_evict_valid = units_m_evict_valid;
  assign #(OUTPUT_DELAY) m_evict_queue = units_m_evict_queue;
  assign #(OUTPUT_DELAY) m_evict_cell = units_m_evict_cell;
  assign #(OUTPUT_DELAY) m_evict_cells = units_m_evict_cells;
  assign #(OUTPUT_DELAY) s_apb_pready = units_s_apb_pready;
  assign #(OUTPUT_DELAY) s_apb_prdata = units_s_apb_prdata;
  assign #(OUTPUT_DELAY) s_apb_pslverr = units_s_apb_pslverr;
  assign #(OUTPUT_DELAY) irq = units_irq;

endmodule
