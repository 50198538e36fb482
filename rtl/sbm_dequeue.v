`include "sbm_defs.vh"

module sbm_dequeue #(
    parameter NUM_CELLS = 65536,
    parameter READ_LATENCY = 4
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    input  wire [             `SBM_PORTS-1:0] s_deq_valid,
    output wire [             `SBM_PORTS-1:0] s_deq_ready,
    input  wire [`SBM_PORTS*`SBM_CLASS_W-1:0] s_deq_class,

    output wire [                  `SBM_PORTS-1:0] m_deq_valid,
    input  wire [                  `SBM_PORTS-1:0] m_deq_ready,
    output wire [`SBM_PORTS*$clog2(NUM_CELLS)-1:0] m_deq_cell,
    output wire [                  `SBM_PORTS-1:0] m_deq_first,
    output wire [                  `SBM_PORTS-1:0] m_deq_last,
    output wire [       `SBM_PORTS*`SBM_LEN_W-1:0] m_deq_length,
    output wire [                  `SBM_PORTS-1:0] m_deq_empty,
    output wire [                  `SBM_PORTS-1:0] m_deq_start,

    output wire [             `SBM_PORTS-1:0] dq_start_req,
    output wire [`SBM_PORTS*`SBM_CLASS_W-1:0] dq_start_class,
    input  wire [             `SBM_PORTS-1:0] occ_start_grant,
    input  wire [             `SBM_PORTS-1:0] occ_start_empty,

    input wire [`SBM_QUEUES*$clog2(NUM_CELLS)-1:0] lm_head_first_cell,
    input wire [       `SBM_QUEUES*`SBM_LEN_W-1:0] lm_head_length,
    input wire [ `SBM_QUEUES*`SBM_RUN_COUNT_W-1:0] lm_head_first_count,
    input wire [`SBM_QUEUES*$clog2(NUM_CELLS)-1:0] lm_head_second_cell,
    input wire [`SBM_QUEUES*$clog2(NUM_CELLS)-1:0] lm_head_last_cell,
    input wire [ `SBM_QUEUES*`SBM_RUN_COUNT_W-1:0] lm_head_last_count,

    output wire [                              `SBM_PORTS-1:0] dq_read_valid,
    output wire [            `SBM_PORTS*$clog2(NUM_CELLS)-1:0] dq_read_addr,
    input  wire [                              `SBM_PORTS-1:0] lm_read_ready,
    input  wire [                              `SBM_PORTS-1:0] lm_read_valid,
    input  wire [`SBM_PORTS*`SBM_RUN_W($clog2(NUM_CELLS))-1:0] lm_read_data,

    output wire [                               `SBM_PORTS-1:0] dq_free_valid,
    output wire [`SBM_PORTS*`SBM_FREE_W($clog2(NUM_CELLS))-1:0] dq_free_run,
    input  wire [                               `SBM_PORTS-1:0] fc_dq_free_ready
);

  localparam CW = $clog2(NUM_CELLS);
  localparam RW = `SBM_RUN_W(CW);
  localparam FW = `SBM_FREE_W(CW);
  localparam CLASS_W = `SBM_CLASS_W;
  localparam LEN_W = `SBM_LEN_W;
  localparam CLASSES = `SBM_CLASSES;
  localparam COUNT_W = `SBM_RUN_COUNT_W;

  genvar port;

  generate
    for (port = 0; port < `SBM_PORTS; port = port + 1) begin : g_port
      sbm_dequeue_port #(
          .NUM_CELLS(NUM_CELLS),
          .READ_LATENCY(READ_LATENCY)
      ) port_unit (
          .clk(clk),
          .rst_n(rst_n),
          .init_done(init_done),
          .s_deq_valid(s_deq_valid[port]),
          .s_deq_ready(s_deq_ready[port]),
          .s_deq_class(s_deq_class[port*CLASS_W+:CLASS_W]),
          .m_deq_valid(m_deq_valid[port]),
          .m_deq_ready(m_deq_ready[port]),
          .m_deq_cell(m_deq_cell[port*CW+:CW]),
          .m_deq_first(m_deq_first[port]),
          .m_deq_last(m_deq_last[port]),
          .m_deq_length(m_deq_length[port*LEN_W+:LEN_W]),
          .m_deq_empty(m_deq_empty[port]),
          .m_deq_start(m_deq_start[port]),
          .dq_start_req(dq_start_req[port]),
          .dq_start_class(dq_start_class[port*CLASS_W+:CLASS_W]),
          .occ_start_grant(occ_start_grant[port]),
          .occ_start_empty(occ_start_empty[port]),
          .lm_head_first_cell(lm_head_first_cell[port*CLASSES*CW+:CLASSES*CW]),
          .lm_head_length(lm_head_length[port*CLASSES*LEN_W+:CLASSES*LEN_W]),
          .lm_head_first_count(lm_head_first_count[port*CLASSES*COUNT_W+:CLASSES*COUNT_W]),
          .lm_head_second_cell(lm_head_second_cell[port*CLASSES*CW+:CLASSES*CW]),
          .lm_head_last_cell(lm_head_last_cell[port*CLASSES*CW+:CLASSES*CW]),
          .lm_head_last_count(lm_head_last_count[port*CLASSES*COUNT_W+:CLASSES*COUNT_W]),
          .dq_read_valid(dq_read_valid[port]),
          .dq_read_addr(dq_read_addr[port*CW+:CW]),
          .lm_read_ready(lm_read_ready[port]),
          .lm_read_valid(lm_read_valid[port]),
          .lm_read_data(lm_read_data[port*RW+:RW]),
          .dq_free_valid(dq_free_valid[port]),
          .dq_free_run(dq_free_run[port*FW+:FW]),
          .fc_dq_free_ready(fc_dq_free_ready[port])
      );
    end
  endgenerate

endmodule
