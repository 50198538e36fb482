`include "sbm_defs.vh"

module sbm_addr_tree_checker #(
    parameter int CELL_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic       adm_valid,
    input logic [6:0] adm_cells,

    input logic [1:0] tr_alloc_count,
    input logic [5:0] tr_alloc_queue,
    input logic [1:0] fc_alloc_grant,
    input logic [1:0] fc_alloc_valid,

    input logic              m_wr_valid,
    input logic              m_wr_ready,
    input logic [       1:0] m_wr_count,
    input logic [CELL_W-1:0] m_wr_cell0,
    input logic [CELL_W-1:0] m_wr_cell1,
    input logic              m_wr_last,
    input logic              lm_append_ready,
    input logic              tr_append_valid,
    input logic [       5:0] tr_append_queue,
    input logic [      13:0] tr_append_length,

    input logic       request_full,
    input logic       info_empty,
    input logic       beat_load,
    input logic       beat_pair,
    input logic [4:0] addr_count_reg,
    input logic [4:0] reserved_count_reg
);

  localparam int ADDR_DEPTH = 16;

  // admission side
  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> !request_full);

  a_request_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid |-> adm_cells >= 1 && adm_cells <= `SBM_MAX_CELLS);

  // Every property that looks at the next edge starts only at an edge that samples rst_n high.
  // After a reset of one cycle rst_n is high again at the next edge, and disable iff alone would
  // let an attempt made at the reset edge check the state that the reset left.

  // allocation side: a request only grows until it is granted
  a_count_legal :
  assert property (@(posedge clk) disable iff (!rst_n) tr_alloc_count != 2'd3);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && tr_alloc_count != 2'd0 && fc_alloc_grant < tr_alloc_count |=>
      tr_alloc_count != 2'd0 &&
      $stable(
      tr_alloc_queue
  ));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) fc_alloc_grant <= tr_alloc_count);

  a_delivery_order :
  assert property (@(posedge clk) disable iff (!rst_n) fc_alloc_valid != 2'b10);

  a_delivery_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      addr_count_reg + fc_alloc_valid[0] + fc_alloc_valid[1] <= reserved_count_reg);

  a_address_room :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_count_reg <= ADDR_DEPTH);

  a_beat_info :
  assert property (@(posedge clk) disable iff (!rst_n) beat_load |-> !info_empty);

  // write stream
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_wr_valid && !m_wr_ready |=> m_wr_valid && $stable(
      {m_wr_count, m_wr_cell0, m_wr_cell1, m_wr_last, tr_append_queue, tr_append_length}
  ));

  a_wr_count :
  assert property (@(posedge clk) disable iff (!rst_n) m_wr_valid |-> m_wr_count inside {2'd1, 2'd2});

  a_wr_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wr_valid && m_wr_count == 2'd2 |-> m_wr_cell0 != m_wr_cell1);

  a_wr_append_ready :
  assert property (@(posedge clk) disable iff (!rst_n) m_wr_valid |-> lm_append_ready);

  // the link memory may lower its ready only after an append
  a_append_ready_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lm_append_ready && !tr_append_valid |=> lm_append_ready);

  a_append_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_append_valid == (m_wr_valid && m_wr_ready));

  // beats back to back at two addresses while addresses wait
  a_beat_reloaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_append_valid && addr_count_reg != 5'd0 |-> beat_load);
  a_beat_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && beat_load && beat_pair |=> m_wr_count == 2'd2);

endmodule

bind sbm_tree_pipe sbm_addr_tree_checker #(
    .CELL_W(CELL_W)
) u_addr_tree_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .adm_valid         (adm_valid),
    .adm_cells         (adm_cells),
    .tr_alloc_count    (tr_alloc_count),
    .tr_alloc_queue    (tr_alloc_queue),
    .fc_alloc_grant    (fc_alloc_grant),
    .fc_alloc_valid    (fc_alloc_valid),
    .m_wr_valid        (m_wr_valid),
    .m_wr_ready        (m_wr_ready),
    .m_wr_count        (m_wr_count),
    .m_wr_cell0        (m_wr_cell0),
    .m_wr_cell1        (m_wr_cell1),
    .m_wr_last         (m_wr_last),
    .lm_append_ready   (lm_append_ready),
    .tr_append_valid   (tr_append_valid),
    .tr_append_queue   (tr_append_queue),
    .tr_append_length  (tr_append_length),
    .request_full      (request_full),
    .info_empty        (info_empty),
    .beat_load         (beat_load),
    .beat_pair         (beat_pair),
    .addr_count_reg    (addr_count_reg),
    .reserved_count_reg(reserved_count_reg)
);
