`include "sbm_defs.vh"

module sbm_stats #(
    // verilator lint_off UNUSEDPARAM
    parameter NUM_CELLS = 65536
    // verilator lint_on UNUSEDPARAM
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 3:0] adm_stat_valid,
    input  wire [23:0] adm_stat_queue,
    input  wire [11:0] adm_stat_code,
    input  wire [ 3:0] m_evict_valid,
    input  wire [23:0] m_evict_queue,
    input  wire [ 7:0] stats_read_addr,
    output wire [31:0] stats_read_data
);

  localparam LANES = `SBM_PIPES;
  localparam QUEUES = `SBM_QUEUES;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam CODE_W = `SBM_VERDICT_W;
  localparam COUNT_W = 32;
  localparam STEP_W = 3;

  localparam [1:0] KIND_ADMITS = 2'd0;
  localparam [1:0] KIND_DROPS = 2'd1;
  localparam [1:0] KIND_PUSHOUTS = 2'd2;

  // input stage
  reg     [         LANES-1:0] admit_lane_reg;
  reg     [         LANES-1:0] drop_lane_reg;
  reg     [         LANES-1:0] evict_lane_reg;
  reg     [ LANES*QUEUE_W-1:0] stat_queue_reg;
  reg     [ LANES*QUEUE_W-1:0] evict_queue_reg;
  reg     [       COUNT_W-1:0] read_data_reg;

  reg     [         LANES-1:0] admit_lane;
  reg     [         LANES-1:0] drop_lane;
  wire    [QUEUES*COUNT_W-1:0] admit_flat;
  wire    [QUEUES*COUNT_W-1:0] drop_flat;
  wire    [QUEUES*COUNT_W-1:0] pushout_flat;

  integer                      lane;

  function [STEP_W-1:0] hits;
    input [LANES-1:0] mask;
    input [LANES*QUEUE_W-1:0] queues;
    input [QUEUE_W-1:0] target;
    integer i;
    begin
      hits = {STEP_W{1'b0}};
      for (i = 0; i < LANES; i = i + 1) begin
        if (mask[i] && queues[i*QUEUE_W+:QUEUE_W] == target) hits = hits + 1'b1;
      end
    end
  endfunction

  // verdict classes
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      admit_lane[lane] = adm_stat_valid[lane] &&
          (adm_stat_code[lane*CODE_W+:CODE_W] == `SBM_VERDICT_ADMIT ||
           adm_stat_code[lane*CODE_W+:CODE_W] == `SBM_VERDICT_ADMIT_PUSHOUT);
      drop_lane[lane] = adm_stat_valid[lane] &&
          (adm_stat_code[lane*CODE_W+:CODE_W] == `SBM_VERDICT_DROP_POLICY ||
           adm_stat_code[lane*CODE_W+:CODE_W] == `SBM_VERDICT_DROP_THRESHOLD);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      admit_lane_reg  <= {LANES{1'b0}};
      drop_lane_reg   <= {LANES{1'b0}};
      evict_lane_reg  <= {LANES{1'b0}};
      stat_queue_reg  <= {LANES * QUEUE_W{1'b0}};
      evict_queue_reg <= {LANES * QUEUE_W{1'b0}};
    end else begin
      admit_lane_reg  <= admit_lane;
      drop_lane_reg   <= drop_lane;
      evict_lane_reg  <= m_evict_valid;
      stat_queue_reg  <= adm_stat_queue;
      evict_queue_reg <= m_evict_queue;
    end
  end

  // per-queue counters
  genvar queue;
  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : gen_queue
      wire [ STEP_W-1:0] admit_step = hits(admit_lane_reg, stat_queue_reg, queue);
      wire [ STEP_W-1:0] drop_step = hits(drop_lane_reg, stat_queue_reg, queue);
      wire [ STEP_W-1:0] pushout_step = hits(evict_lane_reg, evict_queue_reg, queue);
      reg  [COUNT_W-1:0] admit_count_reg;
      reg  [COUNT_W-1:0] drop_count_reg;
      reg  [COUNT_W-1:0] pushout_count_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          admit_count_reg   <= {COUNT_W{1'b0}};
          drop_count_reg    <= {COUNT_W{1'b0}};
          pushout_count_reg <= {COUNT_W{1'b0}};
        end else begin
          admit_count_reg   <= admit_count_reg + {{COUNT_W - STEP_W{1'b0}}, admit_step};
          drop_count_reg    <= drop_count_reg + {{COUNT_W - STEP_W{1'b0}}, drop_step};
          pushout_count_reg <= pushout_count_reg + {{COUNT_W - STEP_W{1'b0}}, pushout_step};
        end
      end

      assign admit_flat[queue*COUNT_W+:COUNT_W]   = admit_count_reg;
      assign drop_flat[queue*COUNT_W+:COUNT_W]    = drop_count_reg;
      assign pushout_flat[queue*COUNT_W+:COUNT_W] = pushout_count_reg;
    end
  endgenerate

  // read port
  wire [   1:0] read_kind = stats_read_addr[7:6];
  wire [QUEUE_W-1:0] read_queue = stats_read_addr[QUEUE_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_data_reg <= {COUNT_W{1'b0}};
    end else begin
      case (read_kind)
        KIND_ADMITS: read_data_reg <= admit_flat[read_queue*COUNT_W+:COUNT_W];
        KIND_DROPS: read_data_reg <= drop_flat[read_queue*COUNT_W+:COUNT_W];
        KIND_PUSHOUTS: read_data_reg <= pushout_flat[read_queue*COUNT_W+:COUNT_W];
        default: read_data_reg <= {COUNT_W{1'b0}};
      endcase
    end
  end

  assign stats_read_data = read_data_reg;

endmodule
