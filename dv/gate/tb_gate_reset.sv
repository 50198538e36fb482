`timescale 1ns / 1ps

module tb_gate_reset #(
    parameter int PUSHOUT      = 1,
    parameter int NUM_CELLS    = 1024,
    parameter int READ_LATENCY = 4,
    parameter int RESET_CYCLES = 8
);

  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int IDLE_CYCLES = 64;
  localparam int SETTLE_CYCLES = 300;
  localparam int WAIT_LIMIT = 4 * NUM_CELLS + 2000;
  localparam int REG_ID = 'h000;
  localparam int REG_STATUS = 'h008;
  localparam int REG_FREE_CELLS = 'h00C;
  localparam int ID_VALUE = 32'h5342_4D31;
  localparam int ADMIT = 0;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic [           3:0] s_desc_valid = '0;
  wire  [           3:0] s_desc_ready;
  logic [          11:0] s_desc_port = '0;
  logic [          11:0] s_desc_class = '0;
  logic [          55:0] s_desc_length = '0;
  wire  [           3:0] m_verdict_valid;
  wire  [          11:0] m_verdict_code;
  wire  [          11:0] m_verdict_victim_port;
  wire  [          11:0] m_verdict_victim_class;
  wire  [           3:0] m_wr_valid;
  logic [           3:0] m_wr_ready = '0;
  wire  [           7:0] m_wr_count;
  wire  [4*CELL_W-1:0] m_wr_cell0;
  wire  [4*CELL_W-1:0] m_wr_cell1;
  wire  [           3:0] m_wr_last;
  logic [           7:0] s_deq_valid = '0;
  wire  [           7:0] s_deq_ready;
  logic [          23:0] s_deq_class = '0;
  wire  [           7:0] m_deq_valid;
  logic [           7:0] m_deq_ready = '0;
  wire  [8*CELL_W-1:0] m_deq_cell;
  wire  [           7:0] m_deq_first;
  wire  [           7:0] m_deq_last;
  wire  [         111:0] m_deq_length;
  wire  [           7:0] m_deq_empty;
  wire  [           7:0] m_deq_start;
  wire  [          63:0] m_queue_nonempty;
  wire  [           3:0] m_evict_valid;
  wire  [          23:0] m_evict_queue;
  wire  [4*CELL_W-1:0] m_evict_cell;
  wire  [          27:0] m_evict_cells;
  logic                  s_apb_psel = 1'b0;
  logic                  s_apb_penable = 1'b0;
  logic                  s_apb_pwrite = 1'b0;
  logic [          11:0] s_apb_paddr = '0;
  logic [          31:0] s_apb_pwdata = '0;
  logic [           3:0] s_apb_pstrb = '0;
  logic [           2:0] s_apb_pprot = '0;
  wire                   s_apb_pready;
  wire  [          31:0] s_apb_prdata;
  wire                   s_apb_pslverr;
  wire                   irq;

  sbm_top #(
      .PUSHOUT     (PUSHOUT),
      .NUM_CELLS   (NUM_CELLS),
      .READ_LATENCY(READ_LATENCY)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_desc_valid          (s_desc_valid),
      .s_desc_ready          (s_desc_ready),
      .s_desc_port           (s_desc_port),
      .s_desc_class          (s_desc_class),
      .s_desc_length         (s_desc_length),
      .m_verdict_valid       (m_verdict_valid),
      .m_verdict_code        (m_verdict_code),
      .m_verdict_victim_port (m_verdict_victim_port),
      .m_verdict_victim_class(m_verdict_victim_class),
      .m_wr_valid            (m_wr_valid),
      .m_wr_ready            (m_wr_ready),
      .m_wr_count            (m_wr_count),
      .m_wr_cell0            (m_wr_cell0),
      .m_wr_cell1            (m_wr_cell1),
      .m_wr_last             (m_wr_last),
      .s_deq_valid           (s_deq_valid),
      .s_deq_ready           (s_deq_ready),
      .s_deq_class           (s_deq_class),
      .m_deq_valid           (m_deq_valid),
      .m_deq_ready           (m_deq_ready),
      .m_deq_cell            (m_deq_cell),
      .m_deq_first           (m_deq_first),
      .m_deq_last            (m_deq_last),
      .m_deq_length          (m_deq_length),
      .m_deq_empty           (m_deq_empty),
      .m_deq_start           (m_deq_start),
      .m_queue_nonempty      (m_queue_nonempty),
      .m_evict_valid         (m_evict_valid),
      .m_evict_queue         (m_evict_queue),
      .m_evict_cell          (m_evict_cell),
      .m_evict_cells         (m_evict_cells),
      .s_apb_psel            (s_apb_psel),
      .s_apb_penable         (s_apb_penable),
      .s_apb_pwrite          (s_apb_pwrite),
      .s_apb_paddr           (s_apb_paddr),
      .s_apb_pwdata          (s_apb_pwdata),
      .s_apb_pstrb           (s_apb_pstrb),
      .s_apb_pprot           (s_apb_pprot),
      .s_apb_pready          (s_apb_pready),
      .s_apb_prdata          (s_apb_prdata),
      .s_apb_pslverr         (s_apb_pslverr),
      .irq                   (irq)
  );

  always #1.25 clk = ~clk;

  int cycle = 0;
  int checked_cycles = 0;
  int errors = 0;
  bit out_of_reset = 1'b0;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void expect_known(string name, logic [127:0] value);
    if ($isunknown(value)) fail($sformatf("%s is unknown (%b)", name, value));
  endfunction

  // control outputs in every cycle, and the fields that a valid or ready qualifies
  task automatic check_outputs();
    expect_known("s_desc_ready", 128'(s_desc_ready));
    expect_known("m_verdict_valid", 128'(m_verdict_valid));
    expect_known("m_wr_valid", 128'(m_wr_valid));
    expect_known("s_deq_ready", 128'(s_deq_ready));
    expect_known("m_deq_valid", 128'(m_deq_valid));
    expect_known("m_deq_start", 128'(m_deq_start));
    expect_known("m_queue_nonempty", 128'(m_queue_nonempty));
    expect_known("m_evict_valid", 128'(m_evict_valid));
    expect_known("s_apb_pready", 128'(s_apb_pready));
    expect_known("s_apb_pslverr", 128'(s_apb_pslverr));
    expect_known("irq", 128'(irq));
    for (int p = 0; p < 4; p++) begin
      if (m_verdict_valid[p] === 1'b1) begin
        expect_known($sformatf("m_verdict_code[%0d]", p), 128'(m_verdict_code[p*3+:3]));
        expect_known($sformatf("m_verdict_victim_port[%0d]", p),
                     128'(m_verdict_victim_port[p*3+:3]));
        expect_known($sformatf("m_verdict_victim_class[%0d]", p),
                     128'(m_verdict_victim_class[p*3+:3]));
      end
      if (m_wr_valid[p] === 1'b1) begin
        expect_known($sformatf("m_wr_count[%0d]", p), 128'(m_wr_count[p*2+:2]));
        expect_known($sformatf("m_wr_last[%0d]", p), 128'(m_wr_last[p]));
        expect_known($sformatf("m_wr_cell0[%0d]", p), 128'(m_wr_cell0[p*CELL_W+:CELL_W]));
      end
      if (m_evict_valid[p] === 1'b1) begin
        expect_known($sformatf("m_evict_queue[%0d]", p), 128'(m_evict_queue[p*6+:6]));
        expect_known($sformatf("m_evict_cell[%0d]", p), 128'(m_evict_cell[p*CELL_W+:CELL_W]));
        expect_known($sformatf("m_evict_cells[%0d]", p), 128'(m_evict_cells[p*7+:7]));
      end
    end
    for (int j = 0; j < 8; j++) begin
      if (m_deq_valid[j] === 1'b1) begin
        expect_known($sformatf("m_deq_first[%0d]", j), 128'(m_deq_first[j]));
        expect_known($sformatf("m_deq_last[%0d]", j), 128'(m_deq_last[j]));
        expect_known($sformatf("m_deq_empty[%0d]", j), 128'(m_deq_empty[j]));
        expect_known($sformatf("m_deq_length[%0d]", j), 128'(m_deq_length[j*14+:14]));
        if (m_deq_empty[j] === 1'b0)
          expect_known($sformatf("m_deq_cell[%0d]", j), 128'(m_deq_cell[j*CELL_W+:CELL_W]));
      end
    end
    if (s_apb_psel && s_apb_penable && s_apb_pready === 1'b1)
      expect_known("s_apb_prdata", 128'(s_apb_prdata));
  endtask

  // inputs change and outputs are read on the falling edge, away from the netlist's flops
  always @(negedge clk) begin
    cycle++;
    if (out_of_reset) begin
      check_outputs();
      checked_cycles++;
    end
  end

  typedef enum {
    DESC_READY,
    VERDICT,
    WRITE_LAST,
    QUEUE_NONEMPTY,
    DEQ_READY,
    DEQ_LAST
  } event_t;

  function automatic bit seen(event_t what);
    case (what)
      DESC_READY: return s_desc_ready[0] === 1'b1;
      VERDICT: return m_verdict_valid[0] === 1'b1;
      WRITE_LAST: return m_wr_valid[0] === 1'b1 && m_wr_last[0] === 1'b1;
      QUEUE_NONEMPTY: return m_queue_nonempty[0] === 1'b1;
      DEQ_READY: return s_deq_ready[0] === 1'b1;
      DEQ_LAST: return m_deq_valid[0] === 1'b1 && m_deq_last[0] === 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic wait_for(event_t what);
    int waited = 0;
    while (!seen(what)) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT)
        $fatal(1, "cycle %0d: no %s within %0d cycles", cycle, what.name(), WAIT_LIMIT);
    end
  endtask

  task automatic apb_read(input int address, output logic [31:0] data);
    int waited = 0;
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_paddr = 12'(address);
    @(negedge clk);
    s_apb_penable = 1'b1;
    @(negedge clk);
    while (s_apb_pready !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "cycle %0d: no pready", cycle);
    end
    data = s_apb_prdata;
    if (s_apb_pslverr !== 1'b0) fail($sformatf("read of 0x%03x answered with pslverr", address));
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  initial begin
    logic [31:0] value;

    // reset from unknown state, every input idle
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    out_of_reset = 1'b1;
    $display("reset ends at cycle %0d", cycle);

    // idle through the initialization
    wait_for(DESC_READY);
    $display("descriptor ready at cycle %0d", cycle);
    repeat (IDLE_CYCLES) @(negedge clk);

    apb_read(REG_ID, value);
    if (value !== ID_VALUE) fail($sformatf("ID reads 0x%08x", value));
    apb_read(REG_STATUS, value);
    if (value[0] !== 1'b1) fail($sformatf("STATUS reads 0x%08x", value));
    apb_read(REG_FREE_CELLS, value);
    if (value !== NUM_CELLS) fail($sformatf("FREE_CELLS reads %0d", value));

    // one 64-byte descriptor to queue 0, written and dequeued
    s_desc_valid[0] = 1'b1;
    s_desc_length[13:0] = 14'd64;
    m_wr_ready[0] = 1'b1;
    wait_for(DESC_READY);
    @(negedge clk);
    s_desc_valid[0] = 1'b0;
    wait_for(VERDICT);
    if (m_verdict_code[2:0] !== 3'(ADMIT)) fail($sformatf("verdict %0d", m_verdict_code[2:0]));
    wait_for(WRITE_LAST);
    wait_for(QUEUE_NONEMPTY);
    s_deq_valid[0] = 1'b1;
    m_deq_ready[0] = 1'b1;
    wait_for(DEQ_READY);
    @(negedge clk);
    s_deq_valid[0] = 1'b0;
    wait_for(DEQ_LAST);
    if (m_deq_empty[0] !== 1'b0) fail("dequeue answered empty");
    @(negedge clk);
    m_wr_ready[0] = 1'b0;
    m_deq_ready[0] = 1'b0;
    repeat (SETTLE_CYCLES) @(negedge clk);
    apb_read(REG_FREE_CELLS, value);
    if (value !== NUM_CELLS) fail($sformatf("FREE_CELLS reads %0d after the dequeue", value));
    repeat (IDLE_CYCLES) @(negedge clk);

    $display("reset check: %0d cycles checked after reset, %0d errors", checked_cycles, errors);
    $finish;
  end

endmodule
