`include "sbm_defs.vh"

module sbm_admit #(
    parameter NUM_CELLS    = 65536,
    parameter PUSHOUT      = 1,
    parameter READ_LATENCY = 4
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    input  wire [ 3:0] s_desc_valid,
    output wire [ 3:0] s_desc_ready,
    input  wire [11:0] s_desc_port,
    input  wire [11:0] s_desc_class,
    input  wire [55:0] s_desc_length,

    output wire [ 3:0] m_verdict_valid,
    output wire [11:0] m_verdict_code,
    output wire [11:0] m_verdict_victim_port,
    output wire [11:0] m_verdict_victim_class,

    input wire [64*($clog2(NUM_CELLS)+1)-1:0] occ_queue_len,
    input wire [64*($clog2(NUM_CELLS)+1)-1:0] occ_queue_elig,
    input wire [ 8*($clog2(NUM_CELLS)+1)-1:0] occ_port_len,

    input wire [ 64*`SBM_WINDOW_PACKETS*`SBM_PKT_CELLS_W-1:0] occ_window_cells,
    input wire [64*`SBM_WINDOW_PACKETS*$clog2(NUM_CELLS)-1:0] occ_window_first,
    input wire [                  64*`SBM_WINDOW_COUNT_W-1:0] occ_window_count,
    input wire [                           64*`SBM_SEQ_W-1:0] occ_commit_seq,

    input wire [ 7:0] occ_start_valid,
    input wire [47:0] occ_start_queue,
    input wire [55:0] occ_start_cells,
    input wire [ 7:0] occ_start_window,

    input wire [   ($clog2(NUM_CELLS)+1)-1:0] occ_resv_total,
    input wire [64*($clog2(NUM_CELLS)+1)-1:0] occ_resv_own,

    input wire [ 8*`SBM_RESV_W-1:0] csr_resv,
    input wire [8*`SBM_ALPHA_W-1:0] csr_alpha,

    input wire [7:0] m_deq_valid,
    input wire [7:0] m_deq_ready,
    input wire [7:0] m_deq_empty,

    input wire [                 3:0] po_report_valid,
    input wire [                 3:0] po_report_beyond,
    input wire [4*`SBM_SURPLUS_W-1:0] po_report_surplus,
    input wire [  `SBM_SURPLUS_W+1:0] occ_report_credit,

    input wire tree_afull,
    input wire po_claim_afull,

    output wire [   ($clog2(NUM_CELLS)+1)-1:0] dec_free,
    output wire [64*($clog2(NUM_CELLS)+1)-1:0] dec_queue_len,
    output wire [64*($clog2(NUM_CELLS)+1)-1:0] dec_queue_elig,
    output wire [ 8*($clog2(NUM_CELLS)+1)-1:0] dec_port_len,
    output wire [  64*`SBM_WINDOW_COUNT_W-1:0] dec_window_pops,
    output wire [                        63:0] dec_region_open,
    output wire [  64*`SBM_REGION_CELLS_W-1:0] dec_region_cells,

    output wire [                 3:0] dec_claim_valid,
    output wire [                11:0] dec_claim_port,
    output wire [4*8*`SBM_TAKEN_W-1:0] dec_claim_taken,

    output wire [ 3:0] adm_valid,
    output wire [23:0] adm_queue,
    output wire [27:0] adm_cells,
    output wire [55:0] adm_length,

    output wire [                      3:0] adm_claim_valid,
    output wire [                     11:0] adm_claim_port,
    output wire [     4*8*`SBM_NAMED_W-1:0] adm_claim_named,
    output wire [    4*8*`SBM_BEYOND_W-1:0] adm_claim_beyond,
    output wire [4*8*$clog2(NUM_CELLS)-1:0] adm_claim_first,
    output wire [       4*8*`SBM_SEQ_W-1:0] adm_claim_seq,

    output wire [($clog2(NUM_CELLS)+1)-1:0] adm_free_count,

    output wire [ 3:0] adm_stat_valid,
    output wire [23:0] adm_stat_queue,
    output wire [11:0] adm_stat_code
);

  localparam CW = $clog2(NUM_CELLS);
  localparam NW = CW + 1;
  localparam PIPES = `SBM_PIPES;
  localparam CLASSES = `SBM_CLASSES;
  localparam PORT_W = `SBM_PORT_W;
  localparam CLASS_W = `SBM_CLASS_W;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam LEN_W = `SBM_LEN_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam CODE_W = `SBM_VERDICT_W;
  localparam RESV_W = `SBM_RESV_W;
  localparam ALPHA_W = `SBM_ALPHA_W;
  localparam ENTRIES = `SBM_WINDOW_PACKETS;
  localparam COUNT_W = `SBM_WINDOW_COUNT_W;
  localparam NAMED_W = `SBM_NAMED_W;
  localparam BEYOND_W = `SBM_BEYOND_W;
  localparam SEQ_W = `SBM_SEQ_W;
  localparam SURPLUS_W = `SBM_SURPLUS_W;
  localparam LANES = 4;
  localparam DEQ_PORTS = 8;
  localparam CREDIT_W = 4;
  localparam REPORT_W = SURPLUS_W + 2;
  // a dequeue free counts from decision cycle h + READ_LATENCY + FREE_DELAY
  localparam CREDIT_STAGES = READ_LATENCY + `SBM_FREE_DELAY - 1;

  localparam [LEN_W-1:0] MAX_LEN = `SBM_MAX_LEN;
  localparam [NW-1:0] ALL_CELLS = NUM_CELLS[NW-1:0];

  localparam NAMED_BITS = CLASSES * NAMED_W;
  localparam BEYOND_BITS = CLASSES * BEYOND_W;
  localparam FIRST_BITS = CLASSES * CW;
  localparam SEQ_BITS = CLASSES * SEQ_W;

  // descriptor register
  reg                      ready_reg;
  reg  [        PIPES-1:0] desc_valid_reg;
  reg  [ PIPES*PORT_W-1:0] desc_port_reg;
  reg  [PIPES*CLASS_W-1:0] desc_class_reg;
  reg  [  PIPES*LEN_W-1:0] desc_length_reg;

  wire [        PIPES-1:0] desc_accept = s_desc_valid & {PIPES{ready_reg}};

  assign s_desc_ready = {PIPES{ready_reg}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg      <= 1'b0;
      desc_valid_reg <= {PIPES{1'b0}};
    end else begin
      ready_reg      <= init_done && !tree_afull && !po_claim_afull;
      desc_valid_reg <= desc_accept;
    end
  end

  genvar pipe;
  generate
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin : g_desc
      always @(posedge clk) begin
        if (desc_accept[pipe]) begin
          desc_port_reg[pipe*PORT_W+:PORT_W]    <= s_desc_port[pipe*PORT_W+:PORT_W];
          desc_class_reg[pipe*CLASS_W+:CLASS_W] <= s_desc_class[pipe*CLASS_W+:CLASS_W];
          desc_length_reg[pipe*LEN_W+:LEN_W]    <= s_desc_length[pipe*LEN_W+:LEN_W];
        end
      end
    end
  endgenerate

  // precompute of cells, malformed and the held-back reservations
  reg [        PIPES-1:0] pre_valid_reg;
  reg [        PIPES-1:0] pre_malformed_reg;
  reg [ PIPES*PORT_W-1:0] pre_port_reg;
  reg [PIPES*CLASS_W-1:0] pre_class_reg;
  reg [  PIPES*LEN_W-1:0] pre_length_reg;
  reg [PIPES*CELLS_W-1:0] pre_cells_reg;
  reg [     PIPES*NW-1:0] pre_hold_reg;

  reg [        PIPES-1:0] pre_malformed;
  reg [PIPES*CELLS_W-1:0] pre_cells;
  reg [     PIPES*NW-1:0] pre_hold;

  always @* begin : precompute
    integer lane;
    reg [LEN_W-1:0] length;
    reg [QUEUE_W-1:0] queue;

    for (lane = 0; lane < PIPES; lane = lane + 1) begin
      length = desc_length_reg[lane*LEN_W+:LEN_W];
      queue = {desc_port_reg[lane*PORT_W+:PORT_W], desc_class_reg[lane*CLASS_W+:CLASS_W]};
      pre_malformed[lane] = (length == {LEN_W{1'b0}}) || (length > MAX_LEN);
      pre_cells[lane*CELLS_W+:CELLS_W] = `SBM_LENGTH_CELLS(length);
      if (pre_malformed[lane]) pre_cells[lane*CELLS_W+:CELLS_W] = {CELLS_W{1'b0}};
      pre_hold[lane*NW+:NW] = occ_resv_total - occ_resv_own[queue*NW+:NW];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) pre_valid_reg <= {PIPES{1'b0}};
    else pre_valid_reg <= desc_valid_reg;
  end

  always @(posedge clk) begin
    pre_malformed_reg <= pre_malformed;
    pre_port_reg      <= desc_port_reg;
    pre_class_reg     <= desc_class_reg;
    pre_length_reg    <= desc_length_reg;
    pre_cells_reg     <= pre_cells;
    pre_hold_reg      <= pre_hold;
  end

  // register values used from decision cycle w+2
  reg [ CLASSES*RESV_W-1:0] resv_reg;
  reg [CLASSES*ALPHA_W-1:0] alpha_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resv_reg  <= {CLASSES * RESV_W{1'b0}};
      alpha_reg <= {CLASSES * ALPHA_W{1'b0}};
    end else begin
      resv_reg  <= csr_resv;
      alpha_reg <= csr_alpha;
    end
  end

  // decision loop
  reg  [                   NW-1:0] free_reg;

  wire [                   NW-1:0] loop_free;
  wire [         PIPES*CODE_W-1:0] loop_code;
  wire [                PIPES-1:0] loop_admitted;
  wire [                PIPES-1:0] loop_claimed;
  wire [         PIPES*PORT_W-1:0] loop_port;
  wire [        PIPES*CLASS_W-1:0] loop_class;
  wire [     PIPES*NAMED_BITS-1:0] loop_named;
  wire [    PIPES*BEYOND_BITS-1:0] loop_beyond;
  wire [PIPES*CLASSES*COUNT_W-1:0] loop_offset;

  sbm_admit_loop #(
      .NUM_CELLS(NUM_CELLS),
      .PUSHOUT  (PUSHOUT)
  ) loop (
      .arrival_valid    (pre_valid_reg),
      .arrival_malformed(pre_malformed_reg),
      .arrival_port     (pre_port_reg),
      .arrival_class    (pre_class_reg),
      .arrival_cells    (pre_cells_reg),
      .arrival_hold     (pre_hold_reg),
      .resv             (resv_reg),
      .alpha            (alpha_reg),
      .free_in          (free_reg),
      .queue_len        (occ_queue_len),
      .queue_elig       (occ_queue_elig),
      .port_len         (occ_port_len),
      .window_cells     (occ_window_cells),
      .window_count     (occ_window_count),
      .start_valid      (occ_start_valid),
      .start_queue      (occ_start_queue),
      .start_cells      (occ_start_cells),
      .start_window     (occ_start_window),
      .free_out         (loop_free),
      .queue_len_out    (dec_queue_len),
      .queue_elig_out   (dec_queue_elig),
      .port_len_out     (dec_port_len),
      .window_pops      (dec_window_pops),
      .region_open      (dec_region_open),
      .region_cells     (dec_region_cells),
      .code             (loop_code),
      .admitted         (loop_admitted),
      .claimed          (loop_claimed),
      .victim_port      (loop_port),
      .victim_class     (loop_class),
      .named            (loop_named),
      .beyond           (loop_beyond),
      .taken            (dec_claim_taken),
      .offset           (loop_offset)
  );

  assign dec_free = loop_free;
  assign dec_claim_valid = loop_claimed;
  assign dec_claim_port = loop_port;

  // first cell of the newest named packet and the queue's commit count
  reg [PIPES*FIRST_BITS-1:0] loop_first;
  reg [  PIPES*SEQ_BITS-1:0] loop_seq;

  always @* begin : claim_lookup
    integer lane;
    integer class_index;
    reg [QUEUE_W-1:0] queue;
    reg [COUNT_W-1:0] entry;

    for (lane = 0; lane < PIPES; lane = lane + 1) begin
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        queue = {loop_port[lane*PORT_W+:PORT_W], class_index[CLASS_W-1:0]};
        entry = loop_offset[(lane*CLASSES+class_index)*COUNT_W+:COUNT_W];
        loop_first[(lane*CLASSES+class_index)*CW+:CW] = (entry < ENTRIES) ?
            occ_window_first[{queue, entry[COUNT_W-2:0]}*CW+:CW] : {CW{1'b0}};
        loop_seq[(lane*CLASSES+class_index)*SEQ_W+:SEQ_W] = occ_commit_seq[queue*SEQ_W+:SEQ_W];
      end
    end
  end

  // decision register
  reg [            PIPES-1:0] decided_valid_reg;
  reg [            PIPES-1:0] decided_admit_reg;
  reg [            PIPES-1:0] decided_claim_reg;
  reg [     PIPES*CODE_W-1:0] decided_code_reg;
  reg [     PIPES*PORT_W-1:0] decided_port_reg;
  reg [    PIPES*CLASS_W-1:0] decided_class_reg;
  reg [     PIPES*PORT_W-1:0] decided_arrival_port_reg;
  reg [    PIPES*CLASS_W-1:0] decided_arrival_class_reg;
  reg [    PIPES*CELLS_W-1:0] decided_cells_reg;
  reg [      PIPES*LEN_W-1:0] decided_length_reg;
  reg [ PIPES*NAMED_BITS-1:0] decided_named_reg;
  reg [PIPES*BEYOND_BITS-1:0] decided_beyond_reg;
  reg [ PIPES*FIRST_BITS-1:0] decided_first_reg;
  reg [   PIPES*SEQ_BITS-1:0] decided_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decided_valid_reg <= {PIPES{1'b0}};
      decided_admit_reg <= {PIPES{1'b0}};
      decided_claim_reg <= {PIPES{1'b0}};
    end else begin
      decided_valid_reg <= pre_valid_reg;
      decided_admit_reg <= loop_admitted;
      decided_claim_reg <= loop_claimed;
    end
  end

  always @(posedge clk) begin
    decided_code_reg          <= loop_code;
    decided_port_reg          <= loop_port;
    decided_class_reg         <= loop_class;
    decided_arrival_port_reg  <= pre_port_reg;
    decided_arrival_class_reg <= pre_class_reg;
    decided_cells_reg         <= pre_cells_reg;
    decided_length_reg        <= pre_length_reg;
    decided_named_reg         <= loop_named;
    decided_beyond_reg        <= loop_beyond;
    decided_first_reg         <= loop_first;
    decided_seq_reg           <= loop_seq;
  end

  // admissions and statistics, one cycle after the decision
  generate
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin : g_admission
      assign adm_queue[pipe*QUEUE_W+:QUEUE_W] = {
        decided_arrival_port_reg[pipe*PORT_W+:PORT_W],
        decided_arrival_class_reg[pipe*CLASS_W+:CLASS_W]
      };
    end
  endgenerate

  assign adm_valid      = decided_admit_reg;
  assign adm_cells      = decided_cells_reg;
  assign adm_length     = decided_length_reg;
  assign adm_stat_valid = decided_valid_reg;
  assign adm_stat_queue = adm_queue;
  assign adm_stat_code  = decided_code_reg;

  // verdict register and claim records
  reg [            PIPES-1:0] verdict_valid_reg;
  reg [     PIPES*CODE_W-1:0] verdict_code_reg;
  reg [     PIPES*PORT_W-1:0] verdict_port_reg;
  reg [    PIPES*CLASS_W-1:0] verdict_class_reg;
  reg [            PIPES-1:0] claim_valid_reg;
  reg [ PIPES*NAMED_BITS-1:0] claim_named_reg;
  reg [PIPES*BEYOND_BITS-1:0] claim_beyond_reg;
  reg [ PIPES*FIRST_BITS-1:0] claim_first_reg;
  reg [   PIPES*SEQ_BITS-1:0] claim_seq_reg;

  reg [     PIPES*PORT_W-1:0] verdict_port;
  reg [    PIPES*CLASS_W-1:0] verdict_class;

  always @* begin : verdict_fields
    integer lane;
    for (lane = 0; lane < PIPES; lane = lane + 1) begin
      verdict_port[lane*PORT_W+:PORT_W] =
          decided_claim_reg[lane] ? decided_port_reg[lane*PORT_W+:PORT_W] : {PORT_W{1'b0}};
      verdict_class[lane*CLASS_W+:CLASS_W] =
          decided_claim_reg[lane] ? decided_class_reg[lane*CLASS_W+:CLASS_W] : {CLASS_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_reg <= {PIPES{1'b0}};
      verdict_code_reg  <= {PIPES * CODE_W{1'b0}};
      verdict_port_reg  <= {PIPES * PORT_W{1'b0}};
      verdict_class_reg <= {PIPES * CLASS_W{1'b0}};
      claim_valid_reg   <= {PIPES{1'b0}};
    end else begin
      verdict_valid_reg <= decided_valid_reg;
      verdict_code_reg  <= decided_code_reg;
      verdict_port_reg  <= verdict_port;
      verdict_class_reg <= verdict_class;
      claim_valid_reg   <= decided_claim_reg;
    end
  end

  always @(posedge clk) begin
    claim_named_reg  <= decided_named_reg;
    claim_beyond_reg <= decided_beyond_reg;
    claim_first_reg  <= decided_first_reg;
    claim_seq_reg    <= decided_seq_reg;
  end

  assign m_verdict_valid        = verdict_valid_reg;
  assign m_verdict_code         = verdict_code_reg;
  assign m_verdict_victim_port  = verdict_port_reg;
  assign m_verdict_victim_class = verdict_class_reg;

  assign adm_claim_valid        = claim_valid_reg;
  assign adm_claim_port         = verdict_port_reg;
  assign adm_claim_named        = claim_named_reg;
  assign adm_claim_beyond       = claim_beyond_reg;
  assign adm_claim_first        = claim_first_reg;
  assign adm_claim_seq          = claim_seq_reg;

  // dequeue credits, delayed to their decision cycle
  reg [              CREDIT_W-1:0] credit_count;
  reg [CREDIT_STAGES*CREDIT_W-1:0] credit_pipe_reg;

  always @* begin : credit_sum
    integer port;
    credit_count = {CREDIT_W{1'b0}};
    for (port = 0; port < DEQ_PORTS; port = port + 1)
    credit_count = credit_count
        + {{(CREDIT_W - 1) {1'b0}}, m_deq_valid[port] & m_deq_ready[port] & ~m_deq_empty[port]};
  end

  always @(posedge clk) begin
    if (!rst_n) credit_pipe_reg <= {CREDIT_STAGES * CREDIT_W{1'b0}};
    else credit_pipe_reg <= {credit_pipe_reg[(CREDIT_STAGES-1)*CREDIT_W-1:0], credit_count};
  end

  // straddler surplus of beyond reports
  reg [REPORT_W-1:0] report_sum;
  reg [REPORT_W-1:0] report_reg;

  always @* begin : report_total
    integer lane;
    report_sum = {REPORT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1)
    if (po_report_valid[lane] && po_report_beyond[lane])
      report_sum = report_sum
          + {{(REPORT_W - SURPLUS_W) {1'b0}}, po_report_surplus[lane*SURPLUS_W+:SURPLUS_W]};
  end

  always @(posedge clk) begin
    if (!rst_n) report_reg <= {REPORT_W{1'b0}};
    else report_reg <= (PUSHOUT != 0) ? report_sum : {REPORT_W{1'b0}};
  end

  // free budget, less the straddler cells that occupancy credits to later claims
  wire [NW-1:0] free_next = loop_free
      + {{(NW - CREDIT_W) {1'b0}}, credit_pipe_reg[(CREDIT_STAGES-1)*CREDIT_W+:CREDIT_W]}
      + {{(NW - REPORT_W) {1'b0}}, report_reg}
      - {{(NW - REPORT_W) {1'b0}}, (PUSHOUT != 0) ? occ_report_credit : {REPORT_W{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) free_reg <= ALL_CELLS;
    else free_reg <= free_next;
  end

  assign adm_free_count = free_reg;

endmodule
