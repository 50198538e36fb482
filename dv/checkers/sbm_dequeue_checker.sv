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
    input logic m_deq_start,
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
    input logic free_handshake,
    input logic request_full,
    input logic response_full,
    input logic answer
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

  // requests held from handshake to last beat
  int held;
  wire request_handshake = s_deq_valid && s_deq_ready;
  wire response_done = beat_handshake && m_deq_last;

  always_ff @(posedge clk) begin
    if (!rst_n) held <= 0;
    else held <= held + (request_handshake ? 1 : 0) - (response_done ? 1 : 0);
  end

  // Properties that look past the edge at which they start, or back from it, need rst_n sampled
  // high at every edge in between. After a reset of one cycle, rst_n is high again at the next
  // edge, so disable iff alone would compare the state that the reset left with the one before.

  // request stream
  ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) s_deq_ready |-> $past(init_done));

  ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) |-> s_deq_ready == ($past(init_done) && held < `SBM_DEQ_REQUESTS));

  held_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) held <= `SBM_DEQ_REQUESTS);

  // starts in request order, each two or more cycles after its handshake; the
  // cycle of every handshake not yet answered is kept in order
  longint cycle;
  longint waiting[$];
  int waiting_class[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      waiting.delete();
      waiting_class.delete();
    end else begin
      cycle <= cycle + 1;
      if (dq_start_req && (occ_start_grant || occ_start_empty) && waiting.size() > 0) begin
        void'(waiting.pop_front());
        void'(waiting_class.pop_front());
      end
      if (request_handshake) begin
        waiting.push_back(cycle);
        waiting_class.push_back(s_deq_class);
      end
    end
  end

  start_for_waiting_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dq_start_req |-> waiting.size() > 0 && dq_start_class == waiting_class[0] &&
      cycle >= waiting[0] + 2);

  start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && dq_start_req && !occ_start_grant && !occ_start_empty |=> dq_start_req && $stable(
      dq_start_class
  ));

  request_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && request_handshake |-> !request_full);

  response_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && answer |-> !response_full);

  answer_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(occ_start_grant && occ_start_empty));

  answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    occ_start_grant || occ_start_empty |-> dq_start_req);

  start_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) |-> m_deq_start == $past(dq_start_req && (occ_start_grant || occ_start_empty)));

  // answered responses keep their first beat, in order, to check its cycle and cell
  longint answer_cycle[$];
  logic answer_empty[$];
  logic [CW-1:0] answer_cell[$];
  logic [`SBM_LEN_W-1:0] answer_length[$];
  longint done_cycle;
  logic in_response;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_cycle.delete();
      answer_empty.delete();
      answer_cell.delete();
      answer_length.delete();
      done_cycle  <= -8;
      in_response <= 1'b0;
    end else begin
      if (m_deq_valid && m_deq_first && !in_response && answer_cycle.size() > 0) begin
        void'(answer_cycle.pop_front());
        void'(answer_empty.pop_front());
        void'(answer_cell.pop_front());
        void'(answer_length.pop_front());
      end
      if (m_deq_valid && m_deq_first) in_response <= !response_done;
      else if (response_done) in_response <= 1'b0;
      if (response_done) done_cycle <= cycle;
      if (dq_start_req && (occ_start_grant || occ_start_empty)) begin
        answer_cycle.push_back(cycle);
        answer_empty.push_back(occ_start_empty);
        answer_cell.push_back(occ_start_grant ? head_first_cell : '0);
        answer_length.push_back(occ_start_grant ? head_length : '0);
      end
    end
  end

  // the first beat is valid in max(answer + 2, previous last handshake + 1)
  logic answer_waiting;
  longint first_due;
  logic first_empty;
  logic [CW-1:0] first_cell;
  logic [`SBM_LEN_W-1:0] first_length;

  always_comb begin
    answer_waiting = (answer_cycle.size() > 0);
    first_due = 0;
    first_empty = 1'b0;
    first_cell = '0;
    first_length = '0;
    if (answer_waiting) begin
      first_due = (done_cycle + 1 > answer_cycle[0] + 2) ? done_cycle + 1 : answer_cycle[0] + 2;
      first_empty = answer_empty[0];
      first_cell = answer_cell[0];
      first_length = answer_length[0];
    end
  end

  first_beat_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !in_response && (!answer_waiting || cycle < first_due) |-> !m_deq_valid);

  first_beat_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !in_response && answer_waiting && cycle == first_due |->
      m_deq_valid && m_deq_first && m_deq_empty == first_empty &&
      m_deq_cell == first_cell && m_deq_length == first_length);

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
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_deq_valid |-> held > 0);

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
