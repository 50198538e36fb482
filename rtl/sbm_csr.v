`include "sbm_defs.vh"

module sbm_csr #(
    parameter NUM_CELLS    = 65536,
    parameter PUSHOUT      = 1,
    parameter READ_LATENCY = 4,
    parameter NW           = $clog2(NUM_CELLS) + 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_apb_psel,
    input  wire             s_apb_penable,
    input  wire             s_apb_pwrite,
    input  wire [     11:0] s_apb_paddr,
    input  wire [     31:0] s_apb_pwdata,
    input  wire [      3:0] s_apb_pstrb,
    input  wire [      2:0] s_apb_pprot,
    output wire             s_apb_pready,
    output wire [     31:0] s_apb_prdata,
    output wire             s_apb_pslverr,
    output wire             irq,
    input  wire             init_done,
    input  wire [   NW-1:0] adm_free_count,
    input  wire [ 8*NW-1:0] occ_port_len,
    input  wire [64*NW-1:0] occ_queue_len,
    input  wire [      3:0] adm_stat_valid,
    input  wire [     23:0] adm_stat_queue,
    input  wire [     11:0] adm_stat_code,
    output wire [ 8*17-1:0] csr_resv,
    output wire [  8*4-1:0] csr_alpha,
    output wire [      7:0] stats_read_addr,
    input  wire [     31:0] stats_read_data
);

  localparam DATA_W = 32;
  localparam ADDR_W = `SBM_APB_ADDR_W;
  localparam CELL_W = $clog2(NUM_CELLS);
  localparam LANES = `SBM_PIPES;
  localparam CLASSES = `SBM_CLASSES;
  localparam CODE_W = `SBM_VERDICT_W;
  localparam RESV_W = 17;
  localparam ALPHA_W = `SBM_ALPHA_W;
  localparam ERR_W = `SBM_ERR_BITS;
  localparam TOTAL_W = RESV_W + 3;
  localparam STEP_W = 3;
  localparam VALUE_W = RESV_W;

  // register map
  localparam [ADDR_W-1:0] ID_ADDR = `SBM_REG_ID;
  localparam [ADDR_W-1:0] BUILD_ADDR = `SBM_REG_BUILD;
  localparam [ADDR_W-1:0] STATUS_ADDR = `SBM_REG_STATUS;
  localparam [ADDR_W-1:0] FREE_CELLS_ADDR = `SBM_REG_FREE_CELLS;
  localparam [ADDR_W-1:0] ERR_STATUS_ADDR = `SBM_REG_ERR_STATUS;
  localparam [ADDR_W-1:0] IRQ_ENABLE_ADDR = `SBM_REG_IRQ_ENABLE;
  localparam [ADDR_W-1:0] MALFORMED_ADDR = `SBM_REG_MALFORMED;
  localparam [ADDR_W-1:0] RESV_BASE = `SBM_REG_RESV_BASE;
  localparam [ADDR_W-1:0] ALPHA_BASE = `SBM_REG_ALPHA_BASE;
  localparam [ADDR_W-1:0] PORT_LEN_BASE = `SBM_REG_PORT_LEN_BASE;
  localparam [ADDR_W-1:0] QUEUE_LEN_BASE = `SBM_REG_QUEUE_LEN_BASE;
  localparam [ADDR_W-1:0] ADMIT_BASE = `SBM_REG_ADMIT_BASE;
  localparam [ADDR_W-1:0] DROP_BASE = `SBM_REG_DROP_BASE;
  localparam [ADDR_W-1:0] PUSHOUT_BASE = `SBM_REG_PUSHOUT_BASE;

  // register fields
  localparam BUILD_PUSHOUT_LSB = 0;
  localparam BUILD_CELL_W_LSB = 8;
  localparam BUILD_LATENCY_LSB = 16;
  localparam [DATA_W-1:0] ID_VALUE = `SBM_ID_VALUE;
  localparam [DATA_W-1:0] BUILD_VALUE = (((PUSHOUT != 0) ? 1 : 0) << BUILD_PUSHOUT_LSB) |
      ((CELL_W % 32) << BUILD_CELL_W_LSB) | ((READ_LATENCY % 16) << BUILD_LATENCY_LSB);
  localparam integer RESV_LIMIT_CELLS = NUM_CELLS / CLASSES;
  localparam [TOTAL_W-1:0] RESV_LIMIT = RESV_LIMIT_CELLS[TOTAL_W-1:0];

  // counter kinds on the statistics read port
  localparam [1:0] KIND_ADMITS = 2'd0;
  localparam [1:0] KIND_DROPS = 2'd1;
  localparam [1:0] KIND_PUSHOUTS = 2'd2;

  reg [CLASSES*RESV_W-1:0] resv_reg;
  // room left under the capacity to each class, its own reservation included
  reg [CLASSES*TOTAL_W-1:0] resv_room_reg;
  reg [CLASSES*ALPHA_W-1:0] alpha_reg;
  reg [ERR_W-1:0] err_status_reg;
  reg [ERR_W-1:0] irq_enable_reg;
  reg [DATA_W-1:0] malformed_count_reg;
  reg [STEP_W-1:0] malformed_step_reg;

  // A transfer is sampled in its first cycle with psel high and rst_n high, and completes in the
  // next cycle from flops. That is the setup phase, or the first cycle out of reset for a
  // transfer that its master held through the reset, which then takes one wait state. The
  // capacity check of a reservation write compares the new value with the room left to its
  // class, kept in a register per class, and the refusal is registered for the completing
  // cycle, as no reservation changes in between.
  reg sampled_reg;
  reg refused_reg;
  reg write_resv_reg;
  reg write_alpha_reg;
  reg write_irq_enable_reg;
  reg write_err_status_reg;
  reg stats_select_reg;
  reg [2:0] write_index_reg;
  reg [VALUE_W-1:0] write_value_reg;
  reg resv_over_reg;
  reg [DATA_W-1:0] read_data_reg;

  reg [DATA_W-1:0] read_value;
  reg [STEP_W-1:0] malformed_step;
  integer lane;

  // protection, upper write bits and verdict queues are not used
  wire unused_inputs = &{1'b0, s_apb_pprot, s_apb_pstrb[3], s_apb_pwdata[DATA_W-1:RESV_W], adm_stat_queue};

  // apb phases
  wire sample = s_apb_psel && !sampled_reg;
  wire complete = s_apb_psel && s_apb_penable && sampled_reg && rst_n;

  // address decode
  wire [2:0] index = s_apb_paddr[4:2];
  wire [5:0] queue = s_apb_paddr[7:2];
  wire aligned = s_apb_paddr[1:0] == 2'b00;
  wire hit_id = s_apb_paddr == ID_ADDR;
  wire hit_build = s_apb_paddr == BUILD_ADDR;
  wire hit_status = s_apb_paddr == STATUS_ADDR;
  wire hit_free_cells = s_apb_paddr == FREE_CELLS_ADDR;
  wire hit_err_status = s_apb_paddr == ERR_STATUS_ADDR;
  wire hit_irq_enable = s_apb_paddr == IRQ_ENABLE_ADDR;
  wire hit_malformed = s_apb_paddr == MALFORMED_ADDR;
  wire hit_resv = aligned && s_apb_paddr[ADDR_W-1:5] == RESV_BASE[ADDR_W-1:5];
  wire hit_alpha = aligned && s_apb_paddr[ADDR_W-1:5] == ALPHA_BASE[ADDR_W-1:5];
  wire hit_port_len = aligned && s_apb_paddr[ADDR_W-1:5] == PORT_LEN_BASE[ADDR_W-1:5];
  wire hit_queue_len = aligned && s_apb_paddr[ADDR_W-1:8] == QUEUE_LEN_BASE[ADDR_W-1:8];
  wire hit_admits = aligned && s_apb_paddr[ADDR_W-1:8] == ADMIT_BASE[ADDR_W-1:8];
  wire hit_drops = aligned && s_apb_paddr[ADDR_W-1:8] == DROP_BASE[ADDR_W-1:8];
  wire hit_pushouts = aligned && s_apb_paddr[ADDR_W-1:8] == PUSHOUT_BASE[ADDR_W-1:8];
  wire hit_counter = hit_admits || hit_drops || hit_pushouts;
  wire hit_read_only = hit_id || hit_build || hit_status || hit_free_cells || hit_malformed ||
      hit_port_len || hit_queue_len || hit_counter;
  wire hit_writable = hit_err_status || hit_irq_enable || hit_resv || hit_alpha;
  wire mapped = hit_read_only || hit_writable;

  // write data merged under the strobes
  wire [RESV_W-1:0] byte_mask = {s_apb_pstrb[2], {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}};
  wire [RESV_W-1:0] resv_old = resv_reg[index*RESV_W+:RESV_W];
  wire [RESV_W-1:0] resv_new = (resv_old & ~byte_mask[RESV_W-1:0]) |
      (s_apb_pwdata[RESV_W-1:0] & byte_mask[RESV_W-1:0]);
  wire [ALPHA_W-1:0] alpha_old = alpha_reg[index*ALPHA_W+:ALPHA_W];
  wire [ALPHA_W-1:0] alpha_new = (alpha_old & ~byte_mask[ALPHA_W-1:0]) |
      (s_apb_pwdata[ALPHA_W-1:0] & byte_mask[ALPHA_W-1:0]);
  wire [ERR_W-1:0] irq_enable_new = (irq_enable_reg & ~byte_mask[ERR_W-1:0]) |
      (s_apb_pwdata[ERR_W-1:0] & byte_mask[ERR_W-1:0]);
  wire [ERR_W-1:0] err_clear_new = s_apb_pwdata[ERR_W-1:0] & byte_mask[ERR_W-1:0];

  // write checks
  wire resv_over_next = {{TOTAL_W - RESV_W{1'b0}}, resv_new} >
      resv_room_reg[index*TOTAL_W+:TOTAL_W];
  wire alpha_bad = $signed(alpha_new) > `SBM_ALPHA_MAX || $signed(alpha_new) < `SBM_ALPHA_MIN;
  wire write_refused = !mapped || hit_read_only || (hit_alpha && alpha_bad);
  wire refused = s_apb_pwrite ? write_refused : !mapped;

  wire [VALUE_W-1:0] write_value = hit_resv ? resv_new :
      hit_alpha ? {{VALUE_W - ALPHA_W{1'b0}}, alpha_new} :
      hit_irq_enable ? {{VALUE_W - ERR_W{1'b0}}, irq_enable_new} :
      {{VALUE_W - ERR_W{1'b0}}, err_clear_new};

  // read mux
  always @(*) begin
    read_value = {DATA_W{1'b0}};
    case (1'b1)
      hit_id: read_value = ID_VALUE;
      hit_build: read_value = BUILD_VALUE;
      hit_status: read_value = {{DATA_W - 1{1'b0}}, init_done};
      hit_free_cells: read_value = {{DATA_W - NW{1'b0}}, adm_free_count};
      hit_err_status: read_value = {{DATA_W - ERR_W{1'b0}}, err_status_reg};
      hit_irq_enable: read_value = {{DATA_W - ERR_W{1'b0}}, irq_enable_reg};
      hit_malformed: read_value = malformed_count_reg;
      hit_resv: read_value = {{DATA_W - RESV_W{1'b0}}, resv_old};
      hit_alpha: read_value = {{DATA_W - ALPHA_W{1'b0}}, alpha_old};
      hit_port_len: read_value = {{DATA_W - NW{1'b0}}, occ_port_len[index*NW+:NW]};
      hit_queue_len: read_value = {{DATA_W - NW{1'b0}}, occ_queue_len[queue*NW+:NW]};
      default: read_value = {DATA_W{1'b0}};
    endcase
  end

  assign stats_read_addr = {
    hit_pushouts ? KIND_PUSHOUTS : hit_drops ? KIND_DROPS : KIND_ADMITS, queue
  };

  // capture of the transfer
  always @(posedge clk) begin
    if (!rst_n) begin
      sampled_reg          <= 1'b0;
      refused_reg          <= 1'b0;
      write_resv_reg       <= 1'b0;
      write_alpha_reg      <= 1'b0;
      write_irq_enable_reg <= 1'b0;
      write_err_status_reg <= 1'b0;
      stats_select_reg     <= 1'b0;
      write_index_reg      <= 3'd0;
      write_value_reg      <= {VALUE_W{1'b0}};
      resv_over_reg        <= 1'b0;
      read_data_reg        <= {DATA_W{1'b0}};
    end else begin
      sampled_reg          <= sample;
      refused_reg          <= sample && refused;
      write_resv_reg       <= sample && s_apb_pwrite && hit_resv;
      write_alpha_reg      <= sample && s_apb_pwrite && hit_alpha && !alpha_bad;
      write_irq_enable_reg <= sample && s_apb_pwrite && hit_irq_enable;
      write_err_status_reg <= sample && s_apb_pwrite && hit_err_status;
      stats_select_reg     <= sample && !s_apb_pwrite && hit_counter;
      if (sample) begin
        write_index_reg <= index;
        write_value_reg <= write_value;
        resv_over_reg   <= resv_over_next;
        read_data_reg   <= s_apb_pwrite ? {DATA_W{1'b0}} : read_value;
      end
    end
  end

  // malformed verdicts
  always @(*) begin
    malformed_step = {STEP_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (adm_stat_valid[lane] && adm_stat_code[lane*CODE_W+:CODE_W] == `SBM_VERDICT_DROP_MALFORMED)
        malformed_step = malformed_step + 1'b1;
    end
  end

  // register updates in the completing cycle
  wire resv_over = resv_over_reg;
  // a write moves the room of every other class by its change
  wire [TOTAL_W-1:0] resv_growth = {{TOTAL_W - RESV_W{1'b0}}, write_value_reg[RESV_W-1:0]} -
      {{TOTAL_W - RESV_W{1'b0}}, resv_reg[write_index_reg*RESV_W+:RESV_W]};
  integer class_index;
  wire resv_refused = write_resv_reg && resv_over;
  wire complete_resv = complete && write_resv_reg && !resv_over;
  wire complete_alpha = complete && write_alpha_reg;
  wire [ERR_W-1:0] err_clear = (complete && write_err_status_reg) ? write_value_reg[ERR_W-1:0] :
      {ERR_W{1'b0}};
  wire [ERR_W-1:0] err_set;
  assign err_set[`SBM_ERR_MALFORMED] = malformed_step_reg != {STEP_W{1'b0}};
  assign err_set[`SBM_ERR_RESV] = complete && resv_refused;
  assign err_set[`SBM_ERR_APB] = complete && refused_reg && !resv_refused;

  always @(posedge clk) begin
    if (!rst_n) begin
      resv_reg            <= {CLASSES * RESV_W{1'b0}};
      resv_room_reg       <= {CLASSES{RESV_LIMIT}};
      alpha_reg           <= {CLASSES * ALPHA_W{1'b0}};
      err_status_reg      <= {ERR_W{1'b0}};
      irq_enable_reg      <= {ERR_W{1'b0}};
      malformed_step_reg  <= {STEP_W{1'b0}};
      malformed_count_reg <= {DATA_W{1'b0}};
    end else begin
      if (complete_resv) begin
        resv_reg[write_index_reg*RESV_W+:RESV_W] <= write_value_reg[RESV_W-1:0];
        for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
          if (class_index[2:0] != write_index_reg)
            resv_room_reg[class_index*TOTAL_W+:TOTAL_W] <=
                resv_room_reg[class_index*TOTAL_W+:TOTAL_W] - resv_growth;
        end
      end
      if (complete_alpha)
        alpha_reg[write_index_reg*ALPHA_W+:ALPHA_W] <= write_value_reg[ALPHA_W-1:0];
      if (complete && write_irq_enable_reg) irq_enable_reg <= write_value_reg[ERR_W-1:0];
      // a new error wins over a clear of the same bit in the same cycle
      err_status_reg <= (err_status_reg & ~err_clear) | err_set;
      malformed_step_reg <= malformed_step;
      malformed_count_reg <= malformed_count_reg + {{DATA_W - STEP_W{1'b0}}, malformed_step_reg};
    end
  end

  // outputs
  assign s_apb_pready = sampled_reg && rst_n;
  assign s_apb_pslverr = complete && (refused_reg || resv_refused);
  assign s_apb_prdata = (complete && !s_apb_pwrite) ?
      (stats_select_reg ? stats_read_data : read_data_reg) : {DATA_W{1'b0}};
  assign irq = |(err_status_reg & irq_enable_reg);
  assign csr_resv = resv_reg;
  assign csr_alpha = alpha_reg;

endmodule
