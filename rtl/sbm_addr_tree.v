`include "sbm_defs.vh"

module sbm_addr_tree #(
    parameter NUM_CELLS = 65536,
    parameter CELL_W = $clog2(NUM_CELLS)
) (
    input wire clk,
    input wire rst_n,

    input  wire [ 3:0] adm_valid,
    input  wire [23:0] adm_queue,
    input  wire [27:0] adm_cells,
    input  wire [55:0] adm_length,
    output wire        tree_afull,

    output wire [         7:0] tr_alloc_count,
    output wire [        23:0] tr_alloc_queue,
    input  wire [         7:0] fc_alloc_grant,
    input  wire [         7:0] fc_alloc_valid,
    input  wire [8*CELL_W-1:0] fc_alloc_cell,

    output wire [         3:0] m_wr_valid,
    input  wire [         3:0] m_wr_ready,
    output wire [         7:0] m_wr_count,
    output wire [4*CELL_W-1:0] m_wr_cell0,
    output wire [4*CELL_W-1:0] m_wr_cell1,
    output wire [         3:0] m_wr_last,

    input  wire [         3:0] lm_append_ready,
    output wire [         3:0] tr_append_valid,
    output wire [         7:0] tr_append_count,
    output wire [4*CELL_W-1:0] tr_append_cell0,
    output wire [4*CELL_W-1:0] tr_append_cell1,
    output wire [         3:0] tr_append_last,
    output wire [        23:0] tr_append_queue,
    output wire [        55:0] tr_append_length
);

  localparam PIPES = `SBM_PIPES;
  localparam QUEUE_W = `SBM_QUEUE_W;
  localparam CELLS_W = `SBM_PKT_CELLS_W;
  localparam LEN_W = `SBM_LEN_W;

  wire [PIPES-1:0] request_afull_next;
  reg              tree_afull_reg;

  genvar pipe;
  generate
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin : g_pipe
      sbm_tree_pipe #(
          .NUM_CELLS(NUM_CELLS),
          .CELL_W   (CELL_W)
      ) u_pipe (
          .clk               (clk),
          .rst_n             (rst_n),
          .adm_valid         (adm_valid[pipe]),
          .adm_queue         (adm_queue[pipe*QUEUE_W+:QUEUE_W]),
          .adm_cells         (adm_cells[pipe*CELLS_W+:CELLS_W]),
          .adm_length        (adm_length[pipe*LEN_W+:LEN_W]),
          .request_afull_next(request_afull_next[pipe]),
          .tr_alloc_count    (tr_alloc_count[pipe*2+:2]),
          .tr_alloc_queue    (tr_alloc_queue[pipe*QUEUE_W+:QUEUE_W]),
          .fc_alloc_grant    (fc_alloc_grant[pipe*2+:2]),
          .fc_alloc_valid    (fc_alloc_valid[pipe*2+:2]),
          .fc_alloc_cell     (fc_alloc_cell[pipe*2*CELL_W+:2*CELL_W]),
          .m_wr_valid        (m_wr_valid[pipe]),
          .m_wr_ready        (m_wr_ready[pipe]),
          .m_wr_count        (m_wr_count[pipe*2+:2]),
          .m_wr_cell0        (m_wr_cell0[pipe*CELL_W+:CELL_W]),
          .m_wr_cell1        (m_wr_cell1[pipe*CELL_W+:CELL_W]),
          .m_wr_last         (m_wr_last[pipe]),
          .lm_append_ready   (lm_append_ready[pipe]),
          .tr_append_valid   (tr_append_valid[pipe]),
          .tr_append_queue   (tr_append_queue[pipe*QUEUE_W+:QUEUE_W]),
          .tr_append_length  (tr_append_length[pipe*LEN_W+:LEN_W])
      );
    end
  endgenerate

  // appends carry the beat as it is on m_wr
  assign tr_append_count = m_wr_count;
  assign tr_append_cell0 = m_wr_cell0;
  assign tr_append_cell1 = m_wr_cell1;
  assign tr_append_last  = m_wr_last;

  always @(posedge clk) begin
    if (!rst_n) tree_afull_reg <= 1'b0;
    else tree_afull_reg <= |request_afull_next;
  end

  assign tree_afull = tree_afull_reg;

endmodule
