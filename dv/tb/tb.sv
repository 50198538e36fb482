`timescale 1ns / 1ps

module tb #(
    parameter int PUSHOUT      = 1,
    parameter int NUM_CELLS    = 1024,
    parameter int READ_LATENCY = 4
);

  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int NUM_PIPES = 4;
  localparam int NUM_PORTS = 8;
  localparam int NUM_QUEUES = 64;
  localparam int QUEUE_BITS = $clog2(NUM_QUEUES);
  localparam int SPLICES = 4;
  localparam int RECORD_WRITES = 2 * NUM_PIPES + SPLICES;
  localparam int MAX_CELLS = 72;
  localparam int MAX_LENGTH = 9216;
  localparam int VERDICT_LATENCY = 4;
  localparam int VERDICT_WINDOW = 8;
  localparam int START_WINDOW = 2048;
  localparam int DEQ_REQUESTS = 4;
  localparam int EVICT_WINDOW = 608856 + 15080 * (NUM_CELLS - 1);
  localparam int REPORT_DELAY = 2;
  localparam int CONFIG_DELAY = 2;
  localparam int RESV_LAG = 4;
  localparam int REGISTER_LAG = 8;

  // waits for the block to go quiet, never checked as bounds
  localparam int SETTLE_CYCLES = 2048;
  localparam int FREE_SETTLE = 64;
  localparam int EVICT_SETTLE = 200;

  // verdict codes
  localparam int ADMIT = 0;
  localparam int ADMIT_PUSHOUT = 1;
  localparam int DROP_POLICY = 2;
  localparam int DROP_THRESHOLD = 3;
  localparam int DROP_MALFORMED = 4;

  // register map
  localparam int REG_ID = 'h000;
  localparam int REG_BUILD = 'h004;
  localparam int REG_STATUS = 'h008;
  localparam int REG_FREE_CELLS = 'h00C;
  localparam int REG_ERR_STATUS = 'h010;
  localparam int REG_IRQ_ENABLE = 'h014;
  localparam int REG_MALFORMED = 'h018;
  localparam int REG_RESV = 'h020;
  localparam int REG_ALPHA = 'h040;
  localparam int REG_PORT_LEN = 'h080;
  localparam int REG_QUEUE_LEN = 'h100;
  localparam int REG_ADMITS = 'h200;
  localparam int REG_DROPS = 'h300;
  localparam int REG_PUSHOUTS = 'h400;
  localparam int ID_VALUE = 32'h5342_4D31;

  `include "sbm_tb_packet.svh"

  import "DPI-C" function int sbm_regs_known(input string name);
  import "DPI-C" function int sbm_regs_value(input string name);

  // the offsets and codes above must be the software header's
  function automatic void check_register_header();
    string names[$] = '{"SBM_REG_ID", "SBM_REG_BUILD", "SBM_REG_STATUS", "SBM_REG_FREE_CELLS",
                        "SBM_REG_ERR_STATUS", "SBM_REG_IRQ_ENABLE", "SBM_REG_MALFORMED",
                        "SBM_REG_RESV_BASE", "SBM_REG_ALPHA_BASE", "SBM_REG_PORT_LEN_BASE",
                        "SBM_REG_QUEUE_LEN_BASE", "SBM_REG_ADMIT_BASE", "SBM_REG_DROP_BASE",
                        "SBM_REG_PUSHOUT_BASE", "SBM_ID_VALUE", "SBM_VERDICT_ADMIT",
                        "SBM_VERDICT_ADMIT_PUSHOUT", "SBM_VERDICT_DROP_POLICY",
                        "SBM_VERDICT_DROP_THRESHOLD", "SBM_VERDICT_DROP_MALFORMED"};
    int values[$] = '{REG_ID, REG_BUILD, REG_STATUS, REG_FREE_CELLS, REG_ERR_STATUS,
                      REG_IRQ_ENABLE, REG_MALFORMED, REG_RESV, REG_ALPHA, REG_PORT_LEN,
                      REG_QUEUE_LEN, REG_ADMITS, REG_DROPS, REG_PUSHOUTS, ID_VALUE, ADMIT,
                      ADMIT_PUSHOUT, DROP_POLICY, DROP_THRESHOLD, DROP_MALFORMED};
    foreach (names[k]) begin
      check(sbm_regs_known(names[k]) != 0, $sformatf("%s missing from the register header",
                                                     names[k]));
      check(sbm_regs_value(names[k]) == values[k], $sformatf(
            "%s is 0x%0x in the register header, 0x%0x in the testbench", names[k],
            sbm_regs_value(names[k]), values[k]));
    end
  endfunction

  import "DPI-C" function void sbm_model_init(
    input int num_cells,
    input int read_latency,
    input int pushout
  );
  import "DPI-C" function void sbm_model_reset();
  import "DPI-C" function void sbm_model_set_evict_window(input int cycles);
  import "DPI-C" function void sbm_model_set_resv(
    input int cycle,
    input int cls,
    input int cells
  );
  import "DPI-C" function void sbm_model_set_alpha(
    input int cycle,
    input int cls,
    input int exponent
  );
  import "DPI-C" function void sbm_model_descriptor(
    input int cycle,
    input int pipe,
    input int id,
    input int port,
    input int cls,
    input int length
  );
  import "DPI-C" function void sbm_model_verdict(
    input int cycle,
    input int pipe,
    input int id,
    input int code,
    input int victim_port,
    input int victim_class
  );
  import "DPI-C" function void sbm_model_address(
    input int cycle,
    input int id,
    input int address,
    input int last
  );
  import "DPI-C" function void sbm_model_request(
    input int cycle,
    input int port,
    input int cls
  );
  import "DPI-C" function void sbm_model_start(
    input int cycle,
    input int port
  );
  import "DPI-C" function void sbm_model_first_beat(
    input int cycle,
    input int port,
    input int id
  );
  import "DPI-C" function void sbm_model_beat(
    input int cycle,
    input int port,
    input int id
  );
  import "DPI-C" function void sbm_model_evict(
    input int cycle,
    input int lane,
    input int queue_index,
    input int first_cell,
    input int cells
  );
  import "DPI-C" function int sbm_model_tick(input int cycle);
  import "DPI-C" function int sbm_model_finish(input int cycle);
  import "DPI-C" function string sbm_model_error();
  import "DPI-C" function int sbm_model_count(input int which);
  import "DPI-C" function int sbm_model_queue_len(input int queue_index);
  import "DPI-C" function int sbm_model_port_len(input int port);
  import "DPI-C" function int sbm_model_free();
  import "DPI-C" function int sbm_model_queue_elig(input int queue_index);
  import "DPI-C" function int sbm_model_queue_beyond(input int queue_index);
  import "DPI-C" function int sbm_model_queue_window(input int queue_index);
  import "DPI-C" function int sbm_model_queue_tracked(input int queue_index);
  import "DPI-C" function int sbm_model_cycle();
  import "DPI-C" function int sbm_model_history(
    input int which,
    input int index,
    input int cycle
  );

  // model history selectors
  localparam int HISTORY_FREE = 0;
  localparam int HISTORY_QUEUE_LEN = 1;
  localparam int HISTORY_PORT_LEN = 2;

  // model counter selectors
  localparam int COUNT_VERDICTS = 0;
  localparam int COUNT_PUSHOUT_VERDICTS = 1;
  localparam int COUNT_EVICTIONS = 2;
  localparam int COUNT_INVERSIONS = 3;
  localparam int COUNT_PORT_DEVIATIONS = 4;
  localparam int COUNT_BEYOND_DECISIONS = 5;
  localparam int COUNT_CHECKS = 6;
  localparam int COUNT_ERRORS = 7;
  localparam int COUNT_FREE_CELLS = 8;
  localparam int COUNT_STARTS = 9;
  localparam int COUNT_EMPTY_RESPONSES = 10;
  localparam int COUNT_POLICY_DROPS = 11;
  localparam int COUNT_NAMED_EVICTIONS = 12;
  localparam int COUNT_BEYOND_EVICTIONS = 13;
  localparam int COUNT_SURPLUS_REUSE = 14;
  localparam int COUNT_START_CLAIM_MEETINGS = 15;
  localparam int COUNT_PENDING_EVICTIONS = 16;
  localparam int COUNT_COMMITS = 17;
  localparam int COUNT_ADMITTED_CELLS = 18;
  localparam int COUNT_DROP_DEVIATIONS = 19;
  localparam int COUNT_REFILLED_CLAIMS = 20;

  // dut ports
  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic [         NUM_PIPES-1:0] s_desc_valid;
  wire  [         NUM_PIPES-1:0] s_desc_ready;
  logic [       NUM_PIPES*3-1:0] s_desc_port;
  logic [       NUM_PIPES*3-1:0] s_desc_class;
  logic [      NUM_PIPES*14-1:0] s_desc_length;
  wire  [         NUM_PIPES-1:0] m_verdict_valid;
  wire  [       NUM_PIPES*3-1:0] m_verdict_code;
  wire  [       NUM_PIPES*3-1:0] m_verdict_victim_port;
  wire  [       NUM_PIPES*3-1:0] m_verdict_victim_class;
  wire  [         NUM_PIPES-1:0] m_wr_valid;
  logic [         NUM_PIPES-1:0] m_wr_ready;
  wire  [       NUM_PIPES*2-1:0] m_wr_count;
  wire  [  NUM_PIPES*CELL_W-1:0] m_wr_cell0;
  wire  [  NUM_PIPES*CELL_W-1:0] m_wr_cell1;
  wire  [         NUM_PIPES-1:0] m_wr_last;
  logic [         NUM_PORTS-1:0] s_deq_valid;
  wire  [         NUM_PORTS-1:0] s_deq_ready;
  logic [       NUM_PORTS*3-1:0] s_deq_class;
  wire  [         NUM_PORTS-1:0] m_deq_valid;
  logic [         NUM_PORTS-1:0] m_deq_ready;
  wire  [  NUM_PORTS*CELL_W-1:0] m_deq_cell;
  wire  [         NUM_PORTS-1:0] m_deq_first;
  wire  [         NUM_PORTS-1:0] m_deq_last;
  wire  [      NUM_PORTS*14-1:0] m_deq_length;
  wire  [         NUM_PORTS-1:0] m_deq_empty;
  wire  [         NUM_PORTS-1:0] m_deq_start;
  wire  [        NUM_QUEUES-1:0] m_queue_nonempty;
  wire  [         NUM_PIPES-1:0] m_evict_valid;
  wire  [       NUM_PIPES*6-1:0] m_evict_queue;
  wire  [  NUM_PIPES*CELL_W-1:0] m_evict_cell;
  wire  [       NUM_PIPES*7-1:0] m_evict_cells;
  logic                          s_apb_psel;
  logic                          s_apb_penable;
  logic                          s_apb_pwrite;
  logic [                  11:0] s_apb_paddr;
  logic [                  31:0] s_apb_pwdata;
  logic [                   3:0] s_apb_pstrb;
  logic [                   2:0] s_apb_pprot;
  wire                           s_apb_pready;
  wire  [                  31:0] s_apb_prdata;
  wire                           s_apb_pslverr;
  wire                           irq;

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

  // results
  int cycle = 0;
  int checks_passed = 0;
  int checks_failed = 0;
  string test_name;

  function automatic void report_summary();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $error("[%0d] %s", cycle, message);
      if (checks_failed >= 20) begin
        $display("too many failures, test %s stopped", test_name);
        report_summary();
        $finish;
      end
    end
  endfunction

  // model errors end the run, because the model's state no longer follows the block
  bit model_beyond_decision = 0;
  bit model_surplus_reuse = 0;
  bit model_start_claim_meeting = 0;
  bit model_refilled_claim = 0;
  int model_beyond_seen = 0;
  int model_surplus_seen = 0;
  int model_meetings_seen = 0;
  int model_refilled_seen = 0;
  int first_beyond_cycle = -1;

  function automatic void model_tick();
    int count;
    if (sbm_model_tick(cycle) != 0) begin
      check(0, $sformatf("model: %s", sbm_model_error()));
      dump_state();
      dump_model_state();
      $display("test %s stopped at the first model error", test_name);
      report_summary();
      $finish;
    end

    // the model decides two cycles behind the ports
    count = sbm_model_count(COUNT_BEYOND_DECISIONS);
    model_beyond_decision = count > model_beyond_seen;
    if (model_beyond_decision && first_beyond_cycle < 0) first_beyond_cycle = cycle - 2;
    model_beyond_seen = count;
    count = sbm_model_count(COUNT_SURPLUS_REUSE);
    model_surplus_reuse = count > model_surplus_seen;
    model_surplus_seen = count;
    count = sbm_model_count(COUNT_START_CLAIM_MEETINGS);
    model_start_claim_meeting = count > model_meetings_seen;
    model_meetings_seen = count;
    count = sbm_model_count(COUNT_REFILLED_CLAIMS);
    model_refilled_claim = count > model_refilled_seen;
    model_refilled_seen = count;
  endfunction

  function automatic void dump_model_state();
    $display("model state after decision cycle %0d: F %0d", sbm_model_cycle(), sbm_model_free());
    for (int q = 0; q < 64; q++)
      if (sbm_model_queue_len(q) != 0)
        $display("  queue %0d: len %0d, elig %0d, window %0d of %0d tracked packets, beyond %0d",
                 q, sbm_model_queue_len(q), sbm_model_queue_elig(q), sbm_model_queue_window(q),
                 sbm_model_queue_tracked(q), sbm_model_queue_beyond(q));
  endfunction

  function automatic void model_restart();
    sbm_model_reset();
    model_beyond_seen = 0;
    model_surplus_seen = 0;
    model_meetings_seen = 0;
    model_refilled_seen = 0;
  endfunction

  sbm_model_cover model_cover (
      .clk                (clk),
      .rst_n              (rst_n),
      .beyond_decision    (model_beyond_decision),
      .surplus_reuse      (model_surplus_reuse),
      .start_claim_meeting(model_start_claim_meeting),
      .refilled_claim     (model_refilled_claim)
  );

  // scoreboard state
  int next_packet_id = 1;
  int last_progress = 0;
  int watchdog_limit;
  int cycle_limit;
  int evict_window;
  bit evict_trace;
  sbm_packet packets[int];
  sbm_packet wait_verdict[NUM_PIPES][$];
  sbm_packet wait_address[NUM_PIPES][$];
  sbm_packet queue_list[NUM_QUEUES][$];
  cell_state_e cell_state[NUM_CELLS];
  int cell_owner[NUM_CELLS];
  int cell_ready_cycle[NUM_CELLS];
  int unsigned cell_data[NUM_CELLS];
  cell_read_t reads[$];
  int evicted_cells_of_queue[NUM_QUEUES];
  int commits_of_queue[NUM_QUEUES];
  int evict_events = 0;
  int last_evict_cycle = -1;
  int first_evict_cycle = -1;
  int pushout_verdicts = 0;
  int verdict_count[8];
  int malformed_sent = 0;
  int deliveries = 0;
  int desc_ready_cycle = -1;
  int reset_cycles = 0;
  int resets = 0;
  int last_reset_cycle = -1;
  int active_cycles = 0;
  int desc_ready_cycles = 0;
  int deq_ready_cycle = -1;
  int deq_request_cycle[NUM_PORTS];
  int deq_offer_cycle[NUM_PORTS];
  bit deq_offered[NUM_PORTS];
  int deq_first_id[NUM_PORTS];
  int deq_start_cycle[NUM_PORTS];

  // requests a port holds, from the handshake to the last beat's handshake, oldest first
  int deq_held_class[NUM_PORTS][$];
  int deq_held_cycle[NUM_PORTS][$];
  int deq_held_start[NUM_PORTS][$];
  int deq_started[NUM_PORTS];

  // a beat not taken must be offered again unchanged
  bit deq_beat_held[NUM_PORTS];
  logic [CELL_W+17-1:0] deq_beat_fields[NUM_PORTS];
  int verdict_latency_min = 0;
  int verdict_latency_max = 0;
  int verdicts_seen = 0;
  int first_beat_latency_max = 0;

  register_read_t register_reads[$];
  int register_checks = 0;
  bit register_reader_on = 0;
  bit register_reader_busy = 0;

  // register values the model is given, from the accepted writes
  int unsigned resv_written[8];
  int unsigned alpha_written[8];
  int last_config_write = -1;

  // driver state
  descriptor_t directed_desc[NUM_PIPES][$];
  int directed_deq[NUM_PORTS][$];
  bit desc_random = 0;
  int desc_load = 0;
  int port_mode = 0;  // 0 uniform, 1 skewed, 2 zipf, 3 fixed
  int fixed_port = 0;
  int class_mode = 0;  // 0 uniform, 1 fixed
  int fixed_class = 0;
  int length_mode = 0;  // 0 uniform, 1 mixed, 2 fixed, 3 mostly jumbo
  int fixed_length = 64;
  int malformed_percent = 0;
  int wr_ready_percent[NUM_PIPES];
  int deq_ready_percent[NUM_PORTS];
  bit deq_random = 0;
  bit deq_single = 0;  // random requests only to a port that holds none
  int deq_load = 0;
  bit deq_busy[NUM_PORTS];
  int deq_class_of[NUM_PORTS];
  sbm_packet deq_packet[NUM_PORTS];
  int deq_beat[NUM_PORTS];
  int desc_packet_id[NUM_PIPES];
  bit in_reset = 1;

  function automatic int unsigned data_pattern(int packet_id, int index);
    return (packet_id * 32'h9E37_79B9) ^ (index * 32'h85EB_CA6B) ^ 32'h5BD1_E995;
  endfunction

  function automatic void note_progress();
    last_progress = cycle;
  endfunction

  // forget everything in flight; the block loses it at reset
  function automatic void forget_state();
    foreach (packets[id]) begin
      if (packets[id].state == PKT_WAIT_VERDICT || packets[id].state == PKT_WAIT_ADDRESS ||
          packets[id].state == PKT_QUEUED)
        packets[id].state = PKT_LOST;
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      wait_verdict[p].delete();
      wait_address[p].delete();
    end
    for (int q = 0; q < NUM_QUEUES; q++) queue_list[q].delete();
    for (int c = 0; c < NUM_CELLS; c++) begin
      cell_state[c] = CELL_FREE;
      cell_owner[c] = 0;
      cell_ready_cycle[c] = 0;
    end
    reads.delete();
    desc_ready_cycle = -1;
    deq_ready_cycle = -1;
    for (int j = 0; j < NUM_PORTS; j++) begin
      deq_busy[j] = 0;
      deq_offered[j] = 0;
      deq_packet[j] = null;
      deq_beat[j] = 0;
      deq_held_class[j].delete();
      deq_held_cycle[j].delete();
      deq_held_start[j].delete();
      deq_started[j] = 0;
      deq_beat_held[j] = 0;
    end
  endfunction

  function automatic int free_cell_count();
    int count = 0;
    for (int c = 0; c < NUM_CELLS; c++) if (cell_state[c] == CELL_FREE) count++;
    return count;
  endfunction

  // random descriptor fields
  function automatic int draw_port();
    int weight;
    case (port_mode)
      1: return ($urandom_range(99) < 50) ? 0 : $urandom_range(7);
      2: begin
        weight = $urandom_range(2282);
        for (int p = 0; p < NUM_PORTS; p++) begin
          weight -= 840 / (p + 1);
          if (weight < 0) return p;
        end
        return 7;
      end
      3: return fixed_port;
      default: return $urandom_range(7);
    endcase
  endfunction

  function automatic int draw_length();
    int pick;
    if ($urandom_range(99) < malformed_percent) begin
      pick = $urandom_range(3);
      return (pick == 0) ? 0 : (pick == 1) ? MAX_LENGTH + 1 : $urandom_range(16383, MAX_LENGTH + 1);
    end
    case (length_mode)
      1: begin
        pick = $urandom_range(99);
        if (pick < 40) return 64;
        if (pick < 55) return 129;
        if (pick < 80) return $urandom_range(1500, 65);
        return MAX_LENGTH;
      end
      2: return fixed_length;
      3: return ($urandom_range(99) < 70) ? MAX_LENGTH : $urandom_range(MAX_LENGTH, 1);
      default: return $urandom_range(MAX_LENGTH, 1);
    endcase
  endfunction

  function automatic int draw_deq_class(int port);
    int start = $urandom_range(7);
    if ($urandom_range(99) < 80) begin
      for (int k = 0; k < 8; k++) begin
        int c = (start + k) % 8;
        if (queue_list[port*8+c].size() != 0) return c;
      end
    end
    return start;
  endfunction

  // descriptor and dequeue handshakes, verdicts, addresses, evictions
  task automatic sample_reads();
    while (reads.size() != 0 && reads[0].due <= cycle) begin
      cell_read_t r = reads.pop_front();
      check(cell_data[r.address] == data_pattern(r.packet_id, r.index), $sformatf(
            "data of cell %0d read for packet %0d index %0d was overwritten", r.address, r.packet_id,
            r.index));
      check(cell_state[r.address] == CELL_READING, $sformatf("cell %0d changed owner while read",
                                                          r.address));
      cell_state[r.address] = CELL_FREE;
    end
  endtask

  task automatic sample_evictions();
    for (int k = 0; k < NUM_PIPES; k++) begin
      if (m_evict_valid[k]) begin
        int queue = m_evict_queue[k*6+:6];
        int first = m_evict_cell[k*CELL_W+:CELL_W];
        int count = m_evict_cells[k*7+:7];
        int owner = cell_owner[first];
        sbm_packet pkt;
        sbm_model_evict(cycle, k, queue, first, count);
        note_progress();
        evict_events++;
        if (first_evict_cycle < 0) first_evict_cycle = cycle;
        last_evict_cycle = cycle;
        check(PUSHOUT != 0, "eviction event in the drop-tail build");
        check(cell_state[first] == CELL_QUEUED, $sformatf(
              "eviction names cell %0d which is not queued (state %0d, packet %0d)", first,
              cell_state[first], owner));
        if (cell_state[first] != CELL_QUEUED) continue;
        pkt = packets[owner];
        check(pkt.queue == queue && pkt.addresses[0] == first && pkt.cells == count, $sformatf(
              "eviction queue %0d cell %0d count %0d does not match packet %0d (queue %0d cell %0d count %0d)",
              queue, first, count, pkt.id, pkt.queue, pkt.addresses[0], pkt.cells));
        check(pkt.state == PKT_QUEUED, $sformatf("eviction of packet %0d in state %0d", pkt.id,
                                                 pkt.state));
        if (pkt.queue != queue || pkt.addresses[0] != first || pkt.state != PKT_QUEUED) continue;
        for (int i = 0; i < queue_list[queue].size(); i++) begin
          if (queue_list[queue][i] == pkt) begin
            queue_list[queue].delete(i);
            break;
          end
        end
        pkt.state = PKT_EVICTED;
        evicted_cells_of_queue[queue] += pkt.cells;
        foreach (pkt.addresses[i]) begin
          cell_state[pkt.addresses[i]] = CELL_FREE;
          cell_ready_cycle[pkt.addresses[i]] = cycle + 1;
        end
      end
    end
  endtask

  // The packet of a response is known when its first beat is offered. Packets
  // ahead of it in the queue were claimed, so they must be evicted later.
  function automatic void start_response(int port, int address);
    int queue = port * 8 + deq_class_of[port];
    int owner = cell_owner[address];
    int index = -1;
    sbm_packet pkt;
    if (cell_state[address] == CELL_QUEUED) begin
      for (int i = 0; i < queue_list[queue].size(); i++) begin
        if (queue_list[queue][i].id == owner) begin
          index = i;
          break;
        end
      end
    end
    check(index >= 0, $sformatf(
          "port %0d class %0d answers with cell %0d, which starts no packet queued there", port,
          deq_class_of[port], address));
    if (index < 0) begin
      deq_first_id[port] = 0;
      sbm_model_first_beat(cycle, port, 0);
      return;
    end
    pkt = queue_list[queue][index];
    check(!pkt.passed, $sformatf("packet %0d starts after a younger packet of queue %0d started",
                                 pkt.id, queue));
    for (int i = 0; i < index; i++) queue_list[queue][i].passed = 1;
    queue_list[queue].delete(index);
    pkt.state = PKT_STARTED;
    deq_packet[port] = pkt;
    deq_beat[port] = 0;
    deq_first_id[port] = pkt.id;
    sbm_model_first_beat(cycle, port, pkt.id);
  endfunction

  // the oldest held request is the one being answered
  function automatic void end_response(int port);
    void'(deq_held_class[port].pop_front());
    void'(deq_held_cycle[port].pop_front());
    void'(deq_held_start[port].pop_front());
    if (deq_started[port] > 0) deq_started[port]--;
    deq_offered[port] = 0;
    deq_packet[port] = null;
    deq_busy[port] = deq_held_class[port].size() != 0;
    if (deq_busy[port]) deq_class_of[port] = deq_held_class[port][0];
  endfunction

  // ready in cycle t exactly when the sweep has ended and fewer than DEQ_REQUESTS requests
  // are held at the end of cycle t - 1
  function automatic void check_deq_ready();
    for (int j = 0; j < NUM_PORTS; j++) begin
      bit expected = desc_ready_cycle >= 0 && deq_held_class[j].size() < DEQ_REQUESTS;
      if (s_deq_ready[j] !== expected)
        check(0, $sformatf("port %0d s_deq_ready %b with %0d requests held, expected %b", j,
                           s_deq_ready[j], deq_held_class[j].size(), expected));
    end
  endfunction

  task automatic sample_dequeue();
    for (int j = 0; j < NUM_PORTS; j++) begin
      logic [CELL_W+17-1:0] fields = {m_deq_cell[j*CELL_W+:CELL_W], m_deq_length[j*14+:14],
                                      m_deq_first[j], m_deq_last[j], m_deq_empty[j]};
      if (deq_beat_held[j])
        check(m_deq_valid[j] && fields == deq_beat_fields[j], $sformatf(
              "port %0d beat not taken in the cycle before is withdrawn or changed", j));
      deq_beat_held[j] = m_deq_valid[j] && !m_deq_ready[j];
      deq_beat_fields[j] = fields;

      // m_deq_start in g + 1 starts the oldest held request not yet started
      if (m_deq_start[j]) begin
        sbm_model_start(cycle, j);
        if (deq_started[j] < deq_held_start[j].size()) begin
          deq_held_start[j][deq_started[j]] = cycle - 1;
          deq_started[j]++;
        end
      end

      if (m_deq_valid[j] && !deq_busy[j])
        check(0, $sformatf("dequeue valid on port %0d without a request", j));

      if (m_deq_valid[j] && deq_busy[j] && !deq_offered[j]) begin
        deq_offered[j] = 1;
        deq_offer_cycle[j] = cycle;
        deq_start_cycle[j] = deq_held_start[j][0];
        if (cycle - deq_held_cycle[j][0] > first_beat_latency_max)
          first_beat_latency_max = cycle - deq_held_cycle[j][0];
        deq_packet[j] = null;
        check(m_deq_first[j], $sformatf("port %0d response does not begin with first", j));
        if (m_deq_empty[j]) begin
          deq_first_id[j] = -1;
          sbm_model_first_beat(cycle, j, -1);
        end else begin
          start_response(j, m_deq_cell[j*CELL_W+:CELL_W]);
        end
      end

      if (m_deq_valid[j] && m_deq_ready[j] && deq_busy[j]) begin
        int address = m_deq_cell[j*CELL_W+:CELL_W];
        int length = m_deq_length[j*14+:14];
        int queue = j * 8 + deq_class_of[j];
        bit first = m_deq_first[j];
        bit last = m_deq_last[j];
        sbm_packet pkt = deq_packet[j];
        note_progress();
        if (deq_first_id[j] < 0) begin
          check(m_deq_empty[j] && first && last && address == 0 && length == 0, $sformatf(
                "port %0d empty response needs empty, first, last, cell 0 and length 0", j));
          sbm_model_beat(cycle, j, -1);
          end_response(j);
          continue;
        end
        if (pkt == null) begin
          // the first beat named no queued packet, already reported
          if (last) end_response(j);
          continue;
        end
        sbm_model_beat(cycle, j, pkt.id);
        check((first == (deq_beat[j] == 0)) && !m_deq_empty[j], $sformatf(
              "port %0d first flag %0b or empty flag %0b on beat %0d", j, first, m_deq_empty[j],
              deq_beat[j]));
        begin
          int index = deq_beat[j];
          check(index < pkt.cells, $sformatf("port %0d sent beat %0d of a %0d-cell packet", j,
                                             index, pkt.cells));
          if (index < pkt.cells) begin
            check(address == pkt.addresses[index], $sformatf(
                  "port %0d beat %0d of packet %0d: cell %0d, expected %0d (queue %0d)", j, index,
                  pkt.id, address, pkt.addresses[index], queue));
            check(length == pkt.length, $sformatf("port %0d length %0d, expected %0d", j, length,
                                                  pkt.length));
            check(last == (index == pkt.cells - 1), $sformatf(
                  "port %0d last flag %0d on beat %0d of %0d", j, last, index, pkt.cells));
            check(cell_state[address] == CELL_QUEUED && cell_owner[address] == pkt.id, $sformatf(
                  "port %0d reads cell %0d not owned by packet %0d", j, address, pkt.id));
            cell_state[address] = CELL_READING;
            cell_ready_cycle[address] = cycle + READ_LATENCY;
            reads.push_back('{due: cycle + READ_LATENCY, address: address, packet_id: pkt.id,
                              index: index});
          end
          deq_beat[j]++;
          if (last || deq_beat[j] >= pkt.cells) begin
            end_response(j);
            deliveries++;
          end
        end
      end
    end
  endtask

  task automatic sample_verdicts();
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (m_verdict_valid[p]) begin
        int code = m_verdict_code[p*3+:3];
        int victim_port = m_verdict_victim_port[p*3+:3];
        int victim_class = m_verdict_victim_class[p*3+:3];
        int latency;
        sbm_packet pkt;
        note_progress();
        check(wait_verdict[p].size() != 0, $sformatf("verdict on pipe %0d without a descriptor",
                                                      p));
        if (wait_verdict[p].size() == 0) continue;
        pkt = wait_verdict[p].pop_front();
        pkt.code = code;
        pkt.victim_port = victim_port;
        pkt.victim_class = victim_class;
        pkt.verdict_cycle = cycle;
        verdict_count[code]++;
        latency = cycle - pkt.handshake_cycle;
        if (verdicts_seen == 0 || latency < verdict_latency_min) verdict_latency_min = latency;
        if (verdicts_seen == 0 || latency > verdict_latency_max) verdict_latency_max = latency;
        verdicts_seen++;
        check(latency == VERDICT_LATENCY, $sformatf(
              "pipe %0d packet %0d: verdict %0d cycles after its descriptor, expected %0d", p,
              pkt.id, latency, VERDICT_LATENCY));
        check(pkt.malformed == (code == DROP_MALFORMED), $sformatf(
              "packet %0d of length %0d got code %0d", pkt.id, pkt.length, code));
        if (PUSHOUT != 0)
          check(code == ADMIT || code == ADMIT_PUSHOUT || code == DROP_POLICY ||
                code == DROP_MALFORMED, $sformatf("code %0d illegal in the push-out build", code));
        else
          check(code == ADMIT || code == DROP_THRESHOLD || code == DROP_MALFORMED, $sformatf(
                "code %0d illegal in the drop-tail build", code));
        if (code != ADMIT_PUSHOUT)
          check(victim_port == 0 && victim_class == 0, $sformatf(
                "victim fields %0d/%0d with code %0d", victim_port, victim_class, code));
        else pushout_verdicts++;
        sbm_model_verdict(cycle, p, pkt.id, code, victim_port, victim_class);
        if (code == ADMIT || code == ADMIT_PUSHOUT) begin
          pkt.state = PKT_WAIT_ADDRESS;
          wait_address[p].push_back(pkt);
        end else begin
          pkt.state = PKT_DROPPED;
        end
      end
      if (wait_verdict[p].size() != 0 &&
          cycle - wait_verdict[p][0].handshake_cycle > VERDICT_LATENCY) begin
        check(0, $sformatf("pipe %0d packet %0d got no verdict %0d cycles after its descriptor",
                           p, wait_verdict[p][0].id, VERDICT_LATENCY));
        void'(wait_verdict[p].pop_front());
      end
    end
  endtask

  task automatic take_address(sbm_packet pkt, int address, bit last);
    check(cell_state[address] == CELL_FREE && cycle >= cell_ready_cycle[address], $sformatf(
          "pipe %0d gives out cell %0d for packet %0d, which is not free (state %0d, owner %0d, free from %0d)",
          pkt.pipe, address, pkt.id, cell_state[address], cell_owner[address], cell_ready_cycle[address]));
    cell_state[address] = CELL_IN_FLIGHT;
    cell_owner[address] = pkt.id;
    cell_data[address] = data_pattern(pkt.id, pkt.addresses.size());
    pkt.addresses.push_back(address);
    sbm_model_address(cycle, pkt.id, address, last);
  endtask

  task automatic sample_addresses();
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (m_wr_valid[p] && m_wr_ready[p]) begin
        int count = m_wr_count[p*2+:2];
        sbm_packet pkt;
        note_progress();
        check(wait_address[p].size() != 0, $sformatf(
              "pipe %0d write addresses without an admitted packet", p));
        if (wait_address[p].size() == 0) continue;
        pkt = wait_address[p][0];
        check(count == 1 || count == 2, $sformatf("pipe %0d beat count %0d", p, count));
        check(pkt.addresses.size() + count <= pkt.cells, $sformatf(
              "pipe %0d beat overruns packet %0d (%0d cells)", p, pkt.id, pkt.cells));
        take_address(pkt, m_wr_cell0[p*CELL_W+:CELL_W], m_wr_last[p] && count != 2);
        if (count == 2) take_address(pkt, m_wr_cell1[p*CELL_W+:CELL_W], m_wr_last[p]);
        check(m_wr_last[p] == (pkt.addresses.size() >= pkt.cells), $sformatf(
              "pipe %0d last flag %0d after %0d of %0d cells", p, m_wr_last[p],
              pkt.addresses.size(), pkt.cells));
        if (m_wr_last[p] || pkt.addresses.size() >= pkt.cells) begin
          void'(wait_address[p].pop_front());
          pkt.state = PKT_QUEUED;
          pkt.commit_cycle = cycle;
          foreach (pkt.addresses[i]) cell_state[pkt.addresses[i]] = CELL_QUEUED;
          queue_list[pkt.queue].push_back(pkt);
          commits_of_queue[pkt.queue]++;
        end
      end
    end
  endtask

  task automatic sample_descriptors();
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (s_desc_valid[p] && s_desc_ready[p]) begin
        sbm_packet pkt = new(next_packet_id, p, s_desc_port[p*3+:3], s_desc_class[p*3+:3],
                             s_desc_length[p*14+:14], cycle);
        next_packet_id++;
        desc_packet_id[p] = pkt.id;
        packets[pkt.id] = pkt;
        wait_verdict[p].push_back(pkt);
        if (pkt.malformed) malformed_sent++;
        sbm_model_descriptor(cycle, p, pkt.id, pkt.port, pkt.cls, pkt.length);
        note_progress();
      end
    end
  endtask

  task automatic sample_requests();
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (s_deq_valid[j] && s_deq_ready[j]) begin
        int cls = s_deq_class[j*3+:3];
        if (!deq_busy[j]) begin
          deq_offered[j] = 0;
          deq_packet[j] = null;
          deq_class_of[j] = cls;
        end
        deq_busy[j] = 1;
        deq_held_class[j].push_back(cls);
        deq_held_cycle[j].push_back(cycle);
        deq_held_start[j].push_back(-1);
        deq_request_cycle[j] = cycle;
        note_progress();
        sbm_model_request(cycle, j, cls);
      end
    end
  endtask

  // accepted RESV and ALPHA writes reach the model with their access cycle, and occupancy
  // reads are kept for the check against the model's states
  task automatic sample_apb();
    int address = s_apb_paddr;
    int c;
    if (!(s_apb_psel && s_apb_penable && s_apb_pready) || s_apb_pslverr) return;
    if (address[1:0] != 0) return;
    if (!s_apb_pwrite) begin
      if (address == REG_FREE_CELLS || (address >= REG_PORT_LEN && address < REG_PORT_LEN + 32) ||
          (address >= REG_QUEUE_LEN && address < REG_QUEUE_LEN + 256))
        register_reads.push_back('{cycle: cycle, address: address, value: s_apb_prdata});
      return;
    end
    if (address >= REG_RESV && address < REG_RESV + 32) begin
      c = (address - REG_RESV) / 4;
      for (int b = 0; b < 4; b++)
        if (s_apb_pstrb[b]) resv_written[c][b*8+:8] = s_apb_pwdata[b*8+:8];
      resv_written[c] &= 32'h1FFFF;
      last_config_write = cycle;
      sbm_model_set_resv(cycle, c, resv_written[c]);
    end else if (address >= REG_ALPHA && address < REG_ALPHA + 32) begin
      c = (address - REG_ALPHA) / 4;
      if (s_apb_pstrb[0]) alpha_written[c] = s_apb_pwdata[3:0];
      last_config_write = cycle;
      sbm_model_set_alpha(cycle, c, $signed(alpha_written[c][3:0]));
    end
  endtask

  task automatic check_reset_outputs();
    check(s_desc_ready == 0 && s_deq_ready == 0 && m_verdict_valid == 0 && m_wr_valid == 0 &&
          m_deq_valid == 0 && m_evict_valid == 0 && m_deq_start == 0,
          "valid or ready output high with rst_n low");
  endtask

  function automatic void dump_state();
    for (int p = 0; p < NUM_PIPES; p++)
      $display("pipe %0d: valid %0b ready %0b, %0d wait verdict, %0d wait addresses, wr valid %0b",
               p, s_desc_valid[p], s_desc_ready[p], wait_verdict[p].size(),
               wait_address[p].size(), m_wr_valid[p]);
    for (int j = 0; j < NUM_PORTS; j++)
      $display("port %0d: request valid %0b ready %0b, busy %0b, class %0d, beat valid %0b ready %0b",
               j, s_deq_valid[j], s_deq_ready[j], deq_busy[j], deq_class_of[j], m_deq_valid[j],
               m_deq_ready[j]);
    $display("scoreboard free cells %0d", free_cell_count());
  endfunction

  // push-out verdicts, eviction events and descriptor ready, per cycle with +EVICT_TRACE
  function automatic void trace_pushouts();
    string line = "";
    for (int p = 0; p < NUM_PIPES; p++)
      if (m_verdict_valid[p] && m_verdict_code[p*3+:3] == ADMIT_PUSHOUT)
        line = {line, $sformatf(" claim%0d q%0d", p, m_verdict_victim_port[p*3+:3] * 8 +
                                                     m_verdict_victim_class[p*3+:3])};
    for (int k = 0; k < NUM_PIPES; k++)
      if (m_evict_valid[k])
        line = {line, $sformatf(" lane%0d q%0d cell %0d of %0d", k, m_evict_queue[k*6+:6],
                                m_evict_cell[k*CELL_W+:CELL_W], m_evict_cells[k*7+:7])};
    if (line != "") $display("[%0d] trace ready %b%s", cycle, s_desc_ready, line);
  endfunction

  // next values of the driven inputs
  task automatic drive_inputs();
    for (int p = 0; p < NUM_PIPES; p++) begin
      bit take = s_desc_valid[p] && s_desc_ready[p] && rst_n;
      if (!s_desc_valid[p] || take) begin
        descriptor_t d;
        bit offer = 0;
        if (directed_desc[p].size() != 0) begin
          d = directed_desc[p].pop_front();
          offer = 1;
        end else if (desc_random && $urandom_range(99) < desc_load) begin
          d.port = draw_port();
          d.cls = (class_mode == 1) ? fixed_class : $urandom_range(7);
          d.length = draw_length();
          offer = 1;
        end
        s_desc_valid[p] <= offer;
        if (offer) begin
          s_desc_port[p*3+:3] <= d.port;
          s_desc_class[p*3+:3] <= d.cls;
          s_desc_length[p*14+:14] <= d.length;
        end
      end
      m_wr_ready[p] <= ($urandom_range(99) < wr_ready_percent[p]);
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      bit take = s_deq_valid[j] && s_deq_ready[j] && rst_n;
      if (!s_deq_valid[j] || take) begin
        bit offer = 0;
        int cls = 0;
        if (directed_deq[j].size() != 0) begin
          cls = directed_deq[j].pop_front();
          offer = 1;
        end else if (deq_random && !(deq_single && deq_busy[j]) && $urandom_range(99) < deq_load) begin
          cls = draw_deq_class(j);
          offer = 1;
        end
        s_deq_valid[j] <= offer;
        if (offer) s_deq_class[j*3+:3] <= cls;
      end
      m_deq_ready[j] <= ($urandom_range(99) < deq_ready_percent[j]);
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (rst_n && s_desc_ready == 4'hF && desc_ready_cycle < 0) desc_ready_cycle = cycle;
    if (rst_n && s_deq_ready == 8'hFF && deq_ready_cycle < 0) deq_ready_cycle = cycle;
    if (!rst_n) begin
      // the reset takes effect at the first edge that samples it
      reset_cycles++;
      if (reset_cycles == 1) resets++;
      last_reset_cycle = cycle;
      check_reset_outputs();
      note_progress();
      model_restart();
      register_reads.delete();
      for (int c = 0; c < 8; c++) begin
        resv_written[c]  = 0;
        alpha_written[c] = 0;
      end
    end else begin
      reset_cycles = 0;
      active_cycles++;
      if (s_desc_ready[0]) desc_ready_cycles++;
      sample_reads();
      sample_evictions();
      check_deq_ready();
      sample_dequeue();
      sample_verdicts();
      sample_addresses();
      sample_descriptors();
      sample_requests();
      sample_apb();
      if (evict_trace) trace_pushouts();
    end
    model_tick();
    if (rst_n) check_register_reads();
    drive_inputs();
    if (cycle > cycle_limit) begin
      check(0, $sformatf("test %s exceeded %0d cycles", test_name, cycle_limit));
      report_summary();
      $finish;
    end
    if (cycle - last_progress > watchdog_limit) begin
      dump_state();
      check(0, $sformatf("watchdog: no progress for %0d cycles in test %s", watchdog_limit,
                         test_name));
      report_summary();
      $finish;
    end
  end

  // apb release
  // Transfers drive the bus on the falling edge and leave the return to idle to the next falling
  // edge, where a transfer that has started since cancels it. Verilator commits two nonblocking
  // writes to psel in one time step in source order, not execution order, and drops the setup.
  bit apb_release = 0;
  bit apb_release_strobes = 0;

  always @(negedge clk) begin
    if (apb_release) begin
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'b0;
      if (apb_release_strobes) s_apb_pstrb = 4'h0;
      apb_release = 0;
    end
  end

  // apb access, setup then access phase
  task automatic apb_access(input bit write, input int address, input int unsigned wdata,
                            output int unsigned rdata, output bit error);
    apb_release = 0;
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = address;
    s_apb_pwdata = wdata;
    s_apb_pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    @(posedge clk);
    check(s_apb_pready, "apb pready low");
    rdata = s_apb_prdata;
    error = s_apb_pslverr;
    apb_release_strobes = 0;
    apb_release = 1;
  endtask

  task automatic apb_read(input int address, output int unsigned rdata);
    bit error;
    apb_access(0, address, 0, rdata, error);
    check(!error, $sformatf("apb read of 0x%03x failed", address));
  endtask

  task automatic apb_write(input int address, input int unsigned wdata, input bit expect_error);
    int unsigned rdata;
    bit error;
    apb_access(1, address, wdata, rdata, error);
    check(error == expect_error, $sformatf("apb write of 0x%03x: pslverr %0d, expected %0d",
                                           address, error, expect_error));
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // first posedge with rst_n high is the first cycle after reset
  task automatic apply_reset(int length);
    @(posedge clk);
    rst_n <= 1'b0;
    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    @(posedge clk);
    forget_state();
    in_reset = 1;
    repeat (length - 1) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_initialization();
    int start = cycle;
    while (s_desc_ready !== 4'hF || s_deq_ready !== 8'hFF) @(posedge clk);
    in_reset = 0;
    $display("[%0d] initialization took %0d cycles", cycle, cycle - start);
  endtask

  // directed traffic
  function automatic void send(int pipe, int port, int cls, int length);
    descriptor_t d;
    d.port = port;
    d.cls = cls;
    d.length = length;
    directed_desc[pipe].push_back(d);
  endfunction

  function automatic bit ingress_idle();
    for (int p = 0; p < NUM_PIPES; p++)
      if (directed_desc[p].size() != 0 || s_desc_valid[p] || wait_verdict[p].size() != 0 ||
          wait_address[p].size() != 0)
        return 0;
    return 1;
  endfunction

  task automatic wait_ingress_idle();
    @(posedge clk);
    while (!ingress_idle()) @(posedge clk);
  endtask

  // fill queue port/class with packets covering cells, rounded into full packets
  task automatic fill_queue(int port, int cls, int cells, int packet_cells);
    int pipe = 0;
    while (cells > 0) begin
      int n = (cells < packet_cells) ? cells : packet_cells;
      send(pipe, port, cls, n * 128);
      pipe = (pipe + 1) % NUM_PIPES;
      cells -= n;
    end
    wait_ingress_idle();
  endtask

  task automatic settle();
    wait_cycles(SETTLE_CYCLES + START_WINDOW + 8);
  endtask

  function automatic int last_code(int packet_id);
    return packets[packet_id].code;
  endfunction

  function automatic int queue_cells(int queue);
    int total = 0;
    for (int i = 0; i < queue_list[queue].size(); i++) total += queue_list[queue][i].cells;
    return total;
  endfunction

  // dequeue one packet or empty response of port/class and wait for it
  task automatic dequeue_one(int port, int cls);
    directed_deq[port].push_back(cls);
    @(posedge clk);
    while (directed_deq[port].size() != 0 || s_deq_valid[port] || deq_busy[port])
      @(posedge clk);
  endtask

  function automatic int fill_packets_live();
    int total = 0;
    for (int q = 0; q < NUM_QUEUES; q++) total += queue_list[q].size();
    return total;
  endfunction

  // dequeue everything, then wait out the staleness windows
  task automatic drain();
    int rounds = 0;
    desc_random = 0;
    deq_random = 0;
    for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 100;
    for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 100;
    wait_ingress_idle();
    while (fill_packets_live() != 0) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (!deq_busy[j] && !s_deq_valid[j] && directed_deq[j].size() == 0) begin
          for (int c = 0; c < 8; c++) begin
            if (queue_list[j*8+c].size() != 0) begin
              directed_deq[j].push_back(c);
              break;
            end
          end
        end
      end
      @(posedge clk);
    end
    for (int j = 0; j < NUM_PORTS; j++)
      while (deq_busy[j] || s_deq_valid[j] || directed_deq[j].size() != 0) @(posedge clk);
    wait_cycles(READ_LATENCY + FREE_SETTLE + EVICT_SETTLE + 16);
  endtask

  task automatic check_all_free(string when);
    int unsigned free_cells;
    int free_now = free_cell_count();
    check(free_now == NUM_CELLS, $sformatf("%s: scoreboard holds %0d of %0d cells free", when,
                                           free_now, NUM_CELLS));
    apb_read(REG_FREE_CELLS, free_cells);
    check(free_cells == NUM_CELLS, $sformatf("%s: FREE_CELLS reads %0d, expected %0d", when,
                                             free_cells, NUM_CELLS));
  endtask

  // after a drain, exactly NUM_CELLS cells must be admitted without push-out
  task automatic leak_check();
    int first = next_packet_id;
    int share = NUM_CELLS / NUM_QUEUES;
    int evictions_before = evict_events;
    if (PUSHOUT != 0) begin
      int remaining = NUM_CELLS;
      int pipe = 0;
      int port = 0;
      for (int c = 0; c < 8; c++) apb_write(REG_RESV + 4 * c, 0, 0);
      wait_cycles(8);
      while (remaining > 0) begin
        int n = (remaining < MAX_CELLS) ? remaining : MAX_CELLS;
        send(pipe, port, $urandom_range(7), n * 128);
        pipe = (pipe + 1) % NUM_PIPES;
        port = (port + 1) % NUM_PORTS;
        remaining -= n;
      end
    end else begin
      // The threshold may refuse a second packet to a queue at any alpha, so
      // every queue gets a reservation of exactly its share of the buffer.
      // One descriptor is sent at a time because the reservation total that
      // a decision sees may be RESV_WINDOW cycles old.
      for (int c = 0; c < 8; c++) apb_write(REG_RESV + 4 * c, share, 0);
      wait_cycles(8);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        int remaining = share;
        while (remaining > 0) begin
          int n = (remaining < MAX_CELLS) ? remaining : MAX_CELLS;
          int id = next_packet_id;
          send(q % NUM_PIPES, q / 8, q % 8, n * 128);
          while (!packets.exists(id) || packets[id].code < 0) @(posedge clk);
          wait_cycles(8);
          remaining -= n;
        end
      end
    end
    wait_ingress_idle();
    settle();
    check(next_packet_id > first, "leak check: no packet sent");
    for (int id = first; id < next_packet_id; id++)
      check(packets[id].code == ADMIT, $sformatf("leak check: packet %0d of %0d cells got code %0d",
                                                  id, packets[id].cells, packets[id].code));
    check(evict_events == evictions_before, "leak check: push-out while filling the buffer");
    check(free_cell_count() == 0, $sformatf("leak check: %0d cells still free",
                                            free_cell_count()));
    drain();
    check_all_free("after leak check");
    for (int c = 0; c < 8; c++) apb_write(REG_RESV + 4 * c, 0, 0);
  endtask

  task automatic finish_test();
    drain();
    check_all_free("after drain");
    leak_check();
  endtask

  // traffic profiles
  task automatic random_traffic(int cycles, int load, int wr_percent, int deq_percent,
                                int deq_request_load);
    desc_random = 1;
    desc_load = load;
    deq_random = 1;
    deq_load = deq_request_load;
    for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = wr_percent;
    for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = deq_percent;
    register_reader_on = 1;
    fork
      read_occupancy_registers();
    join_none
    wait_cycles(cycles);
    register_reader_on = 0;
    wait (!register_reader_busy);
    desc_random = 0;
    deq_random = 0;
  endtask

  // occupancy registers under traffic, checked against the model's recent states
  task automatic read_occupancy_registers();
    register_reader_busy = 1;
    while (register_reader_on) begin
      int unsigned value;
      bit error;
      int pick = $urandom_range(2);
      int address = (pick == 0) ? REG_FREE_CELLS :
          (pick == 1) ? REG_PORT_LEN + 4 * $urandom_range(NUM_PORTS - 1) :
          REG_QUEUE_LEN + 4 * $urandom_range(NUM_QUEUES - 1);
      apb_access(0, address, 0, value, error);
      check(!error, $sformatf("apb read of 0x%03x failed", address));
      wait_cycles($urandom_range(24, 4));
    end
    register_reader_busy = 0;
  endtask

  // A register read in cycle w shows S(X) for some X from w - 1 - REGISTER_LAG to w. The
  // check waits until the model has decided cycle w.
  function automatic void check_register_reads();
    while (register_reads.size() != 0 && register_reads[0].cycle <= cycle - 6) begin
      register_read_t r = register_reads.pop_front();
      int which;
      int index = 0;
      bit known = 0;
      bit matched = 0;
      if (r.address == REG_FREE_CELLS) begin
        which = HISTORY_FREE;
      end else if (r.address < REG_QUEUE_LEN) begin
        which = HISTORY_PORT_LEN;
        index = (r.address - REG_PORT_LEN) / 4;
      end else begin
        which = HISTORY_QUEUE_LEN;
        index = (r.address - REG_QUEUE_LEN) / 4;
      end
      for (int x = r.cycle - 1 - REGISTER_LAG; x <= r.cycle; x++) begin
        int expected = sbm_model_history(which, index, x);
        if (expected < 0) continue;
        known = 1;
        if (expected == r.value) matched = 1;
      end
      register_checks++;
      check(known, $sformatf("register 0x%03x read in cycle %0d: the model holds no state of it",
                             r.address, r.cycle));
      check(!known || matched, $sformatf(
            "register 0x%03x read in cycle %0d: %0d, no state from cycle %0d to %0d held it",
            r.address, r.cycle, r.value, r.cycle - 1 - REGISTER_LAG, r.cycle));
    end
  endfunction

  function automatic real ratio(int part, int whole);
    return (whole == 0) ? 0.0 : real'(part) / whole;
  endfunction

  task automatic print_statistics();
    int pushouts = sbm_model_count(COUNT_PUSHOUT_VERDICTS);
    $display("verdicts %0d: admit %0d, push-out %0d, policy drop %0d, malformed %0d",
             sbm_model_count(COUNT_VERDICTS), verdict_count[ADMIT], verdict_count[ADMIT_PUSHOUT],
             verdict_count[DROP_POLICY], verdict_count[DROP_MALFORMED]);
    $display("verdict latency %0d to %0d cycles over %0d verdicts", verdict_latency_min,
             verdict_latency_max, verdicts_seen);
    $display("first beats at most %0d cycles after their request", first_beat_latency_max);
    $display("evictions %0d (model: %0d named, %0d beyond), deliveries %0d, model checks %0d",
             evict_events, sbm_model_count(COUNT_NAMED_EVICTIONS),
             sbm_model_count(COUNT_BEYOND_EVICTIONS), deliveries, sbm_model_count(COUNT_CHECKS));
    $display("per push-out: inversions %0.4f, victim port deviations %0.4f, beyond-window %0.4f",
             ratio(sbm_model_count(COUNT_INVERSIONS), pushouts),
             ratio(sbm_model_count(COUNT_PORT_DEVIATIONS), pushouts),
             ratio(sbm_model_count(COUNT_BEYOND_DECISIONS), pushouts));
    $display("packets named after a window refill %0d", sbm_model_count(COUNT_REFILLED_CLAIMS));
    $display("policy drops that exact LQD would push out %0d of %0d",
             sbm_model_count(COUNT_DROP_DEVIATIONS), sbm_model_count(COUNT_POLICY_DROPS));
    $display("surplus reused in the cycle %0d times, start and claim met %0d times",
             sbm_model_count(COUNT_SURPLUS_REUSE), sbm_model_count(COUNT_START_CLAIM_MEETINGS));
    $display("descriptor ready in %0d of %0d cycles out of reset, %0d register reads checked",
             desc_ready_cycles, active_cycles, register_checks);
  endtask

  // every expected eviction must have been seen by the end of the test
  task automatic model_finish();
    @(negedge clk);
    check(sbm_model_finish(cycle) == 0, $sformatf("model at the end of the test: %s",
                                                  sbm_model_error()));
    check(sbm_model_count(COUNT_ERRORS) == 0, $sformatf("model counted %0d errors",
                                                        sbm_model_count(COUNT_ERRORS)));
    if (resets == 1)
      check(sbm_model_count(COUNT_VERDICTS) == verdicts_seen, $sformatf(
          "model decided %0d arrivals, the ports gave %0d verdicts",
          sbm_model_count(COUNT_VERDICTS), verdicts_seen));
  endtask

  `include "sbm_tb_tests.svh"
  `include "sbm_tb_lane_tests.svh"
  `include "sbm_tb_dispatch_tests.svh"
  `include "sbm_tb_free_tests.svh"
  `include "sbm_tb_policy_tests.svh"
  `include "sbm_tb_reset_tests.svh"
  `include "sbm_tb_rate_tests.svh"
  `include "sbm_tb_dequeue_tests.svh"

  initial begin
    s_desc_valid = 0;
    s_desc_port = 0;
    s_desc_class = 0;
    s_desc_length = 0;
    m_wr_ready = 0;
    s_deq_valid = 0;
    s_deq_class = 0;
    m_deq_ready = 0;
    s_apb_psel = 0;
    s_apb_penable = 0;
    s_apb_pwrite = 0;
    s_apb_paddr = 0;
    s_apb_pwdata = 0;
    s_apb_pstrb = 0;
    s_apb_pprot = 0;
    for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 100;
    for (int j = 0; j < NUM_PORTS; j++) deq_ready_percent[j] = 100;
    watchdog_limit = NUM_CELLS / 2 + 4000;
    if (!$value$plusargs("CYCLE_LIMIT=%d", cycle_limit)) cycle_limit = 400000 + 8 * NUM_CELLS;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    sbm_model_init(NUM_CELLS, READ_LATENCY, PUSHOUT);
    if (!$value$plusargs("EVICT_WINDOW=%d", evict_window)) evict_window = EVICT_WINDOW;
    check(evict_window > 0, $sformatf("eviction window of %0d cycles, it must be positive",
                                      evict_window));
    sbm_model_set_evict_window(evict_window);
    evict_trace = $test$plusargs("EVICT_TRACE");
    $display("evictions due within %0d cycles of their claim's verdict", evict_window);
    check_register_header();
    apply_reset(8);
    wait_initialization();
    if (is_lane_test(test_name)) run_lane_test(test_name);
    else if (is_dispatch_test(test_name)) run_dispatch_test(test_name);
    else if (is_free_test(test_name)) run_free_test(test_name);
    else if (is_policy_test(test_name)) run_policy_test(test_name);
    else if (is_reset_test(test_name)) run_reset_test(test_name);
    else if (is_rate_test(test_name)) run_rate_test(test_name);
    else if (is_dequeue_test(test_name)) run_dequeue_test(test_name);
    else run_test(test_name);
    model_finish();
    print_statistics();
    report_summary();
    $finish;
  end

// not in the netlist run, whose units have no internal names
`ifndef SBM_GATE_LEVEL
  // record writes go only to cells of a packet of the writing queue
  always @(posedge clk) begin : record_writes
    int address;
    int writer;
    if (rst_n) begin
      // two writes a lane (predecessor, successor), then the old tail of each splice
      for (int slot = 0; slot < RECORD_WRITES; slot++) begin
        if (dut.link_mem.u_queues.u_records.push[slot]) begin
          address = dut.link_mem.u_queues.u_records.push_cell[slot*CELL_W+:CELL_W];
          writer = (slot >= 2 * NUM_PIPES) ?
              dut.link_mem.u_queues.splice_queue[(slot-2*NUM_PIPES)*QUEUE_BITS+:QUEUE_BITS] :
              dut.link_mem.u_queues.walk_queue[slot/2*QUEUE_BITS+:QUEUE_BITS];
          if (cell_state[address] != CELL_FREE && packets[cell_owner[address]].queue != writer)
            check(0, $sformatf(
                  "record write %0d of queue %0d to cell %0d, which belongs to packet %0d of queue %0d",
                  slot, writer, address, cell_owner[address], packets[cell_owner[address]].queue));
        end
      end
    end
  end
`endif

endmodule
