`include "sbm_defs.vh"

module tb_csr;

  parameter int NUM_CELLS = 65536;
  parameter int PUSHOUT = 1;
  parameter int READ_LATENCY = 4;
  parameter int RANDOM_OPS = 20000;

  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int NW = CELL_W + 1;
  localparam int CLASSES = `SBM_CLASSES;
  localparam int PORTS = `SBM_PORTS;
  localparam int QUEUES = `SBM_QUEUES;
  localparam int LANES = `SBM_PIPES;
  localparam int RESV_W = 17;

  import "DPI-C" function int sbm_regs_known(input string name);
  import "DPI-C" function int sbm_regs_value(input string name);
  import "DPI-C" function int sbm_regs_offset(
    input string kind,
    input int index
  );

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             psel = 1'b0;
  logic             penable = 1'b0;
  logic             pwrite = 1'b0;
  logic [     11:0] paddr = '0;
  logic [     31:0] pwdata = '0;
  logic [      3:0] pstrb = '0;
  logic [      2:0] pprot = '0;
  wire              pready;
  wire  [     31:0] prdata;
  wire              pslverr;
  wire              irq;
  logic             init_done = 1'b0;
  logic [   NW-1:0] free_count = '0;
  logic [ 8*NW-1:0] port_len = '0;
  logic [64*NW-1:0] queue_len = '0;
  logic [      3:0] stat_valid = '0;
  logic [     23:0] stat_queue = '0;
  logic [     11:0] stat_code = '0;
  logic [      3:0] evict_valid = '0;
  logic [     23:0] evict_queue = '0;
  wire  [ 8*17-1:0] csr_resv;
  wire  [  8*4-1:0] csr_alpha;
  wire  [      7:0] stats_read_addr;
  wire  [     31:0] stats_read_data;

  sbm_csr #(
      .NUM_CELLS   (NUM_CELLS),
      .PUSHOUT     (PUSHOUT),
      .READ_LATENCY(READ_LATENCY)
  ) csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_paddr    (paddr),
      .s_apb_pwdata   (pwdata),
      .s_apb_pstrb    (pstrb),
      .s_apb_pprot    (pprot),
      .s_apb_pready   (pready),
      .s_apb_prdata   (prdata),
      .s_apb_pslverr  (pslverr),
      .irq            (irq),
      .init_done      (init_done),
      .adm_free_count (free_count),
      .occ_port_len   (port_len),
      .occ_queue_len  (queue_len),
      .adm_stat_valid (stat_valid),
      .adm_stat_queue (stat_queue),
      .adm_stat_code  (stat_code),
      .csr_resv       (csr_resv),
      .csr_alpha      (csr_alpha),
      .stats_read_addr(stats_read_addr),
      .stats_read_data(stats_read_data)
  );

  sbm_stats #(
      .NUM_CELLS(NUM_CELLS)
  ) stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .adm_stat_valid (stat_valid),
      .adm_stat_queue (stat_queue),
      .adm_stat_code  (stat_code),
      .m_evict_valid  (evict_valid),
      .m_evict_queue  (evict_queue),
      .stats_read_addr(stats_read_addr),
      .stats_read_data(stats_read_data)
  );

  always #5 clk = ~clk;

  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  function automatic void check_value(string what, logic [31:0] got, logic [31:0] expected);
    check(got === expected, $sformatf("%s: got 0x%08h, expected 0x%08h", what, got, expected));
  endfunction

  // header values
  function automatic int header(string name);
    if (!sbm_regs_known(name)) begin
      check(1'b0, $sformatf("sw/sbm_regs.h lacks %s", name));
      return 0;
    end
    return sbm_regs_value(name);
  endfunction

  function automatic logic [11:0] offset(string kind, int index);
    int value;
    value = sbm_regs_offset(kind, index);
    if (value < 0) check(1'b0, $sformatf("sw/sbm_regs.h lacks an offset macro for %s", kind));
    return value[11:0];
  endfunction

  // register model
  logic [RESV_W-1:0] resv_model[CLASSES];
  logic [3:0] alpha_model[CLASSES];
  logic [2:0] err_model;
  logic [2:0] enable_model;
  logic [31:0] malformed_model;
  logic [31:0] admits_model[QUEUES];
  logic [31:0] drops_model[QUEUES];
  logic [31:0] pushouts_model[QUEUES];

  function automatic void model_reset();
    for (int c = 0; c < CLASSES; c++) begin
      resv_model[c]  = header("SBM_RST_RESV");
      alpha_model[c] = header("SBM_RST_ALPHA");
    end
    err_model = header("SBM_RST_ERR_STATUS");
    enable_model = header("SBM_RST_IRQ_ENABLE");
    malformed_model = header("SBM_RST_MALFORMED");
    for (int q = 0; q < QUEUES; q++) begin
      admits_model[q]   = header("SBM_RST_COUNTER");
      drops_model[q]    = header("SBM_RST_COUNTER");
      pushouts_model[q] = header("SBM_RST_COUNTER");
    end
  endfunction

  function automatic logic [31:0] build_value();
    return ((PUSHOUT << header("SBM_BUILD_PUSHOUT_SHIFT")) & header("SBM_BUILD_PUSHOUT_MASK")) |
        ((CELL_W << header("SBM_BUILD_CELL_W_SHIFT")) & header("SBM_BUILD_CELL_W_MASK")) |
        ((READ_LATENCY << header("SBM_BUILD_READ_LATENCY_SHIFT")) &
         header("SBM_BUILD_READ_LATENCY_MASK"));
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit in_block(logic [11:0] addr, string kind, int count);
    int base;
    base = offset(kind, 0);
    return addr >= base && addr < base + 4 * count && addr[1:0] == 2'b00;
  endfunction

  function automatic int block_index(logic [11:0] addr, string kind);
    return (addr - offset(kind, 0)) / 4;
  endfunction

  // expected read data and pslverr of a read
  function automatic void expect_read(input logic [11:0] addr, output logic [31:0] data,
                                      output bit error);
    error = 1'b0;
    data  = '0;
    if (addr == header("SBM_REG_ID")) data = header("SBM_ID_VALUE");
    else if (addr == header("SBM_REG_BUILD")) data = build_value();
    else if (addr == header("SBM_REG_STATUS"))
      data = init_done ? header("SBM_STATUS_INIT_DONE_MASK") : 0;
    else if (addr == header("SBM_REG_FREE_CELLS")) data = free_count;
    else if (addr == header("SBM_REG_ERR_STATUS")) data = err_model;
    else if (addr == header("SBM_REG_IRQ_ENABLE")) data = enable_model;
    else if (addr == header("SBM_REG_MALFORMED")) data = malformed_model;
    else if (in_block(addr, "RESV", CLASSES)) data = resv_model[block_index(addr, "RESV")];
    else if (in_block(addr, "ALPHA", CLASSES)) data = alpha_model[block_index(addr, "ALPHA")];
    else if (in_block(addr, "PORT_LEN", PORTS))
      data = port_len[block_index(addr, "PORT_LEN")*NW+:NW];
    else if (in_block(addr, "QUEUE_LEN", QUEUES))
      data = queue_len[block_index(addr, "QUEUE_LEN")*NW+:NW];
    else if (in_block(addr, "ADMITS", QUEUES)) data = admits_model[block_index(addr, "ADMITS")];
    else if (in_block(addr, "DROPS", QUEUES)) data = drops_model[block_index(addr, "DROPS")];
    else if (in_block(addr, "PUSHOUTS", QUEUES))
      data = pushouts_model[block_index(addr, "PUSHOUTS")];
    else error = 1'b1;
  endfunction

  // expected pslverr of a write, and its effect on the model
  function automatic bit model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    mask = strobe_mask(strb);
    if (addr == header("SBM_REG_ERR_STATUS")) begin
      err_model &= ~(data[2:0] & mask[2:0]);
      return 1'b0;
    end
    if (addr == header("SBM_REG_IRQ_ENABLE")) begin
      enable_model = (enable_model & ~mask[2:0]) | (data[2:0] & mask[2:0]);
      return 1'b0;
    end
    if (in_block(addr, "RESV", CLASSES)) begin
      int c;
      int total;
      logic [RESV_W-1:0] value;
      c = block_index(addr, "RESV");
      value = (resv_model[c] & ~mask[RESV_W-1:0]) | (data[RESV_W-1:0] & mask[RESV_W-1:0]);
      total = 0;
      for (int i = 0; i < CLASSES; i++) total += (i == c) ? int'(value) : int'(resv_model[i]);
      if (8 * total > NUM_CELLS) begin
        err_model |= header("SBM_ERR_RESV_MASK");
        return 1'b1;
      end
      resv_model[c] = value;
      return 1'b0;
    end
    if (in_block(addr, "ALPHA", CLASSES)) begin
      int c;
      logic [3:0] value;
      c = block_index(addr, "ALPHA");
      value = (alpha_model[c] & ~mask[3:0]) | (data[3:0] & mask[3:0]);
      if ($signed(
              value
          ) < header(
              "SBM_ALPHA_MIN"
          ) || $signed(
              value
          ) > header(
              "SBM_ALPHA_MAX"
          )) begin
        err_model |= header("SBM_ERR_APB_MASK");
        return 1'b1;
      end
      alpha_model[c] = value;
      return 1'b0;
    end
    // read-only or unmapped
    err_model |= header("SBM_ERR_APB_MASK");
    return 1'b1;
  endfunction

  // apb master; every stimulus task starts and ends on a falling edge
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata,
                              output logic error);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : $urandom;
    pstrb   = write ? strb : 4'd0;
    pprot   = $urandom;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready === 1'b1, "pready high in the access phase");
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata, output logic error);
    apb_transfer(1'b0, addr, '0, 4'd0, rdata, error);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic error);
    logic [31:0] unused;
    apb_transfer(1'b1, addr, data, strb, unused, error);
  endtask

  // checked accesses against the model
  task automatic read_check(input logic [11:0] addr, input string what);
    logic [31:0] data;
    logic error;
    logic [31:0] expected;
    bit expected_error;
    expect_read(addr, expected, expected_error);
    if (expected_error) err_model |= header("SBM_ERR_APB_MASK");
    apb_read(addr, data, error);
    check(error === expected_error, $sformatf(
          "%s: read 0x%03h pslverr %0b, expected %0b", what, addr, error, expected_error));
    if (!expected_error) check_value($sformatf("%s: read 0x%03h", what, addr), data, expected);
  endtask

  task automatic write_check(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, input string what);
    logic error;
    bit   expected_error;
    expected_error = model_write(addr, data, strb);
    apb_write(addr, data, strb, error);
    check(error === expected_error, $sformatf(
          "%s: write 0x%08h/%04b to 0x%03h pslverr %0b, expected %0b",
          what,
          data,
          strb,
          addr,
          error,
          expected_error
          ));
    check(irq === |(err_model & enable_model), $sformatf(
          "%s: irq %0b with err %03b enable %03b", what, irq, err_model, enable_model));
  endtask

  // verdict and eviction events
  task automatic stat_cycle(input logic [3:0] valid, input logic [23:0] queues,
                            input logic [11:0] codes, input logic [3:0] evicts,
                            input logic [23:0] evict_queues);
    stat_valid  = valid;
    stat_queue  = queues;
    stat_code   = codes;
    evict_valid = evicts;
    evict_queue = evict_queues;
    for (int lane = 0; lane < LANES; lane++) begin
      int q;
      int code;
      q = queues[lane*6+:6];
      code = codes[lane*3+:3];
      if (valid[lane]) begin
        if (code == header("SBM_VERDICT_ADMIT") || code == header("SBM_VERDICT_ADMIT_PUSHOUT"))
          admits_model[q]++;
        else if (code == header(
                "SBM_VERDICT_DROP_POLICY"
            ) || code == header(
                "SBM_VERDICT_DROP_THRESHOLD"
            ))
          drops_model[q]++;
        else if (code == header("SBM_VERDICT_DROP_MALFORMED")) begin
          malformed_model++;
          err_model |= header("SBM_ERR_MALFORMED_MASK");
        end
      end
      if (evicts[lane]) pushouts_model[evict_queues[lane*6+:6]]++;
    end
    @(negedge clk);
    stat_valid  = '0;
    evict_valid = '0;
  endtask

  // counters and error bits settle within three cycles
  task automatic settle();
    repeat (3) @(negedge clk);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic randomize_occupancy();
    free_count = $urandom_range(0, NUM_CELLS);
    for (int p = 0; p < PORTS; p++) port_len[p*NW+:NW] = $urandom_range(0, NUM_CELLS);
    for (int q = 0; q < QUEUES; q++) queue_len[q*NW+:NW] = $urandom_range(0, NUM_CELLS);
    @(negedge clk);
  endtask

  // every mapped register address
  logic [11:0] mapped_addrs[$];
  logic [11:0] read_only_addrs[$];

  task automatic list_registers();
    read_only_addrs = {};
    read_only_addrs.push_back(header("SBM_REG_ID"));
    read_only_addrs.push_back(header("SBM_REG_BUILD"));
    read_only_addrs.push_back(header("SBM_REG_STATUS"));
    read_only_addrs.push_back(header("SBM_REG_FREE_CELLS"));
    read_only_addrs.push_back(header("SBM_REG_MALFORMED"));
    for (int p = 0; p < PORTS; p++) read_only_addrs.push_back(offset("PORT_LEN", p));
    for (int q = 0; q < QUEUES; q++) begin
      read_only_addrs.push_back(offset("QUEUE_LEN", q));
      read_only_addrs.push_back(offset("ADMITS", q));
      read_only_addrs.push_back(offset("DROPS", q));
      read_only_addrs.push_back(offset("PUSHOUTS", q));
    end
    mapped_addrs = read_only_addrs;
    mapped_addrs.push_back(header("SBM_REG_ERR_STATUS"));
    mapped_addrs.push_back(header("SBM_REG_IRQ_ENABLE"));
    for (int c = 0; c < CLASSES; c++) begin
      mapped_addrs.push_back(offset("RESV", c));
      mapped_addrs.push_back(offset("ALPHA", c));
    end
  endtask

  // tests
  task automatic test_header();
    check_value("header ID", header("SBM_REG_ID"), `SBM_REG_ID);
    check_value("header BUILD", header("SBM_REG_BUILD"), `SBM_REG_BUILD);
    check_value("header STATUS", header("SBM_REG_STATUS"), `SBM_REG_STATUS);
    check_value("header FREE_CELLS", header("SBM_REG_FREE_CELLS"), `SBM_REG_FREE_CELLS);
    check_value("header ERR_STATUS", header("SBM_REG_ERR_STATUS"), `SBM_REG_ERR_STATUS);
    check_value("header IRQ_ENABLE", header("SBM_REG_IRQ_ENABLE"), `SBM_REG_IRQ_ENABLE);
    check_value("header MALFORMED", header("SBM_REG_MALFORMED"), `SBM_REG_MALFORMED);
    check_value("header RESV", header("SBM_REG_RESV_BASE"), `SBM_REG_RESV_BASE);
    check_value("header ALPHA", header("SBM_REG_ALPHA_BASE"), `SBM_REG_ALPHA_BASE);
    check_value("header PORT_LEN", header("SBM_REG_PORT_LEN_BASE"), `SBM_REG_PORT_LEN_BASE);
    check_value("header QUEUE_LEN", header("SBM_REG_QUEUE_LEN_BASE"), `SBM_REG_QUEUE_LEN_BASE);
    check_value("header ADMITS", header("SBM_REG_ADMIT_BASE"), `SBM_REG_ADMIT_BASE);
    check_value("header DROPS", header("SBM_REG_DROP_BASE"), `SBM_REG_DROP_BASE);
    check_value("header PUSHOUTS", header("SBM_REG_PUSHOUT_BASE"), `SBM_REG_PUSHOUT_BASE);
    check_value("header ID value", header("SBM_ID_VALUE"), `SBM_ID_VALUE);
    check_value("header RESV(7)", offset("RESV", 7), `SBM_REG_RESV_BASE + 28);
    check_value("header PUSHOUTS(63)", offset("PUSHOUTS", 63), `SBM_REG_PUSHOUT_BASE + 252);
    check_value("header ERR malformed", header("SBM_ERR_MALFORMED_MASK"), 1 << `SBM_ERR_MALFORMED);
    check_value("header ERR resv", header("SBM_ERR_RESV_MASK"), 1 << `SBM_ERR_RESV);
    check_value("header ERR apb", header("SBM_ERR_APB_MASK"), 1 << `SBM_ERR_APB);
    check_value("header ERR all", header("SBM_ERR_ALL_MASK"), (1 << `SBM_ERR_BITS) - 1);
    check_value("header ALPHA min", header("SBM_ALPHA_MIN"), `SBM_ALPHA_MIN);
    check_value("header ALPHA max", header("SBM_ALPHA_MAX"), `SBM_ALPHA_MAX);
    check_value("header ALPHA mask", header("SBM_ALPHA_EXP_MASK"), (1 << `SBM_ALPHA_W) - 1);
    check_value("header ADMIT", header("SBM_VERDICT_ADMIT"), `SBM_VERDICT_ADMIT);
    check_value("header ADMIT_PUSHOUT", header("SBM_VERDICT_ADMIT_PUSHOUT"),
                `SBM_VERDICT_ADMIT_PUSHOUT);
    check_value("header DROP_POLICY", header("SBM_VERDICT_DROP_POLICY"), `SBM_VERDICT_DROP_POLICY);
    check_value("header DROP_THRESHOLD", header("SBM_VERDICT_DROP_THRESHOLD"),
                `SBM_VERDICT_DROP_THRESHOLD);
    check_value("header DROP_MALFORMED", header("SBM_VERDICT_DROP_MALFORMED"),
                `SBM_VERDICT_DROP_MALFORMED);
    check_value("header MAX_LEN", header("SBM_MAX_LEN"), `SBM_MAX_LEN);
    check_value("header MAX_CELLS", header("SBM_MAX_CELLS"), `SBM_MAX_CELLS);
    check_value("header QUEUES", header("SBM_QUEUES"), `SBM_QUEUES);
  endtask

  task automatic test_first_cycle();
    logic [31:0] data;
    logic error;
    apply_reset();
    // the setup phase falls in the first cycle with rst_n high
    apb_read(header("SBM_REG_ID"), data, error);
    check(!error, "first-cycle read without pslverr");
    check_value("first-cycle read of ID", data, header("SBM_ID_VALUE"));

    apply_reset();
    write_check(offset("RESV", 3), 32'd5, 4'hF, "first-cycle write");
    read_check(offset("RESV", 3), "first-cycle write read back");
    check_value("first-cycle write reaches csr_resv", csr_resv[3*RESV_W+:RESV_W], 5);
  endtask

  // A master that is not reset with the block holds its transfer through a reset of length
  // cycles starting in cycle low, counted from the call, and set up in cycle setup_at. Every
  // such transfer, and one set up in the first cycle with rst_n high, completes in the second
  // cycle with rst_n high.
  task automatic held_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                               input int low, input int length, input int setup_at,
                               output logic [31:0] rdata, output logic error);
    int high = low + length;
    int done_at = -1;
    int ready_in_reset = 0;
    for (int cycle = 0; done_at < 0 && cycle < high + 8; cycle++) begin
      rst_n = !(cycle >= low && cycle < high);
      if (cycle == setup_at) begin
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = write;
        paddr   = addr;
        pwdata  = write ? data : $urandom;
        pstrb   = write ? 4'hF : 4'd0;
        pprot   = $urandom;
      end else if (cycle == setup_at + 1) begin
        penable = 1'b1;
      end
      #1;
      if (!rst_n && pready !== 1'b0) ready_in_reset++;
      if (cycle > setup_at && penable && pready === 1'b1) begin
        done_at = cycle;
        rdata   = prdata;
        error   = pslverr;
      end
      @(negedge clk);
    end
    psel    = 1'b0;
    penable = 1'b0;
    check(ready_in_reset == 0, $sformatf("pready high in %0d cycles with rst_n low", ready_in_reset));
    check(done_at == high + 1, $sformatf(
          "transfer set up in cycle %0d, rst_n low in %0d to %0d, completed in %0d, expected %0d",
          setup_at, low, high - 1, done_at, high + 1));
  endtask

  task automatic test_held_through_reset();
    logic [31:0] data;
    logic error;
    for (int length = 1; length <= 4; length++) begin
      // the setup phase from the cycle before the reset to the first cycle after it
      for (int setup_at = 3; setup_at <= 4 + length; setup_at++) begin
        logic [31:0] value;
        value = $urandom_range(NUM_CELLS / CLASSES, 1);
        apply_reset();
        held_transfer(1'b1, offset("RESV", setup_at % CLASSES), value, 4, length, setup_at, data,
                      error);
        model_reset();
        check(error === model_write(offset("RESV", setup_at % CLASSES), value, 4'hF), $sformatf(
              "held write of RESV[%0d] pslverr %0b", setup_at % CLASSES, error));
        read_check(offset("RESV", setup_at % CLASSES), "held write read back");
        check_value("held write reaches csr_resv",
                    csr_resv[(setup_at%CLASSES)*RESV_W+:RESV_W], value[RESV_W-1:0]);

        apply_reset();
        held_transfer(1'b0, header("SBM_REG_ID"), '0, 4, length, setup_at, data, error);
        model_reset();
        check(!error, "held read of ID without pslverr");
        check_value("held read of ID", data, header("SBM_ID_VALUE"));

        // an unmapped read held through the reset reports its error after it
        apply_reset();
        held_transfer(1'b0, 12'hFFC, '0, 4, length, setup_at, data, error);
        model_reset();
        check(error === 1'b1, "held unmapped read with pslverr");
        err_model |= header("SBM_ERR_APB_MASK");
        read_check(header("SBM_REG_ERR_STATUS"), "error of a held transfer");
      end
    end
  endtask

  task automatic test_reset_values();
    apply_reset();
    randomize_occupancy();
    foreach (mapped_addrs[i]) read_check(mapped_addrs[i], "reset value");
    check_value("csr_resv after reset", csr_resv, '0);
    check_value("csr_alpha after reset", csr_alpha, '0);
    check(irq === 1'b0, "irq low after reset");
    init_done = 1'b1;
    @(negedge clk);
    read_check(header("SBM_REG_STATUS"), "STATUS with init_done");
    randomize_occupancy();
    read_check(header("SBM_REG_FREE_CELLS"), "FREE_CELLS follows adm_free_count");
    for (int p = 0; p < PORTS; p++) read_check(offset("PORT_LEN", p), "PORT_LEN follows occupancy");
    for (int q = 0; q < QUEUES; q++)
      read_check(offset("QUEUE_LEN", q), "QUEUE_LEN follows occupancy");
  endtask

  task automatic test_access_types();
    apply_reset();
    foreach (read_only_addrs[i]) begin
      write_check(read_only_addrs[i], 32'hFFFF_FFFF, 4'hF, "write to a read-only register");
      read_check(read_only_addrs[i], "read-only register unchanged");
      write_check(header("SBM_REG_ERR_STATUS"), 32'hFFFF_FFFF, 4'hF, "clear errors");
    end
    write_check(header("SBM_REG_IRQ_ENABLE"), 32'hFFFF_FFFF, 4'hF, "IRQ_ENABLE all ones");
    read_check(header("SBM_REG_IRQ_ENABLE"), "IRQ_ENABLE keeps [2:0]");
    write_check(header("SBM_REG_IRQ_ENABLE"), 32'h0, 4'hF, "IRQ_ENABLE zero");
    for (int c = 0; c < CLASSES; c++) begin
      write_check(offset("ALPHA", c), 32'hFFFF_FFF0 | (c % 5), 4'hF, "ALPHA ignores upper bits");
      read_check(offset("ALPHA", c), "ALPHA read back");
      write_check(offset("RESV", c), 32'hFFFE_0000 | (c * 3 + 1), 4'hF, "RESV ignores upper bits");
      read_check(offset("RESV", c), "RESV read back");
    end
    check_value("csr_alpha drives the model", csr_alpha[2*4+:4], alpha_model[2]);
    check_value("csr_resv drives the model", csr_resv[5*RESV_W+:RESV_W], resv_model[5]);
  endtask

  task automatic test_strobes();
    logic [11:0] resv;
    apply_reset();
    resv = offset("RESV", 1);
    write_check(resv, 32'h0000_1234 % (NUM_CELLS / 8), 4'hF, "RESV full write");
    write_check(resv, 32'hFFFF_FF0B, 4'b0001, "RESV byte 0");
    read_check(resv, "RESV byte 0 merged");
    write_check(resv, 32'hFFFF_03FF, 4'b0010, "RESV byte 1");
    read_check(resv, "RESV byte 1 merged");
    write_check(resv, 32'hFFFF_FFFF, 4'b0000, "RESV no strobes");
    read_check(resv, "RESV unchanged without strobes");
    write_check(resv, 32'h0001_0000, 4'b0100, "RESV bit 16");
    read_check(resv, "RESV after bit 16");
    write_check(offset("ALPHA", 6), 32'h0000_0003, 4'hF, "ALPHA 3");
    write_check(offset("ALPHA", 6), 32'h0000_0007, 4'b1110, "ALPHA bad value without byte 0");
    read_check(offset("ALPHA", 6), "ALPHA unchanged without byte 0");
    write_check(header("SBM_REG_IRQ_ENABLE"), 32'h0000_0005, 4'b1110, "IRQ_ENABLE without byte 0");
    read_check(header("SBM_REG_IRQ_ENABLE"), "IRQ_ENABLE unchanged");
    write_check(header("SBM_REG_IRQ_ENABLE"), 32'h0000_0005, 4'b0001, "IRQ_ENABLE byte 0");
    read_check(header("SBM_REG_IRQ_ENABLE"), "IRQ_ENABLE written");
    write_check(header("SBM_REG_IRQ_ENABLE"), 32'hFFFF_FFFF, 4'b0001, "IRQ_ENABLE all");
    write_check(12'h01C, 32'h0, 4'hF, "set APB error");
    write_check(header("SBM_REG_ERR_STATUS"), 32'hFFFF_FFFF, 4'b1110, "W1C without byte 0");
    read_check(header("SBM_REG_ERR_STATUS"), "ERR_STATUS kept without byte 0");
    check(irq === 1'b1, "irq stays with the error kept");
  endtask

  task automatic test_errors();
    logic [11:0] unmapped[$];
    int limit;
    apply_reset();
    unmapped = '{
        12'h01C,
        12'h05C + 4,
        12'h07C,
        12'h0A0,
        12'h0FC,
        12'h500,
        12'h7FC,
        12'h800,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h105,
        12'h206,
        12'h023,
        12'h041
    };
    foreach (unmapped[i]) begin
      read_check(unmapped[i], "unmapped read");
      read_check(header("SBM_REG_ERR_STATUS"), "APB error after unmapped read");
      write_check(header("SBM_REG_ERR_STATUS"), header("SBM_ERR_APB_MASK"), 4'hF, "clear");
      write_check(unmapped[i], 32'hFFFF_FFFF, 4'hF, "unmapped write");
      read_check(header("SBM_REG_ERR_STATUS"), "APB error after unmapped write");
      write_check(header("SBM_REG_ERR_STATUS"), header("SBM_ERR_APB_MASK"), 4'hF, "clear");
    end

    // reservations up to exactly the buffer, then one cell more
    limit = NUM_CELLS / 8;
    write_check(offset("RESV", 0), limit - 7, 4'hF, "RESV near the limit");
    for (int c = 1; c < CLASSES; c++) write_check(offset("RESV", c), 1, 4'hF, "RESV one cell");
    read_check(header("SBM_REG_ERR_STATUS"), "no error at the limit");
    write_check(offset("RESV", 7), 2, 4'hF, "RESV one over the limit");
    read_check(header("SBM_REG_ERR_STATUS"), "reservation error");
    read_check(offset("RESV", 7), "refused RESV unchanged");
    write_check(offset("RESV", 0), limit + 1, 4'hF, "RESV alone over the limit");
    write_check(offset("RESV", 0), 0, 4'hF, "RESV freed");
    write_check(offset("RESV", 7), limit - 6, 4'hF, "RESV to the limit again");
    write_check(offset("RESV", 2), 32'h0001_FFFF, 4'hF, "RESV maximum field");
    for (int c = 0; c < CLASSES; c++) read_check(offset("RESV", c), "RESV after refusals");
    read_check(header("SBM_REG_ERR_STATUS"), "reservation error kept");
    write_check(header("SBM_REG_ERR_STATUS"), 32'h7, 4'hF, "clear");

    // every alpha code
    for (int value = 0; value < 16; value++) begin
      write_check(offset("ALPHA", value % CLASSES), value, 4'hF, "ALPHA code");
      read_check(offset("ALPHA", value % CLASSES), "ALPHA after write");
      read_check(header("SBM_REG_ERR_STATUS"), "ALPHA error bits");
      write_check(header("SBM_REG_ERR_STATUS"), 32'h7, 4'hF, "clear");
    end
  endtask

  task automatic set_all_errors();
    stat_cycle(4'b0001, 24'd0, {4{3'(`SBM_VERDICT_DROP_MALFORMED)}}, 4'd0, 24'd0);
    settle();
    write_check(offset("RESV", 0), NUM_CELLS, 4'hF, "set reservation error");
    write_check(12'h01C, 32'h0, 4'hF, "set APB error");
    read_check(header("SBM_REG_ERR_STATUS"), "all three errors");
  endtask

  task automatic test_w1c_irq();
    apply_reset();
    set_all_errors();
    write_check(header("SBM_REG_ERR_STATUS"), 32'h0, 4'hF, "W1C with zeros");
    read_check(header("SBM_REG_ERR_STATUS"), "zeros clear nothing");
    for (int b = 0; b < 3; b++) begin
      write_check(header("SBM_REG_ERR_STATUS"), 1 << b, 4'hF, "W1C one bit");
      read_check(header("SBM_REG_ERR_STATUS"), "one bit cleared");
    end
    for (int errors = 0; errors < 8; errors++) begin
      for (int enables = 0; enables < 8; enables++) begin
        apply_reset();
        write_check(header("SBM_REG_IRQ_ENABLE"), enables, 4'hF, "irq enables");
        if (errors[0]) begin
          stat_cycle(4'b0100, 24'd0, {4{3'(`SBM_VERDICT_DROP_MALFORMED)}}, 4'd0, 24'd0);
          settle();
        end
        if (errors[1]) write_check(offset("RESV", 4), NUM_CELLS, 4'hF, "reservation error");
        if (errors[2]) read_check(12'hFFC, "APB error");
        check(irq === |(errors[2:0] & enables[2:0]), $sformatf(
              "irq %0b for errors %03b enables %03b", irq, errors[2:0], enables[2:0]));
        read_check(header("SBM_REG_ERR_STATUS"), "errors for irq");
        write_check(header("SBM_REG_ERR_STATUS"), 32'h7, 4'hF, "clear for irq");
        check(irq === 1'b0, "irq low once cleared");
      end
    end
  endtask

  task automatic read_all_counters(string what);
    for (int q = 0; q < QUEUES; q++) begin
      read_check(offset("ADMITS", q), what);
      read_check(offset("DROPS", q), what);
      read_check(offset("PUSHOUTS", q), what);
    end
    read_check(header("SBM_REG_MALFORMED"), what);
  endtask

  task automatic test_counters();
    logic [2:0] admit;
    logic [2:0] pushout_admit;
    logic [2:0] policy;
    logic [2:0] threshold;
    logic [2:0] malformed;
    admit = header("SBM_VERDICT_ADMIT");
    pushout_admit = header("SBM_VERDICT_ADMIT_PUSHOUT");
    policy = header("SBM_VERDICT_DROP_POLICY");
    threshold = header("SBM_VERDICT_DROP_THRESHOLD");
    malformed = header("SBM_VERDICT_DROP_MALFORMED");
    apply_reset();

    // four lanes on one queue in one cycle
    stat_cycle(4'hF, {4{6'd9}}, {admit, pushout_admit, admit, pushout_admit}, 4'hF, {4{6'd9}});
    stat_cycle(4'hF, {4{6'd9}}, {policy, threshold, threshold, policy}, 4'h0, '0);
    stat_cycle(4'hF, {4{6'd63}}, {4{malformed}}, 4'hF, {4{6'd63}});
    settle();
    read_check(offset("ADMITS", 9), "four admits in one cycle");
    read_check(offset("DROPS", 9), "four drops in one cycle");
    read_check(offset("PUSHOUTS", 9), "four evictions in one cycle");
    read_check(offset("PUSHOUTS", 63), "four evictions on queue 63");
    read_check(header("SBM_REG_MALFORMED"), "four malformed in one cycle");
    read_check(offset("DROPS", 63), "malformed verdicts are not drops");

    // mixed lanes, some idle
    stat_cycle(4'b1011, {6'd1, 6'd2, 6'd1, 6'd1}, {admit, admit, policy, malformed}, 4'b0110, {
               6'd0, 6'd1, 6'd1, 6'd0});
    settle();
    read_all_counters("mixed lanes");

    // wrap at 32 bits
    stats.gen_queue[5].admit_count_reg = 32'hFFFF_FFFE;
    stats.gen_queue[5].pushout_count_reg = 32'hFFFF_FFFF;
    csr.malformed_count_reg = 32'hFFFF_FFFD;
    admits_model[5] = 32'hFFFF_FFFE;
    pushouts_model[5] = 32'hFFFF_FFFF;
    malformed_model = 32'hFFFF_FFFD;
    stat_cycle(4'hF, {4{6'd5}}, {4{admit}}, 4'h1, {4{6'd5}});
    stat_cycle(4'hF, {4{6'd5}}, {4{malformed}}, 4'h0, '0);
    settle();
    read_check(offset("ADMITS", 5), "ADMITS wraps");
    read_check(offset("PUSHOUTS", 5), "PUSHOUTS wraps");
    read_check(header("SBM_REG_MALFORMED"), "MALFORMED wraps");
  endtask

  task automatic random_stats(int cycles);
    for (int i = 0; i < cycles; i++) begin
      logic [23:0] queues;
      logic [11:0] codes;
      logic [23:0] evict_queues;
      int hot;
      hot = $urandom_range(0, QUEUES - 1);
      for (int lane = 0; lane < LANES; lane++) begin
        queues[lane*6+:6] = ($urandom_range(0, 1) != 0) ? hot : $urandom_range(0, QUEUES - 1);
        evict_queues[lane*6+:6] = ($urandom_range(0, 1) != 0) ? hot : $urandom_range(0, QUEUES - 1);
        codes[lane*3+:3] = $urandom_range(0, 7);
      end
      stat_cycle($urandom, queues, codes, $urandom, evict_queues);
    end
    settle();
  endtask

  function automatic logic [11:0] random_address();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 6) return mapped_addrs[$urandom_range(0, mapped_addrs.size()-1)];
    if (pick < 8) return $urandom_range(0, 12'h0FF) & 12'hFFC;
    return $urandom;
  endfunction

  function automatic logic [31:0] random_data();
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom;
      1: return $urandom_range(0, 15);
      2: return $urandom_range(0, NUM_CELLS / 16);
      default: return $urandom_range(0, NUM_CELLS / 4);
    endcase
  endfunction

  task automatic test_random(int ops);
    apply_reset();
    init_done = 1'b1;
    for (int i = 0; i < ops; i++) begin
      logic [11:0] addr;
      int pick;
      addr = random_address();
      pick = $urandom_range(0, 19);
      if (pick < 8) read_check(addr, "random read");
      else if (pick < 16) write_check(addr, random_data(), $urandom, "random write");
      else if (pick < 18) random_stats($urandom_range(1, 6));
      else if (pick < 19) randomize_occupancy();
      else repeat ($urandom_range(1, 3)) @(negedge clk);
    end
    read_all_counters("after random traffic");
    for (int c = 0; c < CLASSES; c++) begin
      read_check(offset("RESV", c), "RESV after random traffic");
      read_check(offset("ALPHA", c), "ALPHA after random traffic");
    end
  endtask

  initial begin
    list_registers();
    model_reset();
    test_header();
    @(negedge clk);
    test_first_cycle();
    test_held_through_reset();
    test_reset_values();
    test_access_types();
    test_strobes();
    test_errors();
    test_w1c_irq();
    test_counters();
    test_random(RANDOM_OPS);
    if (failed != 0 || passed == 0) $error("csr unit test failed");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $error("timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
