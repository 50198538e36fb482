`include "sbm_defs.vh"

module sbm_dequeue_checker #(
    parameter NUM_CELLS = 65536,
    parameter READ_LATENCY = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic s_deq_valid,
    input logic s_deq_ready,
    input logic [`SBM_CLASS_W-1:0] s_deq_class,
    input logic m_deq_valid,
    input logic m_deq_ready,
    input logic [$clog2(NUM_CELLS)-1:0] m_deq_cell,
    input logic m_deq_first,
    input logic m_deq_last,
    input logic [`SBM_LEN_W-1:0] m_deq_length,
    input logic m_deq_empty,
    input logic dq_start_req,
    input logic [`SBM_CLASS_W-1:0] dq_start_class,
    input logic occ_start_grant,
    input logic occ_start_empty,
    input logic [$clog2(NUM_CELLS)-1:0] head_first_cell,
    input logic [`SBM_LEN_W-1:0] head_length,
    input logic dq_read_valid,
    input logic [$clog2(NUM_CELLS)-1:0] dq_read_addr,
    input logic lm_read_ready,
    input logic lm_read_valid,
    input logic read_wait_reg,
    input logic dq_free_valid,
    input logic [`SBM_FREE_W($clog2(NUM_CELLS))-1:0] dq_free_run,
    input logic fc_dq_free_ready,
    input logic line_out_valid,
    input logic free_full,
    input logic free_handshake
);

  localparam CW = $clog2(NUM_CELLS);

  wire beat_handshake = m_deq_valid && m_deq_ready;
  wire data_beat = beat_handshake && !m_deq_empty;

  // cells handshaken and freed, cumulative
  longint beats_total;
  longint freed_total;
  wire [63:0] beats_now = beats_total + (data_beat ? 1 : 0);
  wire [63:0] freed_now = freed_total + (free_handshake ? dq_free_run[CW+:`SBM_RUN_COUNT_W] + 1 : 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_total <= 0;
      freed_total <= 0;
    end else begin
      beats_total <= beats_now;
      freed_total <= freed_now;
    end
  end

  // response in progress
  logic busy;
  always_ff @(posedge clk) begin
    if (!rst_n) busy <= 1'b0;
    else if (s_deq_valid && s_deq_ready) busy <= 1'b1;
    else if (beat_handshake && m_deq_last) busy <= 1'b0;
  end

  // Properties that look past the edge at which they start, or back from it, need rst_n sampled
  // high at every edge in between. After a reset of one cycle, rst_n is high again at the next
  // edge, so disable iff alone would compare the state that the reset left with the one before.

  // request stream
  ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) s_deq_ready |-> $past(init_done));

  ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) s_deq_ready |-> !busy);

  start_two_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_deq_valid && s_deq_ready ##1 rst_n |-> !dq_start_req ##1 dq_start_req &&
      dq_start_class == $past(
      s_deq_class, 2
  ));

  start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dq_start_req && !occ_start_grant && !occ_start_empty |=> dq_start_req && $stable(
      dq_start_class
  ));

  start_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dq_start_req && (occ_start_grant || occ_start_empty) |=> !dq_start_req);

  answer_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(occ_start_grant && occ_start_empty));

  answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    occ_start_grant || occ_start_empty |-> dq_start_req);

  // the first beat is valid exactly two cycles after the answer
  first_beat_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dq_start_req && (occ_start_grant || occ_start_empty) ##1 rst_n |-> !m_deq_valid ##1
      m_deq_valid && m_deq_first && m_deq_empty == $past(
      occ_start_empty, 2
  ));

  first_beat_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dq_start_req && occ_start_grant ##1 rst_n |=> m_deq_cell == $past(
      head_first_cell, 2
  ) && m_deq_length == $past(
      head_length, 2
  ));

  // beats
  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_deq_valid && !m_deq_ready |=> m_deq_valid &&
      $stable(
      {m_deq_cell, m_deq_first, m_deq_last, m_deq_length, m_deq_empty}
  ));

  empty_beat_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_deq_valid && m_deq_empty |-> m_deq_first && m_deq_last && m_deq_cell == '0 &&
      m_deq_length == '0);

  beat_inside_response :
  assert property (@(posedge clk) disable iff (!rst_n) m_deq_valid |-> busy);

  // entry reads
  read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dq_read_valid && !lm_read_ready |=> dq_read_valid && $stable(
      dq_read_addr
  ));

  read_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lm_read_valid |-> read_wait_reg);

  // frees
  free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dq_free_valid && !fc_dq_free_ready |=> dq_free_valid && $stable(
      dq_free_run
  ));

  free_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_out_valid |-> !free_full || free_handshake);

  // frees are in beat order, so the cells freed so far must have been read
  // by the handshakes of READ_LATENCY cycles ago
  free_after_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n [* READ_LATENCY] ##1 free_handshake |-> freed_now <= $past(
      beats_now, READ_LATENCY
  ));

endmodule

bind sbm_dequeue_port sbm_dequeue_checker #(
    .NUM_CELLS(NUM_CELLS),
    .READ_LATENCY(READ_LATENCY)
) dequeue_checker (.*);
